// Free ring positions, counts and lost spans

module imc_alloc_ring
  import imc_pkg::*;
#(
  parameter  int unsigned RING_COUNT_W     = CHUNK_W + 1,
  parameter  int unsigned WRITE_DEPTH      = 4,
  parameter  int unsigned HOLE_QUEUE_DEPTH = 4,
  parameter  int unsigned HELD_W           = 6,
  parameter  int unsigned LOSS_W           = 7,
  localparam int unsigned LINE_ENTRIES     = LINE_BYTES / 4,
  localparam int unsigned ENTRY_IDX_W      = $clog2(LINE_ENTRIES),
  localparam int unsigned ENTRY_CNT_W      = ENTRY_IDX_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [31:0] i_ring_entries,

  // Ring writes and their responses
  input logic i_write,
  input logic [ENTRY_CNT_W-1:0] i_write_count,
  input logic i_ack,
  input logic i_ack_error,
  input logic [31:0] i_acked_start,
  input logic [ENTRY_CNT_W-1:0] i_acked_count,

  // Ring reads and the entries held on chip
  input logic i_read_busy,
  input logic i_read_done,
  input logic i_read_error,
  input logic [ENTRY_CNT_W-1:0] i_read_count,
  input logic i_held_pop,
  input logic i_stage_move,

  output logic [31:0] o_head,
  output logic [31:0] o_tail,
  output logic [RING_COUNT_W-1:0] o_count,
  output logic [RING_COUNT_W-1:0] o_readable,
  output logic [31:0] o_ring_head,
  output logic [HELD_W-1:0] o_held,

  // Lost spans
  output logic o_hole_valid,
  output logic [31:0] o_hole_start,
  output logic o_hole_skip,
  output logic o_fail_valid,
  output logic [31-ENTRY_IDX_W:0] o_fail_line,
  output logic [ENTRY_CNT_W-1:0] o_failed_count,
  output logic [LOSS_W-1:0] o_lost,
  output logic o_loss_busy,
  output logic o_read_hold
);

  localparam int unsigned DELTA_W = 8;
  localparam int unsigned HIGH_W = RING_COUNT_W - DELTA_W;
  localparam int unsigned LOSS_STEP = 2 ** (LOSS_W - 1);
  localparam int unsigned UNACKED_W = $clog2(WRITE_DEPTH * LINE_ENTRIES + 1);

  logic [31:0] head_r;
  logic [31:0] tail_r;
  logic [RING_COUNT_W-1:0] ring_count_r;
  logic [RING_COUNT_W-1:0] ring_count_nxt;
  logic [HIGH_W-1:0] ring_up_r;
  logic [HIGH_W-1:0] ring_down_r;
  logic [HIGH_W-1:0] ring_up_nxt;
  logic [HIGH_W-1:0] ring_down_nxt;
  logic [UNACKED_W-1:0] unacked_r;
  logic [DELTA_W-1:0] ring_delta;
  logic [UNACKED_W-1:0] unacked_delta;
  logic [DELTA_W-1:0] ring_step_r;
  logic [UNACKED_W-1:0] unacked_step_r;
  logic ring_drop_r;
  logic [HELD_W-1:0] ring_held_r;
  logic [HELD_W-1:0] held_up;
  (* keep *) logic [HELD_W-1:0] held_kept;
  (* keep *) logic [HELD_W-1:0] held_kept_less;
  logic [32:0] head_less_held_r;
  logic [31:0] ring_head_r;
  logic [ENTRY_CNT_W-1:0] failed_count;
  logic fail_valid_r;
  logic [31:0] fail_start_r;
  logic [31:0] fail_end;
  logic [ENTRY_CNT_W-1:0] fail_count_r;
  logic open_valid_r;
  logic [31:0] open_start_r;
  logic [31:0] open_end_r;
  logic [31:0] queued_start;
  logic [31:0] queued_end;
  logic hole_queue_full;
  logic hole_queue_empty;
  logic hole_valid;
  logic [31:0] hole_start;
  logic [31:0] hole_end;
  logic hole_skip;
  logic skip_open;
  logic open_live;
  logic hole_push;
  logic hole_merge;
  logic merge_valid_r;
  logic [32:0] merge_gap_r;
  logic lost_valid_r;
  logic [RING_COUNT_W-1:0] lost_extra_r;
  logic [RING_COUNT_W-1:0] owed_r;
  logic owed_above;
  logic [RING_COUNT_W-1:0] owed_less_step;
  logic [LOSS_W-1:0] lost_step;

  // Advance a ring index with wrap at the ring size
  function automatic logic [31:0] ring_step(logic [31:0] index, logic [ENTRY_CNT_W-1:0] count,
                                            logic [31:0] entries);
    logic [31:0] sum;
    sum = index + 32'(count);
    ring_step = (sum >= entries) ? '0 : sum;
  endfunction

  // The end of a failed span is found from flops, after the response cycle
  assign fail_end = ring_step(fail_start_r, fail_count_r, i_ring_entries);
  assign failed_count = fail_valid_r ? fail_count_r : '0;

  // Lost spans wait in a queue, with the newest held apart so that one more
  // failure can still be recorded when the queue is full. That failure is
  // merged into the newest span, which also loses the entries between them.
  assign hole_valid = !hole_queue_empty || open_valid_r;
  assign hole_start = hole_queue_empty ? open_start_r : queued_start;
  assign hole_end = hole_queue_empty ? open_end_r : queued_end;
  assign hole_skip = hole_valid && (head_r == hole_start) && !i_read_busy;
  assign skip_open = hole_skip && hole_queue_empty;
  assign open_live = open_valid_r && !skip_open;
  assign hole_push = fail_valid_r && open_live && !hole_queue_full;
  assign hole_merge = fail_valid_r && open_live && hole_queue_full;

  imc_fifo #(
    .WIDTH(64),
    .DEPTH(HOLE_QUEUE_DEPTH)
  ) u_hole_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (hole_push),
    .i_data ({open_start_r, open_end_r}),
    .o_full (hole_queue_full),
    .i_pop  (hole_skip && !hole_queue_empty),
    .o_data ({queued_start, queued_end}),
    .o_empty(hole_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take a failed write into the counts a cycle after its response, off the
  // response path. Ring reads wait for that cycle, because the readable count
  // still holds the failed entries.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= 1'b0;
      fail_start_r <= '0;
      fail_count_r <= '0;
    end else begin
      fail_valid_r <= i_ack_error;
      fail_start_r <= i_acked_start;
      fail_count_r <= i_acked_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      open_start_r <= '0;
      open_end_r <= '0;
      merge_valid_r <= 1'b0;
      merge_gap_r <= '0;
      lost_valid_r <= 1'b0;
      lost_extra_r <= '0;
    end else begin
      if (fail_valid_r) begin
        open_valid_r <= 1'b1;
        if (!hole_merge) open_start_r <= fail_start_r;
        open_end_r <= fail_end;
      end else if (skip_open) begin
        open_valid_r <= 1'b0;
      end

      // Count the entries between merged spans over two cycles, the difference
      // first and then its wrap
      merge_valid_r <= hole_merge;
      merge_gap_r <= {1'b0, fail_start_r} - {1'b0, open_end_r};
      lost_valid_r <= merge_valid_r;
      lost_extra_r <= RING_COUNT_W'(merge_gap_r[32] ? merge_gap_r[31:0] + i_ring_entries
                                    : merge_gap_r[31:0]);
    end
  end

  // Take lost entries off the counts at most LOSS_STEP a cycle, so that they join
  // the small count step. Reads, claims and the foreground wait meanwhile.
  // A new loss joins the owed count in a cycle of its own
  assign owed_above = owed_r > RING_COUNT_W'(LOSS_STEP);
  assign owed_less_step = owed_above ? owed_r - RING_COUNT_W'(LOSS_STEP) : '0;

  always_comb begin
    if (lost_valid_r) lost_step = '0;
    else if (owed_above) lost_step = LOSS_W'(LOSS_STEP);
    else lost_step = owed_r[LOSS_W-1:0];
  end

  // Select the sum or the difference at the end, since the loss flag drives many loads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else if (lost_valid_r) begin
      owed_r <= owed_r + lost_extra_r;
    end else begin
      owed_r <= owed_less_step;
    end
  end

  // Head, tail and the entries between them. The counts take each change a
  // cycle later, so that the step starts at flops. A count that is briefly low
  // only delays a read, and ring reads wait while a drop is on its way.
  assign ring_delta = (i_write ? DELTA_W'(i_write_count) : '0)
                      - (i_read_done ? DELTA_W'(i_read_count) : '0) - DELTA_W'(failed_count)
                      - DELTA_W'(lost_step);
  assign unacked_delta = (i_write ? UNACKED_W'(i_write_count) : '0)
                         - (i_ack ? UNACKED_W'(i_acked_count) : '0);

  imc_alloc_step #(
    .WIDTH (RING_COUNT_W),
    .STEP_W(DELTA_W)
  ) u_count_step (
    .i_count(ring_count_r),
    .i_high_up(ring_up_r),
    .i_high_down(ring_down_r),
    .i_step(ring_step_r),
    .o_count(ring_count_nxt),
    .o_high_up(ring_up_nxt),
    .o_high_down(ring_down_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      ring_count_r <= '0;
      ring_up_r <= 1;
      ring_down_r <= '1;
      unacked_r <= '0;
      ring_step_r <= '0;
      unacked_step_r <= '0;
      ring_drop_r <= 1'b0;
    end else begin
      if (i_read_done) head_r <= ring_step(head_r, i_read_count, i_ring_entries);
      else if (hole_skip) head_r <= hole_end;
      if (i_write) tail_r <= ring_step(tail_r, i_write_count, i_ring_entries);
      ring_count_r <= ring_count_nxt;
      ring_up_r <= ring_up_nxt;
      ring_down_r <= ring_down_nxt;
      unacked_r <= unacked_r + unacked_step_r;
      ring_step_r <= ring_delta;
      unacked_step_r <= unacked_delta;
      ring_drop_r <= i_read_done || (failed_count != '0) || (lost_step != '0);
    end
  end

  // Count ring entries still held on chip, which stay in the ring until they are
  // handed out. The reported head includes them, so the ring read after FLUSH
  // leaves the ring image as FLUSH wrote it. The report takes two cycles, one
  // for the difference and one for the wrap. A pop comes late with the foreground
  // take, so it only picks the count less one, from kept nets that synthesis does
  // not fold together.
  assign held_up = (i_read_done && !i_read_error) ? HELD_W'(i_read_count) : '0;
  assign held_kept = ring_held_r + held_up - HELD_W'(i_stage_move);
  assign held_kept_less = held_kept - HELD_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_held_r <= '0;
      head_less_held_r <= '0;
      ring_head_r <= '0;
    end else begin
      ring_held_r <= i_held_pop ? held_kept_less : held_kept;
      head_less_held_r <= {1'b0, head_r} - 33'(ring_held_r);
      ring_head_r <= head_less_held_r[32] ? head_less_held_r[31:0] + i_ring_entries
                     : head_less_held_r[31:0];
    end
  end

  assign o_head = head_r;
  assign o_tail = tail_r;
  assign o_count = ring_count_r;
  assign o_readable = ring_count_r - RING_COUNT_W'(unacked_r);
  assign o_ring_head = ring_head_r;
  assign o_held = ring_held_r;
  assign o_hole_valid = hole_valid;
  assign o_hole_start = hole_start;
  assign o_hole_skip = hole_skip;
  assign o_fail_valid = fail_valid_r;
  assign o_fail_line = fail_start_r[31:ENTRY_IDX_W];
  assign o_failed_count = failed_count;
  assign o_lost = lost_step;
  assign o_loss_busy = fail_valid_r || merge_valid_r || lost_valid_r || (owed_r != '0);
  assign o_read_hold = o_loss_busy || ring_drop_r;

`ifndef SYNTHESIS
  a_ring_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ring_up_r == ring_count_r[RING_COUNT_W-1:DELTA_W] + 1'b1
    && ring_down_r == ring_count_r[RING_COUNT_W-1:DELTA_W] - 1'b1)
  else $error("ring count copies out of step");
  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ring_count_r) <= i_ring_entries)
  else $error("free ring overflow");
  a_unacked_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) RING_COUNT_W'(unacked_r) <= ring_count_r)
  else $error("more unacknowledged ring entries than ring entries");

  // Entries from the head, and whether a ring write has failed since reset
  logic [31:0] live;
  logic [31:0] live_end;
  logic write_failed_r;

  assign live = 32'(ring_count_r) + 32'(signed'(ring_step_r));
  assign live_end = (head_r + live >= i_ring_entries) ? head_r + live - i_ring_entries
                    : head_r + live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_failed_r <= 1'b0;
    else if (i_ack_error) write_failed_r <= 1'b1;
  end

  a_positions_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_entries == '0 || (head_r < i_ring_entries && tail_r < i_ring_entries))
  else $error("ring position past the ring size");
  a_live_ends_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_entries != '0 && !hole_valid && !o_loss_busy |-> live <= i_ring_entries
                                                           && live_end == tail_r)
  else $error("ring entries from the head do not end at the tail");
  a_step_late_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ring_drop_r |-> !ring_step_r[DELTA_W-1]
                     && ring_step_r - DELTA_W'(signed'(unacked_step_r)) <= DELTA_W'(LINE_ENTRIES))
  else $error("ring count late by more than the acknowledged entries");
  a_no_loss_without_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !write_failed_r |-> !fail_valid_r && !open_valid_r && hole_queue_empty && !merge_valid_r
                        && !lost_valid_r && owed_r == '0)
  else $error("ring loss with no failed write");
`endif

endmodule
