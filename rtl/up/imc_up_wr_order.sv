// Write response order

module imc_up_wr_order
  import imc_pkg::*;
#(
  parameter int unsigned WRITE_TRACKERS = 48,
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  input logic i_alloc,
  input logic [WRITE_TRACKERS-1:0] i_alloc_onehot,
  input logic [ID_W-1:0] i_alloc_id,
  input logic i_alloc_last,

  // Entries that may leave, their beat responses and which count as lines
  input logic [WRITE_TRACKERS-1:0] i_finished,
  input logic [1:0] i_resp[WRITE_TRACKERS],
  input logic [WRITE_TRACKERS-1:0] i_count,

  // Entry leaving this cycle
  output logic o_retire,
  output logic [WIDX_W-1:0] o_retire_tag,
  output logic [WRITE_TRACKERS-1:0] o_retire_grant,

  // Write response
  output logic [ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,
  output logic o_bvalid,
  input logic i_bready,
  output logic o_wr_line
);

  localparam int unsigned B_DEPTH = 2;

  // Per entry order state
  logic [ID_W-1:0] id_r[WRITE_TRACKERS];
  logic [ID_W-1:0] id_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] last_r;
  logic [WRITE_TRACKERS-1:0] last_nxt;
  logic [1:0] acc_r[WRITE_TRACKERS];
  logic [1:0] acc_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] pred_valid_r;
  logic [WRITE_TRACKERS-1:0] pred_valid_nxt;
  logic [WIDX_W-1:0] pred_tag_r[WRITE_TRACKERS];
  logic [WIDX_W-1:0] pred_tag_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] tail_r;
  logic [WRITE_TRACKERS-1:0] tail_nxt;
  logic [WRITE_TRACKERS-1:0] succ_valid_r;
  logic [WRITE_TRACKERS-1:0] succ_valid_nxt;
  logic [WIDX_W-1:0] succ_tag_r[WRITE_TRACKERS];
  logic [WIDX_W-1:0] succ_tag_nxt[WRITE_TRACKERS];

  // Link stage, a cycle after allocation
  logic link_valid_r;
  logic [WRITE_TRACKERS-1:0] link_onehot_r;
  logic [ID_W-1:0] link_id_r;
  logic [WRITE_TRACKERS-1:0] link_entry;
  logic [WIDX_W-1:0] link_tag;
  logic [WRITE_TRACKERS-1:0] tail_hit;
  logic [WIDX_W-1:0] pred_hit_tag;
  logic pred_hit;

  // Retirement
  logic [WRITE_TRACKERS-1:0] retire_req;
  logic retire_any;
  logic [WIDX_W-1:0] retire_idx;
  logic [WRITE_TRACKERS-1:0] retire_pick;
  logic retire_load;
  logic [WRITE_TRACKERS-1:0] may_retire;
  logic arb_any;
  logic [WIDX_W-1:0] arb_idx;
  logic [WRITE_TRACKERS-1:0] arb_grant;
  logic succ_valid;
  logic [WIDX_W-1:0] succ_tag;
  logic [WRITE_TRACKERS-1:0] succ_onehot;
  logic [WRITE_TRACKERS-1:0] succ_req;
  logic succ_any;
  logic retire_valid_r;
  logic [WIDX_W-1:0] retire_tag_r;
  logic [WRITE_TRACKERS-1:0] retire_grant_r;
  logic [WRITE_TRACKERS-1:0] retiring;
  logic retire_last;
  logic [1:0] retire_resp;
  logic wr_line_r;
  logic b_full;
  logic b_empty;
  logic [1:0] unused_b_count;

  // Encode a write vector with at most one bit set
  function automatic logic [WIDX_W-1:0] write_index(logic [WRITE_TRACKERS-1:0] vector);
    write_index = '0;
    for (int i = 0; i < WRITE_TRACKERS; i++) begin
      if (vector[i]) write_index = write_index | WIDX_W'(i);
    end
  endfunction

  // Combine responses, DECERR over SLVERR over OKAY
  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if ((a == RESP_DECERR) || (b == RESP_DECERR)) worst = RESP_DECERR;
    else if ((a == RESP_SLVERR) || (b == RESP_SLVERR)) worst = RESP_SLVERR;
    else worst = RESP_OKAY;
  endfunction

  // Register the new operation and link it behind its ID's tail next cycle. This keeps
  // the ID compare over every entry off the path from the burst splitter and W channel.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    link_onehot_r <= i_alloc_onehot;
    link_id_r <= i_alloc_id;
  end

  assign link_entry = link_valid_r ? link_onehot_r : '0;
  assign link_tag   = write_index(link_onehot_r);

  // Find the tail of the linked operation's ID, leaving out a tail that retires now
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      tail_hit[w] = tail_r[w] && (id_r[w] == link_id_r);
    end
    pred_hit_tag = write_index(tail_hit);
    pred_hit = link_valid_r && (|(tail_hit & ~retiring));
  end

  // Retire finished writes in ID order; a beat other than the last waits for the next beat,
  // which inherits the burst's response. The pick is registered and retires a cycle later.
  // The next beat of the same ID is found from the pick's forward link and goes next when it
  // may, beside the arbiter rather than through it, so a burst retires at one beat per cycle
  // and no tag compare feeds the arbiter. An entry is not picked in its link cycle, before
  // its predecessor is known.
  always_comb begin
    succ_valid = retire_valid_r && (|(retire_grant_r & succ_valid_r));
    succ_tag   = '0;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      if (retire_grant_r[w]) succ_tag = succ_tag | succ_tag_r[w];
    end
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      may_retire[w]  = i_finished[w] && (last_r[w] ? !b_full : !tail_r[w]) && !link_entry[w];
      succ_onehot[w] = succ_valid && (succ_tag == WIDX_W'(w));
      retire_req[w]  = may_retire[w] && !retire_grant_r[w] && !pred_valid_r[w];
    end
    succ_req = succ_onehot & may_retire;
    succ_any = |succ_req;
  end

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_retire_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(retire_req),
    .i_advance(retire_load && !succ_any),
    .o_any(arb_any),
    .o_idx(arb_idx),
    .o_grant(arb_grant)
  );

  assign retire_any = succ_any || arb_any;
  assign retire_pick = succ_any ? succ_req : arb_grant;
  assign retire_idx = succ_any ? succ_tag : arb_idx;

  // Retire the held pick; a last beat checks the B queue again, which may have filled since.
  // An empty pick holds an all-zero grant, which the request mask relies on.
  assign retire_last = |(retire_grant_r & last_r);
  assign o_retire = retire_valid_r && (!retire_last || !b_full);
  assign retire_load = !retire_valid_r || o_retire;
  assign retiring = o_retire ? retire_grant_r : '0;
  assign o_retire_tag = retire_tag_r;
  assign o_retire_grant = retire_grant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else if (retire_load) begin
      retire_valid_r <= retire_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_load) begin
      retire_tag_r   <= retire_idx;
      retire_grant_r <= retire_pick;
    end
  end

  assign retire_resp = worst(acc_r[retire_tag_r], i_resp[retire_tag_r]);

  // Register the line count pulse, which the counters take a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_line_r <= 1'b0;
    else wr_line_r <= o_retire && (|(retire_grant_r & i_count));
  end

  assign o_wr_line = wr_line_r;

  // Queue burst responses
  imc_fifo #(
    .WIDTH(ID_W + 2),
    .DEPTH(B_DEPTH)
  ) u_b_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (o_retire && retire_last),
    .i_data ({id_r[retire_tag_r], retire_resp}),
    .o_full (b_full),
    .i_pop  (o_bvalid && i_bready),
    .o_data ({o_bid, o_bresp}),
    .o_empty(b_empty),
    .o_count(unused_b_count)
  );

  assign o_bvalid = i_rst_n && !b_empty;

  // Update the entries
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      id_nxt[w] = id_r[w];
      last_nxt[w] = last_r[w];
      acc_nxt[w] = acc_r[w];
      pred_valid_nxt[w] = pred_valid_r[w];
      pred_tag_nxt[w] = pred_tag_r[w];
      tail_nxt[w] = tail_r[w];
      succ_valid_nxt[w] = succ_valid_r[w];
      succ_tag_nxt[w] = succ_tag_r[w];

      // Release the order link when the predecessor retires, taking on a burst's response
      if (pred_valid_r[w] && o_retire && (pred_tag_r[w] == retire_tag_r)) begin
        pred_valid_nxt[w] = 1'b0;
        if (!retire_last) acc_nxt[w] = retire_resp;
      end

      // Hand the ID tail to the linked operation
      if (tail_hit[w] && link_valid_r) tail_nxt[w] = 1'b0;
      if (tail_hit[w] && pred_hit) begin
        succ_valid_nxt[w] = 1'b1;
        succ_tag_nxt[w]   = link_tag;
      end
      if (link_entry[w]) begin
        pred_valid_nxt[w] = pred_hit;
        pred_tag_nxt[w] = pred_hit_tag;
        tail_nxt[w] = 1'b1;
      end

      // Drop the tail of a retiring entry
      if (retiring[w]) tail_nxt[w] = 1'b0;

      // Allocate
      if (i_alloc && i_alloc_onehot[w]) begin
        id_nxt[w] = i_alloc_id;
        last_nxt[w] = i_alloc_last;
        acc_nxt[w] = RESP_OKAY;
        pred_valid_nxt[w] = 1'b0;
        tail_nxt[w] = 1'b0;
        succ_valid_nxt[w] = 1'b0;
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
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      id_r[w] <= id_nxt[w];
      acc_r[w] <= acc_nxt[w];
      pred_tag_r[w] <= pred_tag_nxt[w];
      succ_tag_r[w] <= succ_tag_nxt[w];
    end
  end

`ifndef SYNTHESIS
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> $onehot0(tail_hit))
  else $error("two tails for one write ID");
  a_link_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> $onehot(link_onehot_r))
  else $error("write linked to no entry or to several");
  for (genvar w = 0; w < WRITE_TRACKERS; w++) begin : g_succ
    a_succ_pred :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      succ_onehot[w] |-> pred_valid_r[w] && (pred_tag_r[w] == retire_tag_r))
    else $error("write linked behind a pick it does not follow");
  end
  a_retire_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> i_finished[retire_tag_r])
  else $error("write retired before it finished");
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire |-> !pred_valid_r[retire_tag_r])
  else $error("write retired ahead of an older beat of its ID");
  a_retire_hands_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retire && !retire_last |-> !tail_r[retire_tag_r])
  else $error("burst response dropped by a retiring beat");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ))
  else $error("B changed while stalled");
`endif

endmodule
