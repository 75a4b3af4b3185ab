// Chunk allocator

module imc_alloc
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input addr_t i_ring_base,
  input logic [31:0] i_ring_entries,
  input logic [31:0] i_reserve,

  // Foreground allocation
  output logic   o_fg_avail,
  output chunk_t o_fg_chunk,
  input  logic   i_fg_take,

  // Claims from page operations
  input logic i_claim_valid,
  input logic [COUNT_W-1:0] i_claim_count,
  input logic [COUNT_W-1:0] i_claim_present,
  input logic i_claim_full,
  output logic o_claim_gnt,
  input logic i_take,
  output logic o_take_valid,
  output chunk_t o_take_chunk,
  input logic i_release_valid,
  input logic [COUNT_W-1:0] i_release_count,

  // Frees
  input  logic   i_free_valid,
  input  chunk_t i_free_chunk,
  output logic   o_free_ready,

  // Commands
  input logic i_pool_add_start,
  input chunk_t i_pool_base,
  input logic [31:0] i_pool_count,
  output logic o_pool_add_busy,
  output logic o_pool_add_done,
  output logic o_pool_add_error,
  input logic i_flush_req,
  output logic o_flush_done,
  input logic [3:0] i_epoch_gen,

  // Free ring in DRAM
  output logic   o_ar_valid,
  output dn_ar_t o_ar,
  input  logic   i_ar_ready,
  input  logic   i_r_valid,
  // Ring responses are routed here by ID, so the ID and read context go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  dn_r_t  i_r,
  output logic   o_w_valid,
  output dn_w_t  o_w,
  input  logic   i_w_ready,
  input  logic   i_b_valid,
  input  dn_b_t  i_b,
  /* verilator lint_on UNUSEDSIGNAL */

  // Status
  output logic [31:0] o_free_count,
  output logic [31:0] o_pool_count,
  output logic [31:0] o_ring_head,
  output logic [31:0] o_ring_tail,
  output logic o_pool_low,
  output logic o_refill,
  output err_report_t o_err
);

  localparam int unsigned PREFETCH_DEPTH = 32;
  localparam int unsigned PF_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LINE_ENTRIES = LINE_BYTES / 4;
  localparam int unsigned ENTRY_IDX_W = $clog2(LINE_ENTRIES);
  localparam int unsigned ENTRY_CNT_W = ENTRY_IDX_W + 1;
  localparam int unsigned RING_LINE_W = 32 - ENTRY_IDX_W;
  localparam int unsigned GRACE_DEPTH = 32;
  localparam int unsigned WRITE_DEPTH = 4;
  localparam int unsigned DELTA_W = 8;
  localparam int unsigned HELD_W = $clog2(PREFETCH_DEPTH + LINE_ENTRIES + 1);
  localparam int unsigned HOLE_QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = 32 + ENTRY_CNT_W;
  localparam int unsigned UNACKED_W = $clog2(WRITE_DEPTH * LINE_ENTRIES + 1);
  localparam int unsigned CLAIMED_W = 8;
  localparam int unsigned RESERVE_LOW_W = COUNT_W + 2;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_DRAIN,
    FLUSH_MOVE,
    FLUSH_ACK
  } flush_state_e;

  // Configuration copies
  logic [31:0] ring_entries_r;
  logic [31:0] reserve_r;
  logic [32-RESERVE_LOW_W:0] reserve_up_r;
  logic [32-RESERVE_LOW_W:0] reserve_down_r;
  addr_t ring_base_r;

  // Ring state
  logic [31:0] head_r;
  logic [31:0] tail_r;
  logic [31:0] ring_count_r;
  logic [UNACKED_W-1:0] unacked_r;
  logic [31:0] readable;
  logic [DELTA_W-1:0] ring_delta;
  logic [UNACKED_W-1:0] unacked_delta;
  logic [HELD_W-1:0] ring_held_r;
  logic [HELD_W-1:0] held_up;
  logic [HELD_W-1:0] held_down;
  logic [31:0] ring_head_r;

  // Ring read and its staged line
  logic ar_valid_r;
  dn_ar_t ar_r;
  logic read_busy_r;
  logic [ENTRY_CNT_W-1:0] read_count_r;
  logic [ENTRY_CNT_W-1:0] line_room;
  logic [ENTRY_CNT_W-1:0] line_limit;
  logic [ENTRY_CNT_W-1:0] read_count;
  logic read_issue;
  logic flush_cycle;
  logic read_done;
  logic read_error;
  logic [LINE_ENTRIES-1:0][31:0] stage_r;
  logic [ENTRY_IDX_W-1:0] stage_pos_r;
  logic [ENTRY_CNT_W-1:0] stage_left_r;
  chunk_t stage_chunk;
  logic stage_move;

  // Gather line and ring write
  chunk_t gather_r[LINE_ENTRIES];
  logic [ENTRY_CNT_W-1:0] gather_count_r;
  logic [ENTRY_IDX_W-1:0] gather_start;
  logic [ENTRY_IDX_W-1:0] gather_slot;
  logic [ENTRY_IDX_W-1:0] gather_last;
  logic gather_full;
  logic gather_push;
  chunk_t gather_chunk;
  logic gather_pop;
  logic gather_flush;
  logic gather_write;
  logic w_valid_r;
  dn_w_t w_r;
  logic [LINE_ENTRIES-1:0][31:0] w_data;
  logic [LINE_ENTRIES-1:0][3:0] w_strb;
  logic write_queue_full;
  logic write_queue_empty;
  logic [ENTRY_CNT_W-1:0] acked_count;
  logic [31:0] acked_start;
  logic [31:0] acked_end;
  logic [RING_LINE_W-1:0] acked_line;
  logic [DELTA_W-1:0] failed_count;
  logic fail_valid_r;
  logic [31:0] fail_start_r;
  logic [31:0] fail_end_r;
  logic [ENTRY_CNT_W-1:0] fail_count_r;

  // Ring spans lost to failed writes, oldest first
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
  logic hole_ahead;
  logic skip_open;
  logic open_live;
  logic hole_push;
  logic hole_merge;
  logic merge_valid_r;
  logic [31:0] merge_from_r;
  logic [31:0] merge_to_r;
  logic lost_valid_r;
  logic [31:0] lost_extra_r;
  logic [31:0] lost_extra;

  // Prefetch buffer
  logic pf_push0;
  logic pf_push1;
  chunk_t pf_chunk1;
  logic pf_pop;
  chunk_t pf_chunk;
  logic pf_from_ring;
  logic pf_empty;
  logic [PF_CNT_W-1:0] pf_count;
  logic pf_room0;
  logic pf_room1;
  logic fg_pop;
  logic take_pop;
  logic flush_pop;

  // Free path
  logic grace_valid;
  chunk_t grace_chunk;
  logic grace_pop;
  logic grace_empty;
  logic add_busy_r;
  chunk_t add_next_r;
  logic [31:0] add_left_r;
  logic [31:0] pool_total_r;
  logic [32:0] pool_after_add;
  logic add_refuse;
  logic free_valid;
  chunk_t free_chunk;
  logic free_to_pf;
  logic free_to_gather;
  logic free_accept;

  // Counts and claims
  logic [31:0] avail_r;
  logic [CLAIMED_W-1:0] claimed_r;
  logic [DELTA_W-1:0] avail_delta;
  logic [CLAIMED_W-1:0] claimed_delta;
  logic above_reserve;
  logic avail_short;
  logic claim_seen_r;
  logic [32:0] claim_need_r;
  logic [32:0] claim_need;
  logic claim_gnt;

  // Commands and reports
  flush_state_e flush_state_r;
  logic flush_idle;
  logic flush_done_r;
  logic add_done_r;
  logic add_error_r;
  logic refill_r;
  err_report_t err_r;
  logic write_error;
  logic held_error_r;
  addr_t held_addr_r;

  // Advance a ring index with wrap at the ring size
  function automatic logic [31:0] ring_step(logic [31:0] index, logic [ENTRY_CNT_W-1:0] count,
                                            logic [31:0] entries);
    logic [31:0] sum;
    sum = index + 32'(count);
    ring_step = (sum >= entries) ? '0 : sum;
  endfunction

  assign flush_idle = (flush_state_r == FLUSH_IDLE);

  // Copy the configuration into local flops, so that the counter paths start
  // here and not at the register block. A change takes effect within two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_r <= '0;
      ring_entries_r <= '0;
      reserve_r <= '0;
    end else begin
      ring_base_r <= i_ring_base;
      ring_entries_r <= i_ring_entries;
      reserve_r <= i_reserve;
    end
  end

  // Grace list
  imc_alloc_grace #(
    .DEPTH(GRACE_DEPTH)
  ) u_grace (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_free_valid(i_free_valid),
    .i_free_chunk(i_free_chunk),
    .o_free_ready(o_free_ready),
    .i_epoch_gen(i_epoch_gen),
    .o_valid(grace_valid),
    .o_chunk(grace_chunk),
    .i_pop(grace_pop),
    .o_empty(grace_empty)
  );

  // Pick the next chunk of the free path, grace list first
  always_comb begin
    free_valid = 1'b0;
    free_chunk = add_next_r;
    if (flush_state_r != FLUSH_MOVE) begin
      if (grace_valid) begin
        free_valid = 1'b1;
        free_chunk = grace_chunk;
      end else if (add_busy_r) begin
        free_valid = 1'b1;
      end
    end
  end

  // Route freed chunks to the prefetch buffer, else to the gather line
  assign pf_room0 = (pf_count < PF_CNT_W'(PREFETCH_DEPTH));
  assign pf_room1 = ({1'b0, pf_count} + (PF_CNT_W + 1)'(pf_push0)) < (PF_CNT_W + 1)'(PREFETCH_DEPTH);
  assign free_to_pf = free_valid && pf_room1 && flush_idle;
  assign free_to_gather = free_valid && !free_to_pf && !gather_full;
  assign free_accept = free_to_pf || free_to_gather;
  assign grace_pop = free_accept && grace_valid;

  // Drain the staged ring line into the prefetch buffer
  assign stage_chunk = stage_r[stage_pos_r][CHUNK_W-1:0];
  assign pf_push0 = (stage_left_r != '0) && pf_room0 && flush_idle;

  // Refill from the gather line only while the ring holds nothing. A line that is
  // being written gives up nothing, or its last entry would be both written and kept.
  assign gather_pop = !free_valid && flush_idle && (gather_count_r != '0) && pf_room1
                      && (ring_count_r == '0) && !read_busy_r && (stage_left_r == '0)
                      && !gather_write;
  assign gather_last = gather_start + gather_count_r[ENTRY_IDX_W-1:0] - 1'b1;

  assign pf_push1 = free_to_pf || gather_pop;
  assign pf_chunk1 = gather_pop ? gather_r[gather_last] : free_chunk;

  // Pops: claimed takes first, then foreground, then FLUSH
  assign take_pop = i_take && o_take_valid;
  assign fg_pop = i_fg_take && o_fg_avail;
  assign flush_pop = (flush_state_r == FLUSH_MOVE) && !gather_full && (stage_left_r == '0)
                     && !pf_empty;
  assign pf_pop = take_pop || fg_pop || flush_pop;

  imc_alloc_prefetch #(
    .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push0(pf_push0),
    .i_chunk0(stage_chunk),
    .i_push1(pf_push1),
    .i_chunk1(pf_chunk1),
    .i_pop(pf_pop),
    .o_chunk(pf_chunk),
    .o_from_ring(pf_from_ring),
    .o_empty(pf_empty),
    .o_count(pf_count)
  );

  // Foreground and claimed chunks

  // Ring losses after a claim can take the free count below zero, so its top bit
  // marks a shortfall that only frees and additions can make up
  assign avail_short = avail_r[31];
  assign above_reserve = !avail_short && (avail_r > reserve_r);
  assign o_take_valid = !pf_empty && (claimed_r != '0) && flush_idle;
  assign o_take_chunk = pf_chunk;
  assign o_fg_avail = !pf_empty && above_reserve && flush_idle && !claim_gnt && !take_pop;
  assign o_fg_chunk = pf_chunk;

  // Hold the claim threshold a cycle to keep the compare off the count adder. The
  // reserve moves by the small signed difference of count and present, so only its
  // low bits are added, and the high bits pick a copy held one up or one down.
  always_comb begin
    logic [COUNT_W:0] change;
    logic [RESERVE_LOW_W+1:0] low_sum;
    logic [32-RESERVE_LOW_W:0] high;
    change = {1'b0, i_claim_count} - {1'b0, i_claim_present};
    low_sum = {2'b00, reserve_r[RESERVE_LOW_W-1:0]}
              + {{(RESERVE_LOW_W + 1 - COUNT_W) {change[COUNT_W]}}, change};
    unique case (low_sum[RESERVE_LOW_W+1:RESERVE_LOW_W])
      2'b01:   high = reserve_up_r;
      2'b11:   high = reserve_down_r;
      default: high = {1'b0, reserve_r[31:RESERVE_LOW_W]};
    endcase
    if (i_claim_full || (reserve_r < 32'(i_claim_present))) begin
      claim_need = 33'(i_claim_count);
    end else begin
      claim_need = {high, low_sum[RESERVE_LOW_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_up_r   <= '0;
      reserve_down_r <= '0;
    end else begin
      reserve_up_r   <= {1'b0, reserve_r[31:RESERVE_LOW_W]} + 1'b1;
      reserve_down_r <= {1'b0, reserve_r[31:RESERVE_LOW_W]} - 1'b1;
    end
  end

  assign claim_gnt = i_claim_valid && claim_seen_r && flush_idle && !avail_short
                     && ({1'b0, avail_r} >= claim_need_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_seen_r <= 1'b0;
      claim_need_r <= '0;
    end else begin
      claim_seen_r <= i_claim_valid && !claim_gnt;
      claim_need_r <= claim_need;
    end
  end

  assign o_claim_gnt = claim_gnt;

  // Count changes of this cycle
  always_comb begin
    avail_delta   = DELTA_W'(free_accept) - DELTA_W'(fg_pop);
    claimed_delta = -CLAIMED_W'(take_pop);
    if (claim_gnt) begin
      avail_delta   = avail_delta - DELTA_W'(i_claim_count);
      claimed_delta = claimed_delta + CLAIMED_W'(i_claim_count);
    end
    if (i_release_valid) begin
      avail_delta   = avail_delta + DELTA_W'(i_release_count);
      claimed_delta = claimed_delta - CLAIMED_W'(i_release_count);
    end
    if (read_error) avail_delta = avail_delta - DELTA_W'(read_count_r);
    avail_delta = avail_delta - failed_count;
  end

  assign lost_extra = lost_valid_r ? lost_extra_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r   <= '0;
      claimed_r <= '0;
    end else begin
      avail_r   <= avail_r + {{(32 - DELTA_W) {avail_delta[DELTA_W-1]}}, avail_delta} - lost_extra;
      claimed_r <= claimed_r + claimed_delta;
    end
  end

  // Pool addition
  assign pool_after_add = {1'b0, pool_total_r} + {1'b0, i_pool_count};
  assign add_refuse = add_busy_r || (i_pool_count == '0) || !flush_idle
                      || (pool_after_add > {1'b0, ring_entries_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_busy_r   <= 1'b0;
      add_next_r   <= '0;
      add_left_r   <= '0;
      pool_total_r <= '0;
      add_done_r   <= 1'b0;
      add_error_r  <= 1'b0;
    end else begin
      add_done_r  <= 1'b0;
      add_error_r <= 1'b0;
      if (i_pool_add_start) begin
        if (add_refuse) begin
          add_error_r <= 1'b1;
        end else begin
          add_busy_r <= 1'b1;
          add_next_r <= i_pool_base;
          add_left_r <= i_pool_count;
        end
      end else if (add_busy_r && free_accept && !grace_valid) begin
        pool_total_r <= pool_total_r + 1'b1;
        add_next_r   <= add_next_r + 1'b1;
        add_left_r   <= add_left_r - 1'b1;
        if (add_left_r == 32'd1) begin
          add_busy_r <= 1'b0;
          add_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_pool_add_busy = add_busy_r;
  assign o_pool_add_done = add_done_r;
  assign o_pool_add_error = add_error_r;
  assign o_pool_count = pool_total_r;

  // Ring read of the line at the head
  assign readable = ring_count_r - 32'(unacked_r);
  assign line_room = ENTRY_CNT_W'(LINE_ENTRIES) - {1'b0, head_r[ENTRY_IDX_W-1:0]};

  // Stop a read short of a lost span in the same ring line
  assign hole_ahead = hole_valid && (hole_start[31:ENTRY_IDX_W] == head_r[31:ENTRY_IDX_W])
                      && (hole_start[ENTRY_IDX_W-1:0] > head_r[ENTRY_IDX_W-1:0]);
  assign line_limit = hole_ahead ? ({1'b0, hole_start[ENTRY_IDX_W-1:0]}
                                    - {1'b0, head_r[ENTRY_IDX_W-1:0]}) : line_room;
  assign read_count = (readable < 32'(line_limit)) ? readable[ENTRY_CNT_W-1:0] : line_limit;
  assign hole_skip = hole_valid && (head_r == hole_start) && !read_busy_r;
  assign read_issue = !read_busy_r && (stage_left_r == '0) && (readable != '0) && !hole_skip
                      && !fail_valid_r
                      && (flush_idle ? (pf_count <= PF_CNT_W'(PREFETCH_DEPTH - LINE_ENTRIES))
                                     : flush_cycle);
  assign read_done = i_r_valid && read_busy_r && !ar_valid_r;
  assign read_error = read_done && (i_r.resp[1] != 1'b0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r <= '0;
      read_busy_r <= 1'b0;
      read_count_r <= '0;
      stage_pos_r <= '0;
      stage_left_r <= '0;
    end else begin
      if (read_issue) begin
        ar_valid_r <= 1'b1;
        read_busy_r <= 1'b1;
        read_count_r <= read_count;
        ar_r <= '0;
        ar_r.addr <= ring_base_r + ADDR_W'({head_r[31:ENTRY_IDX_W], 6'b0});
        ar_r.id <= DNID_RING;
        ar_r.ctx.code <= CODE_RAW;
      end else if (ar_valid_r && i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end

      if (read_done) begin
        read_busy_r <= 1'b0;
        if (!read_error) begin
          stage_pos_r  <= head_r[ENTRY_IDX_W-1:0];
          stage_left_r <= read_count_r;
        end
      end else if (pf_push0 || stage_move) begin
        stage_pos_r  <= stage_pos_r + 1'b1;
        stage_left_r <= stage_left_r - 1'b1;
      end
    end
  end

  assign stage_move = (flush_state_r == FLUSH_MOVE) && (stage_left_r != '0) && !gather_full;

  // Staged line needs no reset
  always_ff @(posedge i_clk) begin
    if (read_done) stage_r <= i_r.data;
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // Gather line fills upward from the tail
  assign gather_start = tail_r[ENTRY_IDX_W-1:0];
  assign gather_slot = gather_start + gather_count_r[ENTRY_IDX_W-1:0];
  assign gather_full = ({1'b0, gather_start} + gather_count_r) == ENTRY_CNT_W'(LINE_ENTRIES);

  always_comb begin
    gather_push  = free_to_gather;
    gather_chunk = free_chunk;
    if (flush_state_r == FLUSH_MOVE && !gather_full) begin
      if (stage_left_r != '0) begin
        gather_push  = 1'b1;
        gather_chunk = stage_chunk;
      end else if (!pf_empty) begin
        gather_push  = 1'b1;
        gather_chunk = pf_chunk;
      end
    end
  end

  // Write the gather line when it reaches the end of its ring line, or for FLUSH
  assign gather_flush = (flush_state_r == FLUSH_MOVE) && (stage_left_r == '0) && pf_empty;
  assign gather_write = (gather_count_r != '0) && (gather_full || gather_flush) && !w_valid_r
                        && !write_queue_full;

  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      w_data[entry] = {{(32 - CHUNK_W) {1'b0}}, gather_r[entry]};
      w_strb[entry] = ((ENTRY_CNT_W'(entry) >= {1'b0, gather_start})
                       && (ENTRY_CNT_W'(entry) < {1'b0, gather_start} + gather_count_r))
                      ? 4'hF : 4'h0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_count_r <= '0;
    end else if (gather_write) begin
      gather_count_r <= '0;
    end else if (gather_push) begin
      gather_count_r <= gather_count_r + 1'b1;
    end else if (gather_pop) begin
      gather_count_r <= gather_count_r - 1'b1;
    end
  end

  // Gather entries need no reset
  always_ff @(posedge i_clk) begin
    if (gather_push && !gather_write) gather_r[gather_slot] <= gather_chunk;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_r <= '0;
    end else begin
      if (gather_write) begin
        w_valid_r <= 1'b1;
        w_r.addr <= ring_base_r + ADDR_W'({tail_r[31:ENTRY_IDX_W], 6'b0});
        w_r.id <= DNID_RING;
        w_r.len <= '0;
        w_r.data <= w_data;
        w_r.strb <= w_strb;
        w_r.last <= 1'b1;
      end else if (w_valid_r && i_w_ready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w = w_r;

  // Entries and line of every ring write wait here for their B
  imc_fifo #(
    .WIDTH(QUEUE_W),
    .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (gather_write),
    .i_data ({tail_r, gather_count_r}),
    .o_full (write_queue_full),
    .i_pop  (i_b_valid && !write_queue_empty),
    .o_data ({acked_start, acked_count}),
    .o_empty(write_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign acked_line = acked_start[31:ENTRY_IDX_W];
  assign acked_end = ring_step(acked_start, acked_count, ring_entries_r);
  assign failed_count = fail_valid_r ? DELTA_W'(fail_count_r) : '0;

  // Lost spans wait in a queue, with the newest held apart so that one more
  // failure can still be recorded when the queue is full. That failure is
  // merged into the newest span, which also loses the entries between them.
  assign hole_valid = !hole_queue_empty || open_valid_r;
  assign hole_start = hole_queue_empty ? open_start_r : queued_start;
  assign hole_end = hole_queue_empty ? open_end_r : queued_end;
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
      fail_end_r   <= '0;
      fail_count_r <= '0;
    end else begin
      fail_valid_r <= write_error;
      fail_start_r <= acked_start;
      fail_end_r   <= acked_end;
      fail_count_r <= acked_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      open_start_r <= '0;
      open_end_r <= '0;
      merge_valid_r <= 1'b0;
      merge_from_r <= '0;
      merge_to_r <= '0;
      lost_valid_r <= 1'b0;
      lost_extra_r <= '0;
    end else begin
      if (fail_valid_r) begin
        open_valid_r <= 1'b1;
        if (!hole_merge) open_start_r <= fail_start_r;
        open_end_r <= fail_end_r;
      end else if (skip_open) begin
        open_valid_r <= 1'b0;
      end

      // Count the entries between merged spans over two cycles, off the response path
      merge_valid_r <= hole_merge;
      merge_from_r <= open_end_r;
      merge_to_r <= fail_start_r;
      lost_valid_r <= merge_valid_r;
      lost_extra_r <= (merge_to_r >= merge_from_r) ? merge_to_r - merge_from_r
                      : merge_to_r + ring_entries_r - merge_from_r;
    end
  end

  // Head, tail and the entries between them
  assign ring_delta = (gather_write ? DELTA_W'(gather_count_r) : '0)
                      - (read_done ? DELTA_W'(read_count_r) : '0) - failed_count;
  assign unacked_delta = (gather_write ? UNACKED_W'(gather_count_r) : '0)
                         - ((i_b_valid && !write_queue_empty) ? UNACKED_W'(acked_count) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      ring_count_r <= '0;
      unacked_r <= '0;
    end else begin
      if (read_done) head_r <= ring_step(head_r, read_count_r, ring_entries_r);
      else if (hole_skip) head_r <= hole_end;
      if (gather_write) tail_r <= ring_step(tail_r, gather_count_r, ring_entries_r);
      ring_count_r <= ring_count_r + {{(32 - DELTA_W) {ring_delta[DELTA_W-1]}}, ring_delta}
                      - lost_extra;
      unacked_r <= unacked_r + unacked_delta;
    end
  end

  // Count ring entries still held on chip, which stay in the ring until they are
  // handed out. The reported head includes them, so the ring read after FLUSH
  // leaves the ring image as FLUSH wrote it.
  assign held_up   = (read_done && !read_error) ? HELD_W'(read_count_r) : '0;
  assign held_down = HELD_W'(pf_pop && pf_from_ring) + HELD_W'(stage_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_held_r <= '0;
      ring_head_r <= '0;
    end else begin
      ring_held_r <= ring_held_r + held_up - held_down;
      ring_head_r <= (head_r >= 32'(ring_held_r)) ? head_r - 32'(ring_held_r)
                     : head_r + ring_entries_r - 32'(ring_held_r);
    end
  end

  assign o_ring_head = ring_head_r;
  assign o_ring_tail = tail_r;

  // FLUSH cycles ring lines from the head to the tail until the head has passed
  // every lost span, so that the free chunks sit together from the head.
  assign flush_cycle = (flush_state_r == FLUSH_MOVE) && pf_empty && hole_valid;

  // FLUSH writes every buffered chunk to the ring once the grace list is empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_state_r <= FLUSH_IDLE;
      flush_done_r  <= 1'b0;
    end else begin
      flush_done_r <= 1'b0;
      unique case (flush_state_r)
        FLUSH_IDLE: begin
          if (i_flush_req) flush_state_r <= FLUSH_DRAIN;
        end
        FLUSH_DRAIN: begin
          if (grace_empty && !add_busy_r && !read_busy_r) flush_state_r <= FLUSH_MOVE;
        end
        FLUSH_MOVE: begin
          if (gather_flush && (gather_count_r == '0 || gather_write) && !read_busy_r && !hole_valid)
          begin
            flush_state_r <= FLUSH_ACK;
          end
        end
        FLUSH_ACK: begin
          if (!w_valid_r && write_queue_empty && !fail_valid_r && !merge_valid_r && !lost_valid_r)
          begin
            if (hole_valid) begin
              flush_state_r <= FLUSH_MOVE;
            end else begin
              flush_state_r <= FLUSH_IDLE;
              flush_done_r  <= 1'b1;
            end
          end
        end
        default: flush_state_r <= FLUSH_IDLE;
      endcase
    end
  end

  assign o_flush_done = flush_done_r;

  // Status and reports, with a failed write held a cycle behind a failed read
  assign write_error  = i_b_valid && !write_queue_empty && (i_b.resp[1] != 1'b0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
      err_r <= '0;
      held_error_r <= 1'b0;
      held_addr_r <= '0;
    end else begin
      refill_r <= pf_push0 || pf_push1 || free_accept || i_release_valid;
      err_r <= '0;
      held_error_r <= 1'b0;
      if (read_error) begin
        err_r.valid <= 1'b1;
        err_r.kind  <= ERR_RING;
        err_r.addr  <= ar_r.addr;
      end else if (held_error_r) begin
        err_r.valid <= 1'b1;
        err_r.kind  <= ERR_RING;
        err_r.addr  <= held_addr_r;
      end
      if (write_error) begin
        if (read_error || held_error_r) begin
          held_error_r <= 1'b1;
          held_addr_r  <= ring_base_r + ADDR_W'({acked_line, 6'b0});
        end else begin
          err_r.valid <= 1'b1;
          err_r.kind  <= ERR_RING;
          err_r.addr  <= ring_base_r + ADDR_W'({acked_line, 6'b0});
        end
      end
    end
  end

  assign o_free_count = avail_short ? '0 : avail_r;
  assign o_pool_low = !above_reserve;
  assign o_refill = refill_r;
  assign o_err = err_r;

`ifndef SYNTHESIS
  // The bookkeeping below updates associative arrays in place, which needs blocking assignments
  /* verilator lint_off BLKSEQ */

  // Chunks handed out and chunks known to the pool, for the checks below
  bit owned[chunk_t];
  bit in_pool[chunk_t];
  logic [31:0] lost_r;
  logic [31:0] held_r;
  logic [31:0] buffered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned.delete();
      in_pool.delete();
      lost_r <= '0;
      held_r <= '0;
    end else begin
      if (pf_pop && !flush_pop) begin
        assert (!owned.exists(pf_chunk))
        else $error("chunk %0d handed out twice without a free", pf_chunk);
        owned[pf_chunk] = 1'b1;
      end
      if (i_free_valid && o_free_ready) begin
        assert (owned.exists(i_free_chunk))
        else $error("chunk %0d freed while not allocated", i_free_chunk);
        owned.delete(i_free_chunk);
      end
      if (add_busy_r && free_accept && !grace_valid) begin
        assert (!in_pool.exists(add_next_r))
        else $error("chunk %0d added to the pool twice", add_next_r);
        in_pool[add_next_r] = 1'b1;
      end
      lost_r <= lost_r + (read_error ? 32'(read_count_r) : '0) + 32'(failed_count) + lost_extra;
      held_r <= held_r + 32'(pf_pop && !flush_pop) - 32'(grace_pop);
    end
  end
  /* verilator lint_on BLKSEQ */

  assign buffered = 32'(pf_count) + 32'(stage_left_r) + 32'(gather_count_r) + ring_count_r;

  a_free_plus_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_r + 32'(claimed_r) + held_r + lost_r == pool_total_r)
  else $error("free plus allocated chunks differ from the pool");
  a_buffered_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buffered + lost_r == avail_r + 32'(claimed_r) + lost_r)
  else $error("buffered chunks differ from the free count");
  a_gather_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_push |-> !gather_full)
  else $error("push into a full gather line");
  a_stage_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_done && !read_error |-> stage_left_r == '0)
  else $error("ring line arrived over a staged line");
  a_held_in_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(ring_held_r) <= 32'(pf_count) + 32'(stage_left_r))
  else $error("more ring entries held than buffered");
  a_hole_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_issue && hole_valid |-> head_r != hole_start)
  else $error("ring read of a lost span");
  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_count_r <= ring_entries_r)
  else $error("free ring overflow");
  a_write_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !write_queue_empty)
  else $error("ring write response without a write");
  a_read_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> read_busy_r && !ar_valid_r)
  else $error("ring read data without a read");
  a_claim_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_gnt |-> 32'(claimed_r) + 32'(i_claim_count) < 2 ** CLAIMED_W)
  else $error("claimed chunks past the claim counter");
  a_claim_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> 32'(i_release_count) + 32'(take_pop) <= claimed_r)
  else $error("release of more chunks than claimed");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("ring read request changed while stalled");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("ring write changed while stalled");
`endif

endmodule
