// Downstream read arbiter and AR register

module imc_dn_rd_arb
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_quiet,
  input logic [3:0] i_mig_share,
  input logic i_fg_valid,
  input dn_ar_t i_fg,
  output logic o_fg_ready,
  input logic i_fill_valid,
  input dn_ar_t i_fill,
  output logic o_fill_ready,
  input logic i_ring_valid,
  input dn_ar_t i_ring,
  output logic o_ring_ready,
  input logic i_mig_valid,
  input dn_ar_t i_mig,
  output logic o_mig_ready,
  output logic o_grant_valid,
  output dn_ar_t o_grant,
  output logic o_arvalid,
  output id_t o_arid,
  output addr_t o_araddr,
  output logic [7:0] o_arlen,
  input logic i_arready
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // The context goes to the response table at the grant, so only the AR fields wait
  typedef struct packed {
    addr_t addr;
    id_t id;
    logic [0:0] len;
  } ar_fields_t;

  logic ar_valid_r;
  id_t ar_id_r;
  addr_t ar_addr_r;
  logic [0:0] ar_len_r;
  logic ring_turn_r;
  logic ar_free;
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  ar_fields_t pick_fields;
  ar_fields_t queue_head;
  ar_fields_t ar_next;
  logic can_issue;
  logic high_waiting;
  logic mig_first;
  logic fill_take;
  logic ring_take;
  logic fg_take;
  logic mig_take;
  logic take;
  dn_ar_t pick;

  // Grant while the queue in front of the AR register has room. The readies then come from
  // flops and not from ARREADY, so a stalled AR handshake does not stall the metadata lookup.
  assign ar_free = !ar_valid_r || i_arready;
  assign can_issue = !i_quiet && !queue_full;
  assign high_waiting = i_fill_valid || i_ring_valid;

  // Fills and ring reads first, turn about between them
  assign o_fill_ready = can_issue && (!i_ring_valid || !ring_turn_r);
  assign o_ring_ready = can_issue && (!i_fill_valid || ring_turn_r);

  // Foreground reads are registered straight from the metadata RAM, so their ready must stay shallow
  assign o_fg_ready = can_issue && !high_waiting && (!i_mig_valid || !mig_first);
  assign o_mig_ready = can_issue && !high_waiting && (!i_fg_valid || mig_first);

  assign fill_take = i_fill_valid && o_fill_ready;
  assign ring_take = i_ring_valid && o_ring_ready;
  assign fg_take = i_fg_valid && o_fg_ready;
  assign mig_take = i_mig_valid && o_mig_ready;
  assign take = fill_take || ring_take || fg_take || mig_take;

  // Select the granted request
  always_comb begin
    case (1'b1)
      fill_take: pick = i_fill;
      ring_take: pick = i_ring;
      mig_take:  pick = i_mig;
      default:   pick = i_fg;
    endcase
  end

  imc_dn_share u_share (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mig_share(i_mig_share),
    .i_fg_valid(i_fg_valid),
    .i_fg_take(fg_take),
    .i_mig_take(mig_take),
    .o_mig_first(mig_first)
  );

  // Queue a grant behind a waiting AR register or an older queued grant, and pass it straight
  // to the register otherwise
  assign queue_push = take && !(ar_free && queue_empty);
  assign queue_pop = ar_free && !queue_empty;
  assign pick_fields = '{addr: pick.addr, id: pick.id, len: pick.len};
  assign ar_next = queue_empty ? pick_fields : queue_head;

  imc_fifo #(
    .WIDTH($bits(ar_fields_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (queue_push),
    .i_data (pick_fields),
    .o_full (queue_full),
    .i_pop  (queue_pop),
    .o_data (queue_head),
    .o_empty(queue_empty),
    .o_count(queue_count)
  );

  // AR register and the high-priority turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r  <= 1'b0;
      ring_turn_r <= 1'b0;
    end else begin
      if (ar_free) ar_valid_r <= take || !queue_empty;
      if (fill_take && i_ring_valid) ring_turn_r <= 1'b1;
      else if (ring_take && i_fill_valid) ring_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_free && (take || !queue_empty)) begin
      ar_id_r   <= ar_next.id;
      ar_addr_r <= ar_next.addr;
      ar_len_r  <= ar_next.len;
    end
  end

  assign o_grant_valid = take;
  assign o_grant = pick;
  assign o_arvalid = ar_valid_r;
  assign o_arid = ar_id_r;
  assign o_araddr = ar_addr_r;
  assign o_arlen = 8'(ar_len_r);

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({fill_take, ring_take, fg_take, mig_take}))
    else $error("two read requesters granted");
  a_quiet_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quiet |-> !take)
    else $error("read granted during the quiet period");
  a_queue_behind_ar: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !queue_empty |-> ar_valid_r)
    else $error("read queued while the AR register is empty");
  a_queue_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH))
    else $error("read granted into a full queue");

  // Grants reach AR in the order they were made
  ar_fields_t grant_order[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_order.delete();
    end else begin
      if (ar_valid_r && i_arready) begin
        a_sent_granted: assert (grant_order.size() != 0)
          else $error("AR ID %0h sent with no grant behind it", ar_id_r);
        if (grant_order.size() != 0) begin
          a_grant_order: assert (grant_order[0] == ar_fields_t'{addr: ar_addr_r, id: ar_id_r, len: ar_len_r})
            else $error("AR ID %0h sent out of grant order, ID %0h was granted first",
                        ar_id_r, grant_order[0].id);
          void'(grant_order.pop_front());
        end
      end
      if (take) grant_order.push_back(pick_fields);
    end
  end
`endif
  // verilog_format: on

endmodule
