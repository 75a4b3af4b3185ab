// Migration request queue

module imc_mig_queue
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_hold,

  // Requests of writes, PAGE_OP and the walker
  input logic i_unpack_valid,
  input page_t i_unpack_page,
  output logic o_unpack_ready,
  input logic i_op_valid,
  input page_t i_op_page,
  input logic [2:0] i_op_kind,
  output logic o_op_taken,
  input logic i_walk_valid,
  input page_t i_walk_page,
  output logic o_walk_taken,

  // Oldest policy request, taken only when nothing else waits
  input logic i_policy_valid,
  input logic i_policy_live,
  // The region of a policy request matters only inside the policy queue
  /* verilator lint_off UNUSEDSIGNAL */
  input policy_req_t i_policy_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic o_policy_pop,

  // Slots
  input logic [SLOTS-1:0] i_slot_active,
  input logic [SLOTS-1:0] i_slot_mergeable,
  input logic [SLOTS-1:0] i_slot_claim_wait,
  input mig_req_t [SLOTS-1:0] i_slot_req,
  output logic [SLOTS-1:0] o_start,
  output mig_req_t o_start_req,
  output logic [SLOTS-1:0] o_merge_full,
  output logic [SLOTS-1:0] o_merge_cmd,
  output logic [SLOTS-1:0] o_merge_walk,

  // State
  output logic o_empty,
  output logic o_walk_pending
);

  localparam int unsigned QUEUE_DEPTH = DEPTH;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  mig_req_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [QUEUE_PTR_W-1:0] queue_head_r;
  logic [QUEUE_PTR_W-1:0] queue_tail_r;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic queue_full;
  logic queue_empty;
  logic in_valid_r;
  mig_req_t in_req_r;
  logic in_load;
  mig_req_t in_next;
  logic in_from_unpack;
  logic in_from_op;
  logic in_from_walk;
  logic [QUEUE_DEPTH-1:0] match_queue;
  logic [SLOTS-1:0] match_slot;
  logic in_merge;
  logic in_accept;
  logic queue_push;
  logic queue_pop;
  mig_req_t head_req;
  logic head_blocked;
  logic policy_blocked;
  logic policy_start;
  logic slot_free;
  logic dispatch_slot;
  logic [QUEUE_DEPTH-1:0] full_ready;
  logic full_go;
  logic [QUEUE_PTR_W-1:0] full_entry;
  mig_req_t full_req;
  logic head_go;
  logic head_hole;
  logic claim_waits;

  // Requests: a write's unpack first, then PAGE_OP, then the walker. The request is
  // registered before the merge compares, which are too deep to follow an input port.
  always_comb begin
    in_next = '0;
    in_from_unpack = 1'b0;
    in_from_op = 1'b0;
    in_from_walk = 1'b0;
    if (i_unpack_valid) begin
      in_from_unpack = 1'b1;
      in_next.page   = i_unpack_page;
      in_next.kind   = OP_UNPACK;
      in_next.full   = 1'b1;
    end else if (i_op_valid) begin
      in_from_op   = 1'b1;
      in_next.page = i_op_page;
      in_next.kind = i_op_kind;
      in_next.cmd  = 1'b1;
    end else if (i_walk_valid) begin
      in_from_walk = 1'b1;
      in_next.page = i_walk_page;
      in_next.kind = OP_DECIDE;
      in_next.walk = 1'b1;
    end
  end

  assign in_load = !in_valid_r && (in_from_unpack || in_from_op || in_from_walk);
  assign o_unpack_ready = i_rst_n && !in_valid_r;
  assign o_op_taken = in_from_op && in_load;
  assign o_walk_taken = in_from_walk && in_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_req_r   <= '0;
    end else if (in_load) begin
      in_valid_r <= 1'b1;
      in_req_r   <= in_next;
    end else if (in_accept) begin
      in_valid_r <= 1'b0;
    end
  end

  // A request for a page already queued, or running but not yet decided, with the
  // same kind joins it
  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      match_queue[entry] = queue_valid_r[entry] && (queue_r[entry].page == in_req_r.page)
                           && (queue_r[entry].kind == in_req_r.kind);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      match_slot[slot] = i_slot_mergeable[slot] && (i_slot_req[slot].page == in_req_r.page)
                         && (i_slot_req[slot].kind == in_req_r.kind);
    end
  end

  assign in_merge = (match_queue != '0) || (match_slot != '0);
  assign queue_full = (queue_count_r == QUEUE_CNT_W'(QUEUE_DEPTH));
  assign queue_empty = (queue_count_r == '0);
  assign in_accept = in_valid_r && (in_merge || !queue_full);
  assign queue_push = in_accept && !in_merge;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_merge
    assign o_merge_full[slot] = in_accept && match_slot[slot] && in_req_r.full;
    assign o_merge_cmd[slot]  = in_accept && match_slot[slot] && in_req_r.cmd;
    assign o_merge_walk[slot] = in_accept && match_slot[slot] && in_req_r.walk;
  end

  // Head of the queue goes to an idle slot once no slot works on its page
  always_comb begin
    head_req = queue_r[queue_head_r];
    if (in_accept && match_queue[queue_head_r]) begin
      head_req.full = head_req.full || in_req_r.full;
      head_req.cmd  = head_req.cmd || in_req_r.cmd;
      head_req.walk = head_req.walk || in_req_r.walk;
    end
    head_blocked   = 1'b0;
    policy_blocked = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_slot_active[slot] && (i_slot_req[slot].page == head_req.page)) head_blocked = 1'b1;
      if (i_slot_active[slot] && (i_slot_req[slot].page == i_policy_req.page))
        policy_blocked = 1'b1;
    end
  end

  // A write's unpack of a full page goes ahead of the queue order, and leaves a hole
  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      full_ready[entry] = queue_valid_r[entry] && queue_r[entry].full;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_active[slot] && (i_slot_req[slot].page == queue_r[entry].page)) begin
          full_ready[entry] = 1'b0;
        end
      end
    end
    full_entry = '0;
    for (int entry = QUEUE_DEPTH - 1; entry >= 0; entry--) begin
      if (full_ready[entry]) full_entry = QUEUE_PTR_W'(entry);
    end
    full_req = queue_r[full_entry];
    if (in_accept && match_queue[full_entry]) begin
      full_req.cmd  = full_req.cmd || in_req_r.cmd;
      full_req.walk = full_req.walk || in_req_r.walk;
    end
  end

  // While one claim waits above the reserve, no other request that needs the reserve
  // kept starts, so a slot is always left for a write's unpack
  assign slot_free = (i_slot_active != '1) && !i_hold;
  assign dispatch_slot = i_slot_active[0];
  assign claim_waits = (i_slot_claim_wait != '0);
  assign full_go = (full_ready != '0) && slot_free;
  assign head_hole = !queue_empty && !queue_valid_r[queue_head_r];
  assign head_go = !full_go && !queue_empty && !head_hole && !head_blocked && slot_free
                   && (head_req.full || !claim_waits);
  assign queue_pop = head_go || head_hole;

  // Policy requests run only when the queue is empty; discarded ones are dropped here
  assign policy_start = queue_empty && !in_valid_r && i_policy_valid && i_policy_live
                        && !policy_blocked && slot_free && !claim_waits;
  assign o_policy_pop = policy_start || (i_policy_valid && !i_policy_live);

  always_comb begin
    if (full_go) begin
      o_start_req = full_req;
    end else if (head_go) begin
      o_start_req = head_req;
    end else begin
      o_start_req = '0;
      o_start_req.page = i_policy_req.page;
      o_start_req.kind = i_policy_req.kind;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_start
    assign o_start[slot] = (full_go || head_go || policy_start) && (dispatch_slot == 1'(slot));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_valid_r[queue_tail_r] <= 1'b1;
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (full_go) queue_valid_r[full_entry] <= 1'b0;
      if (queue_pop) begin
        queue_valid_r[queue_head_r] <= 1'b0;
        queue_head_r <= queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(queue_pop);
    end
  end

  // Queue entries need no reset
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (in_accept && match_queue[entry]) begin
        queue_r[entry].full <= queue_r[entry].full || in_req_r.full;
        queue_r[entry].cmd  <= queue_r[entry].cmd || in_req_r.cmd;
        queue_r[entry].walk <= queue_r[entry].walk || in_req_r.walk;
      end
    end
    if (queue_push) queue_r[queue_tail_r] <= in_req_r;
  end

  // Visits of the walk still queued or running
  always_comb begin
    o_walk_pending = in_valid_r && in_req_r.walk;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid_r[entry] && queue_r[entry].walk) o_walk_pending = 1'b1;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_slot_active[slot] && i_slot_req[slot].walk) o_walk_pending = 1'b1;
    end
  end

  assign o_empty = queue_empty && !in_valid_r;

`ifndef SYNTHESIS
  initial begin
    assert (QUEUE_DEPTH == (1 << QUEUE_PTR_W))
    else $fatal(1, "request queue depth must be a power of two");
  end

  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full)
  else $error("push into a full request queue");
  a_unpack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unpack_valid && !o_unpack_ready |=> i_unpack_valid && $stable(
      i_unpack_page
  ))
  else $error("unpack request changed while stalled");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_start & i_slot_active) == '0)
  else $error("request started on a busy slot");
`endif

endmodule
