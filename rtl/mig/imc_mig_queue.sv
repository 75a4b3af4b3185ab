// Migration request queue

module imc_mig_queue
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  parameter int unsigned UNPACK_DEPTH = 4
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
  input logic i_written_valid,
  input page_t i_written_page,
  output logic [SLOTS-1:0] o_unpack_wait,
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
  localparam int unsigned UNPACK_IDX_W = (UNPACK_DEPTH > 1) ? $clog2(UNPACK_DEPTH) : 1;

  // Ordered queue of PAGE_OP and walker requests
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
  logic head_go;
  logic claim_waits;

  // Pages that writes wait to have unpacked
  logic [UNPACK_DEPTH-1:0] unpack_valid_r;
  page_t unpack_page_r[UNPACK_DEPTH];
  logic unpack_take;
  logic [UNPACK_DEPTH-1:0] unpack_match;
  logic written_valid_r;
  page_t written_page_r;
  logic [UNPACK_DEPTH-1:0] unpack_drop;
  logic [SLOTS-1:0] unpack_wait;
  logic [SLOTS-1:0] unpack_wait_r;
  logic [SLOTS-1:0] unpack_match_slot;
  logic unpack_merge;
  logic unpack_push;
  logic [UNPACK_IDX_W-1:0] unpack_free_idx;
  logic [UNPACK_DEPTH-1:0] unpack_ready;
  logic [UNPACK_IDX_W-1:0] unpack_start_idx;
  logic unpack_go;
  mig_req_t unpack_req;

  //--------------------------------------------------------------------------
  // Unpacks for writes

  // Take a write's request whenever an entry is free. PAGE_OP and walker requests have their own
  // queue, so this never waits for them, and the metadata cache's lookups never wait for it.
  assign o_unpack_ready = i_rst_n && (unpack_valid_r != '1);
  assign unpack_take = i_unpack_valid && o_unpack_ready;

  // Drop the waiting unpack of a page whose entry a slot has just written. Every write parked
  // on it is woken by that unlock and asks again if the page is still full. The request in the
  // metadata cache's register is dropped by the same unlock, and one taken in the cycle of the
  // unlock is dropped here a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= 1'b0;
    end else begin
      written_valid_r <= i_written_valid;
    end
  end

  // Pages need no reset
  always_ff @(posedge i_clk) begin
    written_page_r <= i_written_page;
  end

  always_comb begin
    for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
      unpack_drop[entry] = written_valid_r && unpack_valid_r[entry]
                           && (unpack_page_r[entry] == written_page_r);
    end
  end

  // Join a waiting request for the page, or a slot that will unpack it and has not yet decided
  always_comb begin
    for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
      unpack_match[entry] = unpack_valid_r[entry] && !unpack_drop[entry]
                            && (unpack_page_r[entry] == i_unpack_page);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      unpack_match_slot[slot] = i_slot_mergeable[slot] && (i_slot_req[slot].page == i_unpack_page)
                                && (i_slot_req[slot].kind == OP_UNPACK);
    end
  end

  assign unpack_merge = (unpack_match != '0) || (unpack_match_slot != '0);
  assign unpack_push  = unpack_take && !unpack_merge;

  always_comb begin
    unpack_free_idx = '0;
    for (int entry = UNPACK_DEPTH - 1; entry >= 0; entry--) begin
      if (!unpack_valid_r[entry]) unpack_free_idx = UNPACK_IDX_W'(entry);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_merge_full
    assign o_merge_full[slot] = unpack_take && (unpack_match == '0) && unpack_match_slot[slot];
  end

  // Start a waiting unpack on an idle slot once no slot works on its page
  always_comb begin
    for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
      unpack_ready[entry] = unpack_valid_r[entry] && !unpack_drop[entry];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_slot_active[slot] && (i_slot_req[slot].page == unpack_page_r[entry])) begin
          unpack_ready[entry] = 1'b0;
        end
      end
    end
    unpack_start_idx = '0;
    for (int entry = UNPACK_DEPTH - 1; entry >= 0; entry--) begin
      if (unpack_ready[entry]) unpack_start_idx = UNPACK_IDX_W'(entry);
    end
    unpack_req = '0;
    unpack_req.page = unpack_page_r[unpack_start_idx];
    unpack_req.kind = OP_UNPACK;
    unpack_req.full = 1'b1;
  end

  assign unpack_go = (unpack_ready != '0) && slot_free;

  // Tell a slot that a write's unpack waits for its page, so that its claim may use the
  // reserve. Otherwise an operation waiting for chunks above the reserve would hold the
  // unpack back for good. An operation on a full page frees at least the chunks it takes.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      unpack_wait[slot] = i_unpack_valid && (i_unpack_page == i_slot_req[slot].page);
      for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
        if (unpack_valid_r[entry] && (unpack_page_r[entry] == i_slot_req[slot].page)) begin
          unpack_wait[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unpack_wait_r <= '0;
    else unpack_wait_r <= i_slot_active & unpack_wait;
  end

  assign o_unpack_wait = unpack_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unpack_valid_r <= '0;
    end else begin
      for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
        if (unpack_drop[entry]) unpack_valid_r[entry] <= 1'b0;
      end
      if (unpack_go) unpack_valid_r[unpack_start_idx] <= 1'b0;
      if (unpack_push) unpack_valid_r[unpack_free_idx] <= 1'b1;
    end
  end

  // Pages need no reset
  always_ff @(posedge i_clk) begin
    if (unpack_push) unpack_page_r[unpack_free_idx] <= i_unpack_page;
  end

  //--------------------------------------------------------------------------
  // PAGE_OP and walker requests

  // PAGE_OP goes ahead of the walker. The request is registered before the merge compares,
  // which are too deep to follow an input port.
  always_comb begin
    in_next = '0;
    in_from_op = 1'b0;
    in_from_walk = 1'b0;
    if (i_op_valid) begin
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

  assign in_load = !in_valid_r && (in_from_op || in_from_walk);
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
    assign o_merge_cmd[slot]  = in_accept && match_slot[slot] && in_req_r.cmd;
    assign o_merge_walk[slot] = in_accept && match_slot[slot] && in_req_r.walk;
  end

  // Head of the queue goes to an idle slot once no slot works on its page
  always_comb begin
    head_req = queue_r[queue_head_r];
    if (in_accept && match_queue[queue_head_r]) begin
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

  //--------------------------------------------------------------------------
  // Starts

  // While one claim waits above the reserve, no other request that needs the reserve
  // kept starts, so a slot is always left for a write's unpack
  assign slot_free = (i_slot_active != '1) && !i_hold;
  assign dispatch_slot = i_slot_active[0];
  assign claim_waits = (i_slot_claim_wait != '0);
  assign head_go = !unpack_go && !queue_empty && !head_blocked && slot_free && !claim_waits;
  assign queue_pop = head_go;

  // Policy requests run only when nothing else waits; discarded ones are dropped here
  assign policy_start = queue_empty && !in_valid_r && (unpack_valid_r == '0) && i_policy_valid
                        && i_policy_live && !policy_blocked && slot_free && !claim_waits;
  assign o_policy_pop = policy_start || (i_policy_valid && !i_policy_live);

  always_comb begin
    if (unpack_go) begin
      o_start_req = unpack_req;
    end else if (head_go) begin
      o_start_req = head_req;
    end else begin
      o_start_req = '0;
      o_start_req.page = i_policy_req.page;
      o_start_req.kind = i_policy_req.kind;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_start
    assign o_start[slot] = (unpack_go || head_go || policy_start) && (dispatch_slot == 1'(slot));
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

  assign o_empty = queue_empty && !in_valid_r && (unpack_valid_r == '0);

`ifndef SYNTHESIS
  initial begin
    assert (QUEUE_DEPTH == (1 << QUEUE_PTR_W))
    else $fatal(1, "request queue depth must be a power of two");
  end

  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full)
  else $error("push into a full request queue");
  a_queue_dense :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !queue_empty |-> queue_valid_r[queue_head_r])
  else $error("request queue head is empty");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_unpack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_unpack_valid && !o_unpack_ready
    && !(i_written_valid && (i_written_page == i_unpack_page))
    |=> i_unpack_valid && $stable(
      i_unpack_page
  ))
  else $error("unpack request changed while stalled");
  a_unpack_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written_valid_r |=> !page_waits(
      unpack_valid_r, unpack_page_r, $past(written_page_r)
  ) || $past(
      unpack_push && (i_unpack_page == written_page_r)
  ))
  else $error("write unpack kept after its page's entry was written");
  a_unpack_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_unpack_valid && !o_unpack_ready |-> (unpack_valid_r == '1))
  else $error("unpack request refused with a free entry");
  a_unpack_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unpack_push |-> !unpack_valid_r[unpack_free_idx])
  else $error("unpack request written over a waiting one");
  a_unpack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpack_pages_distinct(
      unpack_valid_r, unpack_page_r
  ))
  else $error("two waiting unpacks of one page");
  a_unpack_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unpack_ready != '0) && slot_free |-> (o_start != '0) && o_start_req.full)
  else $error("request started ahead of a write's unpack");
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_wait_check
    a_unpack_wait_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_slot_active[slot] && page_waits(
        unpack_valid_r, unpack_page_r, i_slot_req[slot].page
    ) |=> o_unpack_wait[slot])
    else
      $error("slot %0d claims above the reserve while a write's unpack waits for its page", slot);
    a_unpack_wait_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unpack_wait[slot] |-> $past(
        i_slot_active[slot]
    ))
    else $error("write unpack waits on slot %0d, which was idle", slot);
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_start & i_slot_active) == '0)
  else $error("request started on a busy slot");
  a_start_page_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_start != '0) |-> !((i_slot_active[0] && (i_slot_req[0].page == o_start_req.page))
                          || (i_slot_active[1] && (i_slot_req[1].page == o_start_req.page))))
  else $error("request started on a page that a slot works on");

  function automatic logic page_waits(logic [UNPACK_DEPTH-1:0] valid, page_t pages[UNPACK_DEPTH],
                                      page_t page);
    page_waits = 1'b0;
    for (int entry = 0; entry < UNPACK_DEPTH; entry++) begin
      if (valid[entry] && (pages[entry] == page)) page_waits = 1'b1;
    end
  endfunction

  function automatic logic unpack_pages_distinct(logic [UNPACK_DEPTH-1:0] valid,
                                                 page_t pages[UNPACK_DEPTH]);
    unpack_pages_distinct = 1'b1;
    for (int first = 0; first < UNPACK_DEPTH; first++) begin
      for (int second = first + 1; second < UNPACK_DEPTH; second++) begin
        if (valid[first] && valid[second] && (pages[first] == pages[second])) begin
          unpack_pages_distinct = 1'b0;
        end
      end
    end
  endfunction
`endif

endmodule
