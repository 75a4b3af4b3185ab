// Read response order

module imc_up_rd_order
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  input logic i_alloc,
  input logic [READ_TRACKERS-1:0] i_alloc_onehot,
  input logic [RIDX_W-1:0] i_alloc_tag,
  input logic [ID_W-1:0] i_alloc_id,
  input logic i_alloc_last,

  // Entries with a buffered line, and lines returning on the decompressor ports
  input logic [READ_TRACKERS-1:0] i_ready,
  input logic i_rd_valid0,
  input logic [1:0][RIDX_W-1:0] i_data_tag,
  input logic [1:0][READ_TRACKERS-1:0] i_port_hit,

  // R output stage
  input logic [2:0] i_out_count,
  input logic i_out_inflight,
  output logic [1:0] o_bypass,
  output logic [ID_W-1:0] o_bypass_id,
  output logic o_bypass_last,
  output logic o_sel,
  output logic [RIDX_W-1:0] o_sel_tag,
  output logic [ID_W-1:0] o_sel_id,
  output logic o_sel_last,

  // Entries that move to the R output this cycle
  output logic [READ_TRACKERS-1:0] o_leaving
);

  localparam int unsigned OUT_DEPTH = 4;

  // Per entry order state
  logic [ID_W-1:0] id_r[READ_TRACKERS];
  logic [ID_W-1:0] id_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] last_r;
  logic [READ_TRACKERS-1:0] last_nxt;
  logic [READ_TRACKERS-1:0] pred_valid_r;
  logic [READ_TRACKERS-1:0] pred_valid_nxt;
  logic [RIDX_W-1:0] pred_tag_r[READ_TRACKERS];
  logic [RIDX_W-1:0] pred_tag_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] tail_r;
  logic [READ_TRACKERS-1:0] tail_nxt;
  logic [READ_TRACKERS-1:0] succ_valid_r;
  logic [READ_TRACKERS-1:0] succ_valid_nxt;
  logic [RIDX_W-1:0] succ_tag_r[READ_TRACKERS];
  logic [RIDX_W-1:0] succ_tag_nxt[READ_TRACKERS];

  logic link_valid_r;
  logic [READ_TRACKERS-1:0] link_onehot_r;
  logic [RIDX_W-1:0] link_tag_r;
  logic [ID_W-1:0] link_id_r;
  logic [READ_TRACKERS-1:0] tail_hit;
  logic [RIDX_W-1:0] pred_hit_tag;
  logic pred_hit;
  logic bypass_room;
  logic [1:0][READ_TRACKERS-1:0] bypass_hit;
  logic [READ_TRACKERS-1:0] bypass_vec;
  logic [ID_W-1:0] port_id[2];
  logic [1:0] port_last;
  logic [READ_TRACKERS-1:0] sel_req;
  logic [READ_TRACKERS-1:0] sel_grant;
  logic sel_any;
  logic [RIDX_W-1:0] sel_idx;
  logic sel_room;
  logic sel_load;
  logic arb_any;
  logic [RIDX_W-1:0] arb_idx;
  logic [READ_TRACKERS-1:0] arb_grant;
  logic succ_valid;
  logic [RIDX_W-1:0] succ_tag;
  logic [READ_TRACKERS-1:0] succ_onehot;
  logic [READ_TRACKERS-1:0] succ_req;
  logic succ_any;
  logic pick_valid_r;
  logic [READ_TRACKERS-1:0] pick_grant_r;
  logic [RIDX_W-1:0] pick_idx_r;

  // Encode a read vector with at most one bit set
  function automatic logic [RIDX_W-1:0] read_index(logic [READ_TRACKERS-1:0] vector);
    read_index = '0;
    for (int i = 0; i < READ_TRACKERS; i++) begin
      if (vector[i]) read_index = read_index | RIDX_W'(i);
    end
  endfunction

  // Bypass a returned line into the R output stage when it is next in its ID's order
  always_comb begin
    bypass_room = !i_out_inflight && (i_out_count < 3'(OUT_DEPTH));
    for (int r = 0; r < READ_TRACKERS; r++) begin
      bypass_hit[0][r] = bypass_room && i_port_hit[0][r] && !pred_valid_r[r];
      bypass_hit[1][r] = bypass_room && !i_rd_valid0 && i_port_hit[1][r] && !pred_valid_r[r];
    end
    o_bypass[0] = |bypass_hit[0];
    o_bypass[1] = |bypass_hit[1];
    bypass_vec = bypass_hit[0] | bypass_hit[1];
    port_id[0] = id_r[i_data_tag[0]];
    port_id[1] = id_r[i_data_tag[1]];
    port_last[0] = last_r[i_data_tag[0]];
    port_last[1] = last_r[i_data_tag[1]];
    o_bypass_id = i_rd_valid0 ? port_id[0] : port_id[1];
    o_bypass_last = i_rd_valid0 ? port_last[0] : port_last[1];
  end

  // Pick a buffered line that is next in its ID's order. The pick is registered and sent a
  // cycle later. The line after it in the same ID is found from the pick's forward link and
  // goes next when it is ready, beside the arbiter rather than through it, so a burst leaves
  // at one line per cycle and no tag compare feeds the arbiter.
  always_comb begin
    succ_valid = pick_valid_r && (|(pick_grant_r & succ_valid_r));
    succ_tag   = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (pick_grant_r[r]) succ_tag = succ_tag | succ_tag_r[r];
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      succ_onehot[r] = succ_valid && (succ_tag == RIDX_W'(r));
      sel_req[r] = i_ready[r] && !pick_grant_r[r] && !pred_valid_r[r];
    end
    succ_req = succ_onehot & i_ready;
    succ_any = |succ_req;
  end

  // Leave room for a bypass next cycle, so the pick does not wait on this cycle's returns
  assign sel_room = (i_out_count + 3'(i_out_inflight)) <= 3'(OUT_DEPTH - 2);

  imc_up_arb #(
    .N(READ_TRACKERS)
  ) u_sel_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(sel_req),
    .i_advance(sel_load && !succ_any),
    .o_any(arb_any),
    .o_idx(arb_idx),
    .o_grant(arb_grant)
  );

  assign sel_any = succ_any || arb_any;
  assign sel_grant = succ_any ? succ_req : arb_grant;
  assign sel_idx = succ_any ? succ_tag : arb_idx;

  // Send the held pick, and load the next one, or none, as it leaves. An empty pick holds an
  // all-zero grant, which the request mask relies on. Reset reaches the bank reads in the
  // data buffer, not this select, which fans out to every entry.
  assign o_sel = pick_valid_r && sel_room;
  assign sel_load = !pick_valid_r || o_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (sel_load) begin
      pick_valid_r <= sel_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_load) begin
      pick_grant_r <= sel_grant;
      pick_idx_r   <= sel_idx;
    end
  end

  // A picked entry stays ready with the same fields until it is sent
  assign o_sel_tag  = pick_idx_r;
  assign o_sel_id   = id_r[pick_idx_r];
  assign o_sel_last = last_r[pick_idx_r];

  // Mark the entries that move to the R output this cycle
  assign o_leaving  = (o_sel ? pick_grant_r : '0) | bypass_vec;

  // Hold a new operation for a cycle before it is linked behind its ID's tail, so the ID
  // that comes straight from the address channel reaches only these flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r  <= 1'b0;
      link_onehot_r <= '0;
    end else begin
      link_valid_r  <= i_alloc;
      link_onehot_r <= i_alloc ? i_alloc_onehot : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    link_tag_r <= i_alloc_tag;
    link_id_r  <= i_alloc_id;
  end

  // Find the tail of the held operation's ID. The held operation becomes a tail only as it
  // is linked, so it never matches itself.
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      tail_hit[r] = tail_r[r] && (id_r[r] == link_id_r);
    end
    pred_hit_tag = read_index(tail_hit);
    pred_hit = (|tail_hit) && !(|(tail_hit & o_leaving));
  end

  // Update the entries
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      id_nxt[r] = id_r[r];
      last_nxt[r] = last_r[r];
      pred_valid_nxt[r] = pred_valid_r[r];
      pred_tag_nxt[r] = pred_tag_r[r];
      tail_nxt[r] = tail_r[r];
      succ_valid_nxt[r] = succ_valid_r[r];
      succ_tag_nxt[r] = succ_tag_r[r];

      // Release the order link when the predecessor moves to the R output
      if ((o_sel && (pred_tag_r[r] == o_sel_tag)) || (o_bypass[0] && (pred_tag_r[r] == i_data_tag[0]))
          || (o_bypass[1] && (pred_tag_r[r] == i_data_tag[1]))) begin
        pred_valid_nxt[r] = 1'b0;
      end

      // Drop the tail of a leaving entry, and hand the ID tail to the held operation
      if (o_leaving[r]) tail_nxt[r] = 1'b0;
      if (link_valid_r && tail_hit[r]) tail_nxt[r] = 1'b0;

      // Link the old tail forward to the held operation. The tag is written even when the tail
      // leaves this cycle and no link is made, since it is read only with the valid flag, and
      // so the wide tag enable does not wait for the returning lines. Only one entry is the
      // tail, so its own match and leave decide the link, without the match of every entry.
      if (link_valid_r && tail_hit[r] && !o_leaving[r]) succ_valid_nxt[r] = 1'b1;
      if (link_valid_r && tail_hit[r]) succ_tag_nxt[r] = link_tag_r;

      // Link the held operation behind the old tail, and make it the tail
      if (link_onehot_r[r]) begin
        pred_valid_nxt[r] = pred_hit;
        pred_tag_nxt[r] = pred_hit_tag;
        tail_nxt[r] = 1'b1;
      end

      // Allocate, and keep the line from leaving until it is linked
      if (i_alloc && i_alloc_onehot[r]) begin
        id_nxt[r] = i_alloc_id;
        last_nxt[r] = i_alloc_last;
        pred_valid_nxt[r] = 1'b1;
        tail_nxt[r] = 1'b0;
        succ_valid_nxt[r] = 1'b0;
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_valid_r <= '0;
      tail_r <= '0;
      succ_valid_r <= '0;
    end else begin
      pred_valid_r <= pred_valid_nxt;
      tail_r <= tail_nxt;
      succ_valid_r <= succ_valid_nxt;
    end
  end

  // Register entry fields
  always_ff @(posedge i_clk) begin
    last_r <= last_nxt;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      id_r[r] <= id_nxt[r];
      pred_tag_r[r] <= pred_tag_nxt[r];
      succ_tag_r[r] <= succ_tag_nxt[r];
    end
  end

`ifndef SYNTHESIS
  a_sel_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sel |-> i_ready[o_sel_tag] && !pred_valid_r[o_sel_tag])
  else $error("read line left out of ID order");
  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(bypass_vec & pred_valid_r)))
  else $error("bypassed read line left out of ID order");
  for (genvar r = 0; r < READ_TRACKERS; r++) begin : g_succ
    a_succ_pred :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      succ_onehot[r] |-> pred_valid_r[r] && (pred_tag_r[r] == pick_idx_r))
    else $error("read line linked behind a pick it does not follow");
  end
  a_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> $countones(
      tail_hit
  ) <= 1)
  else $error("two tails for one ID");
  a_link_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> $onehot(
      link_onehot_r
  ) && link_onehot_r[link_tag_r])
  else $error("held read operation names no single entry");
  a_link_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    link_valid_r |-> pred_valid_r[link_tag_r] && !tail_r[link_tag_r] && !o_leaving[link_tag_r])
  else $error("read operation free to leave before it is linked");
  a_link_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !link_valid_r |-> link_onehot_r == '0)
  else $error("held read operation without its valid flag");
`endif

endmodule
