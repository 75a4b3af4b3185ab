// Chunk allocator

module imc_alloc
  import imc_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH   = 32,
  parameter int unsigned GRACE_DEPTH      = 32,
  parameter int unsigned WRITE_DEPTH      = 4,
  parameter int unsigned HOLE_QUEUE_DEPTH = 4
) (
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
  output err_report_t [ALLOC_ERR_REPORTS-1:0] o_err
);

  // Every count of chunks fits CHUNK_W + 1 bits, because the pool holds each
  // chunk index at most once. Ring positions keep the width of RING_ENTRIES.
  localparam int unsigned RING_COUNT_W = CHUNK_W + 1;
  localparam int unsigned FREE_W = CHUNK_W + 2;
  localparam int unsigned PF_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LINE_ENTRIES = LINE_BYTES / 4;
  localparam int unsigned ENTRY_IDX_W = $clog2(LINE_ENTRIES);
  localparam int unsigned ENTRY_CNT_W = ENTRY_IDX_W + 1;
  localparam int unsigned HELD_W = $clog2(PREFETCH_DEPTH + LINE_ENTRIES + 1);
  localparam int unsigned CLAIMED_W = 8;
  localparam int unsigned LOSS_W = 7;
  localparam int unsigned ERR_READ = 0;
  localparam int unsigned ERR_WRITE = 1;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_DRAIN,
    FLUSH_MOVE,
    FLUSH_ACK
  } flush_state_e;

  // Configuration copies
  logic [31:0] ring_entries_r;
  logic [31:0] reserve_r;
  addr_t ring_base_r;

  // Ring state
  logic [31:0] head;
  logic [31:0] tail;
  logic [RING_COUNT_W-1:0] ring_count;
  logic [RING_COUNT_W-1:0] readable;
  logic [HELD_W-1:0] ring_held;
  logic hole_valid;
  logic [31:0] hole_start;
  logic hole_skip;
  logic fail_valid;
  logic [31-ENTRY_IDX_W:0] fail_line;
  logic [ENTRY_CNT_W-1:0] failed_count;
  logic [LOSS_W-1:0] lost_extra;
  logic loss_busy;
  logic read_hold;

  // Ring read and its staged line
  logic read_room;
  logic read_busy;
  logic read_done;
  logic read_error;
  logic [ENTRY_CNT_W-1:0] read_count;
  addr_t read_addr;
  chunk_t stage_chunk;
  logic [ENTRY_CNT_W-1:0] stage_left;
  logic stage_move;
  logic flush_cycle;

  // Gather line and ring write
  logic gather_full;
  logic [ENTRY_CNT_W-1:0] gather_count;
  logic gather_pop;
  chunk_t gather_chunk;
  logic gather_flush;
  logic gather_write;
  logic w_pending;
  logic write_ack;
  logic write_error;
  logic [31:0] acked_start;
  logic [ENTRY_CNT_W-1:0] acked_count;
  logic write_queue_empty;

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
  logic add_accept;
  logic free_valid;
  chunk_t free_chunk;
  logic free_to_pf;
  logic free_to_gather;
  logic free_accept;

  // Counts and claims
  logic [FREE_W-1:0] avail;
  logic [CLAIMED_W-1:0] claimed;
  logic above_reserve;
  logic fg_allowed;
  logic claim_gnt;

  // Commands and reports
  flush_state_e flush_state_r;
  logic flush_idle;
  logic flush_move;
  logic flush_done_r;
  logic add_done_r;
  logic add_error_r;
  logic refill_r;
  err_report_t [ALLOC_ERR_REPORTS-1:0] err_r;

  assign flush_idle = (flush_state_r == FLUSH_IDLE);
  assign flush_move = (flush_state_r == FLUSH_MOVE);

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
    if (!flush_move) begin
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
  assign free_accept = free_to_pf || free_to_gather;
  assign grace_pop = free_accept && grace_valid;
  assign add_accept = add_busy_r && free_accept && !grace_valid;

  // Drain the staged ring line into the prefetch buffer
  assign pf_push0 = (stage_left != '0) && pf_room0 && flush_idle;

  // Refill from the gather line only while the ring holds nothing. A full line
  // gives up nothing, or its last entry would be both written and kept. With the
  // ring empty a full line is written at once, so this also covers a line that is
  // being written.
  assign gather_pop = !free_valid && flush_idle && (gather_count != '0) && pf_room1
                      && (ring_count == '0) && !read_busy && (stage_left == '0)
                      && !gather_full;

  assign pf_push1 = free_to_pf || gather_pop;
  assign pf_chunk1 = gather_pop ? gather_chunk : free_chunk;

  // Pops: claimed takes first, then foreground, then FLUSH
  assign take_pop = i_take && o_take_valid;
  assign fg_pop = i_fg_take && o_fg_avail;
  assign flush_pop = flush_move && !gather_full && (stage_left == '0) && !pf_empty;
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
  assign o_take_valid = !pf_empty && (claimed != '0) && flush_idle;
  assign o_take_chunk = pf_chunk;
  assign o_fg_avail   = !pf_empty && fg_allowed && flush_idle && !claim_gnt && !take_pop;
  assign o_fg_chunk   = pf_chunk;

  imc_alloc_count #(
    .FREE_W(FREE_W),
    .CLAIMED_W(CLAIMED_W),
    .ENTRY_CNT_W(ENTRY_CNT_W),
    .LOSS_W(LOSS_W)
  ) u_count (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_reserve(reserve_r),
    .i_flush_idle(flush_idle),
    .i_claim_valid(i_claim_valid),
    .i_claim_count(i_claim_count),
    .i_claim_present(i_claim_present),
    .i_claim_full(i_claim_full),
    .o_claim_gnt(claim_gnt),
    .i_release_valid(i_release_valid),
    .i_release_count(i_release_count),
    .i_free_accept(free_accept),
    .i_fg_pop(fg_pop),
    .i_take_pop(take_pop),
    .i_read_loss(read_error),
    .i_read_count(read_count),
    .i_failed_count(failed_count),
    .i_lost(lost_extra),
    .i_loss_busy(loss_busy),
    .o_above_reserve(above_reserve),
    .o_fg_allowed(fg_allowed),
    .o_avail(avail),
    .o_free_count(o_free_count),
    .o_claimed(claimed)
  );

  assign o_claim_gnt = claim_gnt;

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
      // A refused start leaves a running addition to go on
      if (i_pool_add_start && add_refuse) add_error_r <= 1'b1;
      if (i_pool_add_start && !add_refuse) begin
        add_busy_r <= 1'b1;
        add_next_r <= i_pool_base;
        add_left_r <= i_pool_count;
      end else if (add_accept) begin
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
  assign read_room = flush_idle ? (pf_count <= PF_CNT_W'(PREFETCH_DEPTH - LINE_ENTRIES))
                     : flush_cycle;

  imc_alloc_reader #(
    .RING_COUNT_W(RING_COUNT_W)
  ) u_reader (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_base(ring_base_r),
    .i_head(head),
    .i_readable(readable),
    .i_hole_valid(hole_valid),
    .i_hole_start(hole_start),
    .i_hole_skip(hole_skip),
    .i_hold(read_hold),
    .i_room(read_room),
    .o_ar_valid(o_ar_valid),
    .o_ar(o_ar),
    .i_ar_ready(i_ar_ready),
    .i_r_valid(i_r_valid),
    .i_r_data(i_r.data),
    .i_r_error(i_r.resp[1]),
    .o_busy(read_busy),
    .o_done(read_done),
    .o_error(read_error),
    .o_count(read_count),
    .o_addr(read_addr),
    .i_advance(pf_push0 || stage_move),
    .o_stage_chunk(stage_chunk),
    .o_stage_left(stage_left)
  );

  assign stage_move = flush_move && (stage_left != '0) && !gather_full;

  // Gather line and ring writes
  imc_alloc_gather #(
    .WRITE_DEPTH(WRITE_DEPTH)
  ) u_gather (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_base(ring_base_r),
    .i_tail(tail),
    .i_free_valid(free_valid),
    .i_free_to_pf(free_to_pf),
    .i_free_chunk(free_chunk),
    .o_free_accept(free_to_gather),
    .i_flush_move(flush_move),
    .i_stage_left(stage_left),
    .i_stage_chunk(stage_chunk),
    .i_pf_empty(pf_empty),
    .i_pf_chunk(pf_chunk),
    .i_pop(gather_pop),
    .o_last_chunk(gather_chunk),
    .o_full(gather_full),
    .o_count(gather_count),
    .o_flush(gather_flush),
    .o_write(gather_write),
    .o_w_pending(w_pending),
    .o_w_valid(o_w_valid),
    .o_w(o_w),
    .i_w_ready(i_w_ready),
    .i_b_valid(i_b_valid),
    .o_ack(write_ack),
    .o_acked_start(acked_start),
    .o_acked_count(acked_count),
    .o_queue_empty(write_queue_empty)
  );

  assign write_error = write_ack && (i_b.resp[1] != 1'b0);

  // Ring positions, counts and lost spans
  imc_alloc_ring #(
    .RING_COUNT_W(RING_COUNT_W),
    .WRITE_DEPTH(WRITE_DEPTH),
    .HOLE_QUEUE_DEPTH(HOLE_QUEUE_DEPTH),
    .HELD_W(HELD_W),
    .LOSS_W(LOSS_W)
  ) u_ring (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_entries(ring_entries_r),
    .i_write(gather_write),
    .i_write_count(gather_count),
    .i_ack(write_ack),
    .i_ack_error(write_error),
    .i_acked_start(acked_start),
    .i_acked_count(acked_count),
    .i_read_busy(read_busy),
    .i_read_done(read_done),
    .i_read_error(read_error),
    .i_read_count(read_count),
    .i_held_pop(pf_pop && pf_from_ring),
    .i_stage_move(stage_move),
    .o_head(head),
    .o_tail(tail),
    .o_count(ring_count),
    .o_readable(readable),
    .o_ring_head(o_ring_head),
    .o_held(ring_held),
    .o_hole_valid(hole_valid),
    .o_hole_start(hole_start),
    .o_hole_skip(hole_skip),
    .o_fail_valid(fail_valid),
    .o_fail_line(fail_line),
    .o_failed_count(failed_count),
    .o_lost(lost_extra),
    .o_loss_busy(loss_busy),
    .o_read_hold(read_hold)
  );

  assign o_ring_tail = tail;

  // FLUSH cycles ring lines from the head to the tail until the head has passed
  // every lost span, so that the free chunks sit together from the head.
  assign flush_cycle = flush_move && pf_empty && hole_valid;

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
          if (grace_empty && !add_busy_r && !read_busy) flush_state_r <= FLUSH_MOVE;
        end
        FLUSH_MOVE: begin
          if (gather_flush && (gather_count == '0 || gather_write) && !read_busy && !hole_valid)
          begin
            flush_state_r <= FLUSH_ACK;
          end
        end
        FLUSH_ACK: begin
          if (!w_pending && write_queue_empty && !loss_busy) begin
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

  // Report each failed ring read and each failed ring write in its own element,
  // a write a cycle after its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
      err_r <= '0;
    end else begin
      refill_r <= pf_push0 || pf_push1 || free_accept || i_release_valid;
      err_r[ERR_READ].valid <= read_error;
      err_r[ERR_READ].kind <= ERR_RING;
      err_r[ERR_READ].addr <= read_addr;
      err_r[ERR_WRITE].valid <= fail_valid;
      err_r[ERR_WRITE].kind <= ERR_RING;
      err_r[ERR_WRITE].addr <= ring_base_r + ADDR_W'({fail_line, 6'b0});
    end
  end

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
  logic [31:0] avail_wide;
  int unsigned read_errors;
  int unsigned write_errors;
  int unsigned read_reports;
  int unsigned write_reports;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned.delete();
      in_pool.delete();
      lost_r <= '0;
      held_r <= '0;
      read_errors <= 0;
      write_errors <= 0;
      read_reports <= 0;
      write_reports <= 0;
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
      if (add_accept) begin
        assert (!in_pool.exists(add_next_r))
        else $error("chunk %0d added to the pool twice", add_next_r);
        in_pool[add_next_r] = 1'b1;
      end
      lost_r <= lost_r + (read_error ? 32'(read_count) : '0) + 32'(failed_count) + 32'(lost_extra);
      held_r <= held_r + 32'(pf_pop && !flush_pop) - 32'(grace_pop);
      read_errors <= read_errors + 32'(read_error);
      write_errors <= write_errors + 32'(write_error);
      read_reports <= read_reports + 32'(o_err[ERR_READ].valid);
      write_reports <= write_reports + 32'(o_err[ERR_WRITE].valid);
    end
  end
  /* verilator lint_on BLKSEQ */

  // The ring count takes its step a cycle late
  assign buffered = 32'(pf_count) + 32'(stage_left) + 32'(gather_count) + 32'(ring_count)
                    + 32'(signed'(u_ring.ring_step_r));
  assign avail_wide = {{(32 - FREE_W) {avail[FREE_W-1]}}, avail};

  a_free_plus_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_wide + 32'(claimed) + held_r + lost_r == pool_total_r)
  else $error("free plus allocated chunks differ from the pool");
  a_buffered_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffered == avail_wide + 32'(claimed))
  else $error("buffered chunks differ from the free count");
  a_held_in_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(ring_held) <= 32'(pf_count) + 32'(stage_left))
  else $error("more ring entries held than buffered");
  // Follow one chunk of the pool, picked at random as it is added, through every
  // place it can be in. The ring is followed through the entries written to it,
  // between the head and the tail. A ring error can lose the chunk, so it ends
  // the watch.
  chunk_t ring_shadow[logic [31:0]];
  logic [31:0] ring_position[chunk_t];
  chunk_t watch_r;
  bit watch_valid_r;
  logic [31:0] watch_lost_r;
  int unsigned watch_places;
  logic [31:0] ring_live;
  logic [3:0] claim_wait_r;
  logic [32:0] claim_need_check;
  logic claim_covered;

  /* verilator lint_off BLKSEQ */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_shadow.delete();
      ring_position.delete();
      watch_valid_r <= 1'b0;
      watch_r <= '0;
      watch_lost_r <= '0;
    end else begin
      if (o_w_valid && i_w_ready) begin
        for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
          if (o_w.strb[4*entry]) begin
            logic [31:0] position;
            position = 32'((o_w.addr - ring_base_r) >> 2) + 32'(entry);
            ring_shadow[position] = o_w.data[32*entry+:CHUNK_W];
            ring_position[o_w.data[32*entry+:CHUNK_W]] = position;
          end
        end
      end
      if (lost_r != watch_lost_r) begin
        watch_valid_r <= 1'b0;
        watch_lost_r  <= lost_r;
      end else if (add_accept && (!watch_valid_r || $urandom_range(15) == 0)) begin
        watch_valid_r <= 1'b1;
        watch_r <= add_next_r;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    logic [31:0] position;
    logic [31:0] offset;
    logic [31:0] span;
    offset = '0;
    span = '0;
    watch_places = 32'(owned.exists(watch_r));
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      position = 32'(u_prefetch.rd_ptr_r) + 32'(index);
      if (index < int'(pf_count) && u_prefetch.mem_r[position%PREFETCH_DEPTH] == watch_r) begin
        watch_places++;
      end
    end
    for (int index = 0; index < GRACE_DEPTH; index++) begin
      position = 32'(u_grace.u_list.rd_ptr_r) + 32'(index);
      if (index < int'(u_grace.u_list.count_r)
          && u_grace.u_list.mem_r[position%GRACE_DEPTH][CHUNK_W-1:0] == watch_r) begin
        watch_places++;
      end
    end
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      if (entry >= int'(u_reader.stage_pos_r) && entry < int'(u_reader.stage_pos_r) + int'(stage_left)
          && u_reader.stage_r[entry][CHUNK_W-1:0] == watch_r) begin
        watch_places++;
      end
      if (entry >= int'(tail[ENTRY_IDX_W-1:0])
          && entry < int'(tail[ENTRY_IDX_W-1:0]) + int'(gather_count)
          && u_gather.gather_r[entry] == watch_r) begin
        watch_places++;
      end
      if (o_w_valid && o_w.strb[4*entry] && o_w.data[32*entry+:CHUNK_W] == watch_r) watch_places++;
    end
    ring_live = 32'(ring_count) + 32'(signed'(u_ring.ring_step_r));
    if (ring_position.exists(watch_r)) begin
      position = ring_position[watch_r];
      offset = (position >= head) ? position - head : position + ring_entries_r - head;
      span = (tail >= head) ? tail - head : tail + ring_entries_r - head;
      if ((span == '0 ? ring_live != '0 : offset < span) && ring_shadow[position] == watch_r
          && !(o_w_valid && (position - 32'((o_w.addr - ring_base_r) >> 2)) < LINE_ENTRIES
               && o_w.strb[4*(position%LINE_ENTRIES)])) begin
        watch_places++;
      end
    end
  end

  // A claim that the free count covers waits only for the grant pipeline
  always_comb begin
    claim_need_check = 33'(i_claim_count);
    if (!i_claim_full && 33'(reserve_r) + 33'(i_claim_count)
        > 33'(i_claim_present) + claim_need_check) begin
      claim_need_check = 33'(reserve_r) + 33'(i_claim_count) - 33'(i_claim_present);
    end
  end

  assign claim_covered = i_claim_valid && !claim_gnt && !avail[FREE_W-1]
                         && 33'(avail[FREE_W-2:0]) >= claim_need_check && flush_idle && !fg_pop
                         && !loss_busy && !u_count.loss_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !claim_covered) claim_wait_r <= '0;
    else claim_wait_r <= claim_wait_r + 1'b1;
  end

  a_chunk_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_valid_r && lost_r == watch_lost_r |-> watch_places == 1)
  else $error("chunk %0d is in %0d places", watch_r, watch_places);
  a_claim_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_wait_r <= 4'd4)
  else $error("a covered claim waited %0d cycles", claim_wait_r);
  a_report_every_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_reports <= read_errors && read_errors <= read_reports + 1
    && write_reports <= write_errors && write_errors <= write_reports + 2)
  else $error("ring error reports differ from the ring errors");

  // Ring writes from the oldest unacknowledged one, which must end at the tail
  localparam int unsigned QUEUE_PTR_W = (WRITE_DEPTH > 1) ? $clog2(WRITE_DEPTH) : 1;
  localparam int unsigned UNACKED_W = $clog2(WRITE_DEPTH * LINE_ENTRIES + 1);

  logic [31:0] queued;
  logic [31:0] queue_end;
  logic queue_chained;
  logic [UNACKED_W-1:0] unacked_total;

  assign unacked_total = u_ring.unacked_r + u_ring.unacked_step_r;

  always_comb begin
    logic [QUEUE_PTR_W-1:0] slot;
    logic [31:0] start;
    logic [ENTRY_CNT_W-1:0] count;
    logic [31:0] sum;
    queued = '0;
    queue_end = tail;
    queue_chained = 1'b1;
    for (int index = 0; index < WRITE_DEPTH; index++) begin
      slot = QUEUE_PTR_W'((int'(u_gather.u_write_queue.rd_ptr_r) + index) % WRITE_DEPTH);
      {start, count} = u_gather.u_write_queue.mem_r[slot];
      sum = start + 32'(count);
      if (index < int'(u_gather.u_write_queue.count_r)) begin
        if (index != 0 && start != queue_end) queue_chained = 1'b0;
        queued = queued + 32'(count);
        queue_end = (sum >= ring_entries_r) ? '0 : sum;
      end
    end
  end

  a_pool_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ring_entries_r != '0 |-> 33'(pool_total_r) + (add_busy_r ? 33'(add_left_r) : '0)
                             <= 33'(ring_entries_r))
  else $error("pool larger than the ring");
  a_add_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    add_busy_r |-> add_left_r != '0 && 33'(add_next_r) + 33'(add_left_r) <= 33'(2 ** CHUNK_W))
  else $error("pool addition past the chunk index space");
  a_writes_end_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_chained && queue_end == tail
    && queued == 32'(unacked_total) && queued <= ring_live)
  else $error("queued ring writes differ from the tail and the unacknowledged count");
  a_read_acknowledged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_busy |-> 32'(read_count) + queued <= ring_live)
  else $error("ring read of entries whose write is not acknowledged");
`endif

endmodule
