// Chunk ownership proof harness

// The structure task proves the invariants of the buffers, pointers and counts,
// and the chunks task takes them as given
`ifdef ASSUME_STRUCTURE
`define STRUCTURE_CHECK(condition) assume (condition)
`else
`define STRUCTURE_CHECK(condition) assert (condition)
`endif

module tb_alloc_chunks
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic [31:0] i_reserve,
  input logic i_fg_take,
  input logic i_claim_valid,
  input logic [COUNT_W-1:0] i_claim_count,
  input logic [COUNT_W-1:0] i_claim_present,
  input logic i_claim_full,
  input logic i_take,
  input logic i_release_valid,
  input logic [COUNT_W-1:0] i_release_count,
  input logic i_free_valid,
  input chunk_t i_free_chunk,
  input logic i_pool_add_start,
  input chunk_t i_pool_base,
  input logic [31:0] i_pool_count,
  input logic i_flush_req,
  input logic [3:0] i_epoch_gen,
  input logic i_ar_ready,
  input logic i_w_ready,
  input logic i_r_send,
  input logic i_b_send,
  input chunk_t [15:0] i_other,
  input chunk_t i_tracked
);

  localparam int unsigned RING_ENTRIES = 32;
  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned PREFETCH_DEPTH = 16;
  localparam int unsigned GRACE_DEPTH = 2;
  localparam int unsigned WRITE_DEPTH = 2;
  localparam int unsigned MAX_WAIT = 4;

  // The tracked chunk, any index, held for the whole run
  chunk_t tracked;
  chunk_t tracked_r;

  assign tracked = i_tracked;
  always_ff @(posedge i_clk) tracked_r <= i_tracked;

  logic fg_avail;
  chunk_t fg_chunk;
  logic claim_gnt;
  logic take_valid;
  chunk_t take_chunk;
  logic free_ready;
  logic pool_add_busy;
  logic pool_add_done;
  logic pool_add_error;
  logic flush_done;
  logic ar_valid;
  dn_ar_t ar;
  logic r_valid;
  dn_r_t r;
  logic w_valid;
  dn_w_t w;
  logic b_valid;
  dn_b_t b;
  logic [31:0] free_count;
  logic [31:0] pool_count;
  logic [31:0] ring_head;
  logic [31:0] ring_tail;
  logic pool_low;
  logic refill;
  err_report_t [ALLOC_ERR_REPORTS-1:0] err;

  imc_alloc #(
    .PREFETCH_DEPTH(PREFETCH_DEPTH),
    .GRACE_DEPTH(GRACE_DEPTH),
    .WRITE_DEPTH(WRITE_DEPTH),
    .HOLE_QUEUE_DEPTH(1)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_base('0),
    .i_ring_entries(32'(RING_ENTRIES)),
    .i_reserve(i_reserve),
    .o_fg_avail(fg_avail),
    .o_fg_chunk(fg_chunk),
    .i_fg_take(i_fg_take),
    .i_claim_valid(i_claim_valid),
    .i_claim_count(i_claim_count),
    .i_claim_present(i_claim_present),
    .i_claim_full(i_claim_full),
    .o_claim_gnt(claim_gnt),
    .i_take(i_take),
    .o_take_valid(take_valid),
    .o_take_chunk(take_chunk),
    .i_release_valid(i_release_valid),
    .i_release_count(i_release_count),
    .i_free_valid(i_free_valid),
    .i_free_chunk(i_free_chunk),
    .o_free_ready(free_ready),
    .i_pool_add_start(i_pool_add_start),
    .i_pool_base(i_pool_base),
    .i_pool_count(i_pool_count),
    .o_pool_add_busy(pool_add_busy),
    .o_pool_add_done(pool_add_done),
    .o_pool_add_error(pool_add_error),
    .i_flush_req(i_flush_req),
    .o_flush_done(flush_done),
    .i_epoch_gen(i_epoch_gen),
    .o_ar_valid(ar_valid),
    .o_ar(ar),
    .i_ar_ready(i_ar_ready),
    .i_r_valid(r_valid),
    .i_r(r),
    .o_w_valid(w_valid),
    .o_w(w),
    .i_w_ready(i_w_ready),
    .i_b_valid(b_valid),
    .i_b(b),
    .o_free_count(free_count),
    .o_pool_count(pool_count),
    .o_ring_head(ring_head),
    .o_ring_tail(ring_tail),
    .o_pool_low(pool_low),
    .o_refill(refill),
    .o_err(err)
  );

  // Reset in the first cycle, and again at any time
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Ring in DRAM, which only remembers where the tracked chunk is. Other entries
  // read back as any other index.
  logic [RING_ENTRIES-1:0] is_tracked_r;
  logic read_wait_r;
  logic read_line_r;
  logic [1:0] writes_r;
  logic w_done;

  assign w_done  = w_valid && i_w_ready;
  assign r_valid = read_wait_r && i_r_send;
  assign b_valid = (writes_r != '0) && i_b_send;

  always_comb begin
    r = '0;
    r.id = DNID_RING;
    r.last = 1'b1;
    r.resp = RESP_OKAY;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      r.data[32*entry+:CHUNK_W] = is_tracked_r[LINE_ENTRIES*read_line_r+entry] ? tracked
                                  : i_other[entry];
    end
    b = '{id: DNID_RING, resp: RESP_OKAY};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_tracked_r <= '0;
      read_wait_r <= 1'b0;
      read_line_r <= 1'b0;
      writes_r <= '0;
    end else begin
      if (ar_valid && i_ar_ready) begin
        read_wait_r <= 1'b1;
        read_line_r <= ar.addr[6];
      end else if (r_valid) begin
        read_wait_r <= 1'b0;
      end
      if (w_done) begin
        for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
          if (w.strb[4*entry]) begin
            is_tracked_r[LINE_ENTRIES*w.addr[6]+entry] <= (w.data[32*entry+:CHUNK_W] == tracked);
          end
        end
      end
      writes_r <= writes_r + 2'(w_done) - 2'(b_valid);
    end
  end

  // Chunk and claim requesters that keep the interface rules
  logic tracked_added_r;
  logic tracked_owned_r;
  logic [5:0] outstanding_r;
  logic add_covers;
  logic hand_out;

  assign add_covers = ({4'b0, tracked} >= {4'b0, i_pool_base})
                      && ({4'b0, tracked} - {4'b0, i_pool_base} < i_pool_count);
  assign hand_out = (i_fg_take && fg_avail && fg_chunk == tracked)
                    || (i_take && take_valid && take_chunk == tracked);

  always_comb begin
    if (i_pool_add_start) assume (33'(i_pool_base) + 33'(i_pool_count) <= 33'(2 ** CHUNK_W));
    if (tracked_added_r && i_pool_add_start) assume (!add_covers);
    if (i_free_valid && i_free_chunk == tracked) assume (tracked_owned_r);
    if (i_free_valid && i_free_chunk != tracked) assume (outstanding_r > 6'(tracked_owned_r));
    for (int entry = 0; entry < LINE_ENTRIES; entry++) assume (i_other[entry] != tracked);
    assume (i_reserve <= 32'd40);
    assume (i_claim_count != '0 && i_claim_count <= 4'd8 && i_claim_present <= 4'd8);
    if (i_release_valid) begin
      assume (32'(i_release_count) + 32'(i_take && take_valid) <= 32'(u_dut.claimed));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_added_r <= 1'b0;
      tracked_owned_r <= 1'b0;
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + 6'(u_dut.pf_pop && !u_dut.flush_pop)
                       - 6'(i_free_valid && free_ready);
      if (i_pool_add_start && !u_dut.add_refuse && add_covers) tracked_added_r <= 1'b1;
      if (hand_out) tracked_owned_r <= 1'b1;
      else if (i_free_valid && free_ready && i_free_chunk == tracked) tracked_owned_r <= 1'b0;
    end
  end

  // Invariants that tie the buffers, the ring pointers and the counts together,
  // which the induction needs
  localparam int unsigned QUEUE_DEPTH = WRITE_DEPTH;

  // Every count here stays below 64 and every position below 32, so the sums
  // are taken in eight bits once the high bits are shown to be zero. Wide sums
  // slow the induction down a lot.
  logic [7:0] live;
  logic [4:0] live_end;
  logic [7:0] queued;
  logic [4:0] newest_end;
  logic [7:0] held_chunks;
  logic queue_chained;
  logic queue_in_lines;
  logic queue_high_clear;
  logic [31:0] queue_start[QUEUE_DEPTH];
  logic [4:0] queue_count[QUEUE_DEPTH];
  logic [15:0] newest_strobes;
  logic [15:0] write_strobes;
  logic [4:0] newest_start;
  logic [4:0] newest_count;

  // Step a ring position past a span that ends at most at the end of its line
  function automatic logic [4:0] ring_after(logic [4:0] start, logic [4:0] count);
    logic [5:0] sum;
    sum = {1'b0, start} + {1'b0, count};
    ring_after = sum[4:0];
  endfunction

  always_comb begin
    logic [5:0] sum;
    logic [4:0] previous_end;
    live = 8'(u_dut.u_ring.ring_count_r[5:0]) + u_dut.u_ring.ring_step_r;
    sum = {1'b0, u_dut.head[4:0]} + live[5:0];
    live_end = sum[4:0];

    // Write queue from the oldest entry
    queued = '0;
    queue_chained = 1'b1;
    queue_in_lines = 1'b1;
    queue_high_clear = 1'b1;
    previous_end = '0;
    newest_start = '0;
    newest_count = '0;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      logic [0:0] slot;
      slot = u_dut.u_gather.u_write_queue.rd_ptr_r + 1'(index);
      {queue_start[index], queue_count[index]} = u_dut.u_gather.u_write_queue.mem_r[slot];
      if (index < int'(u_dut.u_gather.u_write_queue.count_r)) begin
        queued = queued + 8'(queue_count[index]);
        queue_high_clear = queue_high_clear && queue_start[index][31:5] == '0;
        queue_in_lines = queue_in_lines && queue_count[index] != '0
                         && {2'b0, queue_start[index][3:0]} + {1'b0, queue_count[index]} <= 6'(LINE_ENTRIES);
        if (index != 0) queue_chained = queue_chained && queue_start[index][4:0] == previous_end;
        previous_end = ring_after(queue_start[index][4:0], queue_count[index]);
        newest_start = queue_start[index][4:0];
        newest_count = queue_count[index];
      end
    end
    newest_end = previous_end;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      newest_strobes[entry] = 5'(entry) >= {1'b0, newest_start[3:0]}
                              && 5'(entry) < {1'b0, newest_start[3:0]} + newest_count;
      write_strobes[entry] = w.strb[4*entry];
    end

    held_chunks = 8'(u_dut.pf_count) + 8'(u_dut.stage_left) + 8'(u_dut.gather_count) + live
                  + 8'(u_dut.u_grace.u_list.count_r) + 8'(outstanding_r);
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // Configuration copy, which is cleared by reset
      `STRUCTURE_CHECK(u_dut.ring_entries_r == 32'(RING_ENTRIES)
              || (u_dut.ring_entries_r == '0 && u_dut.pool_total_r == '0 && !u_dut.add_busy_r
                  && u_dut.head == '0 && u_dut.tail == '0));
      `STRUCTURE_CHECK(u_dut.ring_base_r == '0);

      // High bits of the counts and positions
      `STRUCTURE_CHECK(u_dut.pool_total_r[31:6] == '0 && u_dut.u_ring.ring_count_r[CHUNK_W:6] == '0);
      `STRUCTURE_CHECK(u_dut.head[31:5] == '0 && u_dut.tail[31:5] == '0);
      `STRUCTURE_CHECK(!u_dut.add_busy_r || u_dut.add_left_r[31:6] == '0);

      // Pool, counts and positions
      `STRUCTURE_CHECK(held_chunks == 8'(u_dut.pool_total_r));
      `STRUCTURE_CHECK(!tracked_owned_r || outstanding_r != '0);
      `STRUCTURE_CHECK(7'(u_dut.pool_total_r) + (u_dut.add_busy_r ? 7'(u_dut.add_left_r) : '0)
              <= 7'(RING_ENTRIES));
      `STRUCTURE_CHECK(!u_dut.add_busy_r || (u_dut.add_left_r != '0
              && 33'(u_dut.add_next_r) + 33'(u_dut.add_left_r) <= 33'(2 ** CHUNK_W)));
      `STRUCTURE_CHECK(live <= 8'(RING_ENTRIES) && live_end == u_dut.tail[4:0]);
      `STRUCTURE_CHECK(signed'(u_dut.u_ring.ring_step_r) >= -8'sd16 && signed'(u_dut.u_ring.ring_step_r) <= 8'sd16);
      `STRUCTURE_CHECK(u_dut.u_ring.ring_drop_r || (signed'(u_dut.u_ring.ring_step_r) >= 8'sd0
              && u_dut.u_ring.ring_step_r - 8'(signed'(u_dut.u_ring.unacked_step_r)) <= 8'd16));
      `STRUCTURE_CHECK(u_dut.u_ring.ring_up_r == u_dut.u_ring.ring_count_r[CHUNK_W:8] + 1'b1);
      `STRUCTURE_CHECK(u_dut.u_ring.ring_down_r == u_dut.u_ring.ring_count_r[CHUNK_W:8] - 1'b1);

      // No ring error, so no lost span
      `STRUCTURE_CHECK(!u_dut.u_ring.fail_valid_r && !u_dut.u_ring.open_valid_r
              && u_dut.u_ring.u_hole_queue.count_r == '0 && !u_dut.u_ring.merge_valid_r
              && !u_dut.u_ring.lost_valid_r && u_dut.u_ring.owed_r == '0);

      // Prefetch buffer and grace list
      `STRUCTURE_CHECK(u_dut.u_prefetch.count_r <= 5'(PREFETCH_DEPTH));
      `STRUCTURE_CHECK(u_dut.u_prefetch.wr_ptr_r
              == u_dut.u_prefetch.rd_ptr_r + u_dut.u_prefetch.count_r[3:0]);
      `STRUCTURE_CHECK(u_dut.u_grace.u_list.count_r <= 2'(GRACE_DEPTH));
      `STRUCTURE_CHECK(u_dut.u_grace.u_list.wr_ptr_r
              == u_dut.u_grace.u_list.rd_ptr_r + u_dut.u_grace.u_list.count_r[0]);

      // Gather line up to the end of the tail line
      `STRUCTURE_CHECK({1'b0, u_dut.u_gather.gather_room_r} + {2'b0, u_dut.tail[3:0]} == 6'(LINE_ENTRIES));
      `STRUCTURE_CHECK(u_dut.gather_count <= u_dut.u_gather.gather_room_r);

      // Ring writes: the queue ends at the tail, its entries are counted as
      // unacknowledged, and the W beat is the newest of them
      `STRUCTURE_CHECK(u_dut.u_gather.u_write_queue.count_r <= 2'(QUEUE_DEPTH));
      `STRUCTURE_CHECK(u_dut.u_gather.u_write_queue.wr_ptr_r
              == u_dut.u_gather.u_write_queue.rd_ptr_r
                 + u_dut.u_gather.u_write_queue.count_r[0]);
      `STRUCTURE_CHECK(queue_chained && queue_in_lines && queue_high_clear);
      `STRUCTURE_CHECK(u_dut.u_gather.u_write_queue.count_r == '0 || newest_end == u_dut.tail[4:0]);
      `STRUCTURE_CHECK(6'(queued) == u_dut.u_ring.unacked_r + u_dut.u_ring.unacked_step_r);
      `STRUCTURE_CHECK(queued <= live);
      `STRUCTURE_CHECK(6'(u_dut.u_ring.unacked_r) <= u_dut.u_ring.ring_count_r[5:0]);
      `STRUCTURE_CHECK(!w_valid || (u_dut.u_gather.u_write_queue.count_r != '0
              && w.addr == addr_t'({newest_start[4], 6'b0}) && write_strobes == newest_strobes));
      `STRUCTURE_CHECK(2'(writes_r) + 2'(w_valid) == u_dut.u_gather.u_write_queue.count_r);

      // Ring read of acknowledged entries at the head, and its staged line
      if (u_dut.read_busy) begin
        `STRUCTURE_CHECK(u_dut.u_reader.read_count_r != '0);
        `STRUCTURE_CHECK({2'b0, u_dut.head[3:0]} + {1'b0, u_dut.u_reader.read_count_r} <= 6'(LINE_ENTRIES));
        `STRUCTURE_CHECK(8'(u_dut.u_reader.read_count_r) + queued <= live);
        `STRUCTURE_CHECK(u_dut.u_reader.ar_r.addr == addr_t'({u_dut.head[4], 6'b0}));
        `STRUCTURE_CHECK(u_dut.stage_left == '0);
      end
      `STRUCTURE_CHECK(!ar_valid || u_dut.read_busy);
      `STRUCTURE_CHECK(read_wait_r == (u_dut.read_busy && !ar_valid));
      `STRUCTURE_CHECK(!read_wait_r || read_line_r == u_dut.head[4]);
      `STRUCTURE_CHECK({2'b0, u_dut.u_reader.stage_pos_r} + {1'b0, u_dut.stage_left} <= 6'(LINE_ENTRIES));
    end
  end

  // Place of the tracked chunk, moved along with the chunk by the allocator's own
  // selects. The induction then checks one slot and need not search for it.
  typedef enum logic [3:0] {
    AT_NONE,
    AT_ADD,
    AT_PREFETCH,
    AT_GRACE,
    AT_STAGE,
    AT_GATHER,
    AT_WRITE,
    AT_RING,
    AT_OWNED
  } place_e;

  place_e place_r;
  place_e place_nxt;
  logic [4:0] index_r;
  logic [4:0] index_nxt;
  logic at_place;

  always_comb begin
    logic [4:0] distance;
    place_nxt = place_r;
    index_nxt = index_r;
    distance = index_r - u_dut.head[4:0];
    unique case (place_r)
      AT_NONE: begin
        if (i_pool_add_start && !u_dut.add_refuse && add_covers) place_nxt = AT_ADD;
      end
      AT_ADD: begin
        if (u_dut.add_accept && u_dut.add_next_r == tracked) begin
          if (u_dut.free_to_pf) begin
            place_nxt = AT_PREFETCH;
            index_nxt = 5'(u_dut.u_prefetch.second_ptr);
          end else begin
            place_nxt = AT_GATHER;
            index_nxt = 5'(u_dut.u_gather.gather_slot);
          end
        end
      end
      AT_GRACE: begin
        if (u_dut.grace_pop && u_dut.u_grace.u_list.rd_ptr_r == index_r[0]) begin
          if (u_dut.free_to_pf) begin
            place_nxt = AT_PREFETCH;
            index_nxt = 5'(u_dut.u_prefetch.second_ptr);
          end else begin
            place_nxt = AT_GATHER;
            index_nxt = 5'(u_dut.u_gather.gather_slot);
          end
        end
      end
      AT_OWNED: begin
        if (i_free_valid && free_ready && i_free_chunk == tracked) begin
          place_nxt = AT_GRACE;
          index_nxt = 5'(u_dut.u_grace.u_list.wr_ptr_r);
        end
      end
      AT_PREFETCH: begin
        if (u_dut.pf_pop && u_dut.u_prefetch.rd_ptr_r == index_r[3:0]) begin
          if (u_dut.flush_pop) begin
            place_nxt = AT_GATHER;
            index_nxt = 5'(u_dut.u_gather.gather_slot);
          end else begin
            place_nxt = AT_OWNED;
            index_nxt = '0;
          end
        end
      end
      AT_STAGE: begin
        if (u_dut.pf_push0 && u_dut.u_reader.stage_pos_r == index_r[3:0]) begin
          place_nxt = AT_PREFETCH;
          index_nxt = 5'(u_dut.u_prefetch.wr_ptr_r);
        end else if (u_dut.stage_move && u_dut.u_reader.stage_pos_r == index_r[3:0]) begin
          place_nxt = AT_GATHER;
          index_nxt = 5'(u_dut.u_gather.gather_slot);
        end
      end
      AT_GATHER: begin
        if (u_dut.gather_write) begin
          place_nxt = AT_WRITE;
        end else if (u_dut.gather_pop && u_dut.u_gather.gather_last == index_r[3:0]) begin
          place_nxt = AT_PREFETCH;
          index_nxt = 5'(u_dut.u_prefetch.second_ptr);
        end
      end
      AT_WRITE: begin
        if (w_done) begin
          place_nxt = AT_RING;
          index_nxt = {w.addr[6], index_r[3:0]};
        end
      end
      AT_RING: begin
        if (u_dut.read_done && {1'b0, distance} < u_dut.u_reader.read_count_r) begin
          place_nxt = AT_STAGE;
          index_nxt = {1'b0, index_r[3:0]};
        end
      end
      default: begin
        place_nxt = place_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r <= AT_NONE;
      index_r <= '0;
    end else begin
      place_r <= place_nxt;
      index_r <= index_nxt;
    end
  end

  // The place holds the chunk
  always_comb begin
    logic [3:0] offset;
    logic [4:0] distance;
    offset = index_r[3:0] - u_dut.u_prefetch.rd_ptr_r;
    distance = index_r - u_dut.head[4:0];
    unique case (place_r)
      AT_NONE: at_place = 1'b1;
      AT_ADD: begin
        at_place = u_dut.add_busy_r && ({4'b0, tracked} >= {4'b0, u_dut.add_next_r})
                   && ({4'b0, tracked} - {4'b0, u_dut.add_next_r} < u_dut.add_left_r);
      end
      AT_PREFETCH: begin
        at_place = !index_r[4] && 5'(offset) < u_dut.u_prefetch.count_r
                   && u_dut.u_prefetch.mem_r[index_r[3:0]] == tracked;
      end
      AT_GRACE: begin
        at_place = index_r[4:1] == '0
                   && ((index_r[0] != u_dut.u_grace.u_list.rd_ptr_r) ? 2'd1 : 2'd0)
                      < u_dut.u_grace.u_list.count_r
                   && u_dut.u_grace.u_list.mem_r[index_r[0]][CHUNK_W-1:0] == tracked;
      end
      AT_OWNED: at_place = tracked_owned_r && index_r == '0;
      AT_STAGE: begin
        at_place = 1'b0;
        for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
          if (index_r == 5'(entry)) begin
            at_place = 4'(entry) >= u_dut.u_reader.stage_pos_r
                       && 5'(entry) < {1'b0, u_dut.u_reader.stage_pos_r} + u_dut.stage_left
                       && u_dut.u_reader.stage_r[entry][CHUNK_W-1:0] == tracked;
          end
        end
      end
      AT_GATHER: begin
        at_place = !index_r[4] && index_r[3:0] >= u_dut.tail[3:0]
                   && index_r < {1'b0, u_dut.tail[3:0]} + u_dut.gather_count
                   && u_dut.u_gather.gather_r[index_r[3:0]] == tracked;
      end
      AT_WRITE: begin
        at_place = 1'b0;
        for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
          if (index_r == 5'(entry)) begin
            at_place = w_valid && w.strb[4*entry] && w.data[32*entry+:CHUNK_W] == tracked;
          end
        end
      end
      AT_RING: begin
        at_place = 1'b0;
        for (int position = 0; position < RING_ENTRIES; position++) begin
          if (index_r == 5'(position)) begin
            at_place = {1'b0, distance} < live[5:0] && is_tracked_r[position]
                       && !(w_valid && w.addr[6] == 1'(position / LINE_ENTRIES)
                            && w.strb[4*(position%LINE_ENTRIES)]);
          end
        end
      end
      default: at_place = 1'b0;
    endcase
  end

`ifndef SKIP_CHUNKS
  always_comb begin
    if (i_rst_n && started_r) begin
      assert ((place_r != AT_NONE) == tracked_added_r);
      assert ((place_r == AT_OWNED) == tracked_owned_r);
      assert (at_place);
    end
  end
`endif

  // Find the places that hold the tracked chunk, and whether any two do
  logic found;
  logic twice;
  logic elsewhere;
  logic [5:0] ring_entries;

  always_comb begin
    logic [3:0] offset;
    logic [4:0] distance;
    logic here;
    found = tracked_owned_r;
    twice = 1'b0;
    elsewhere = tracked_owned_r && place_r != AT_OWNED;

    // Waiting in a POOL_ADD
    here = u_dut.add_busy_r && ({4'b0, tracked} >= {4'b0, u_dut.add_next_r})
        && ({4'b0, tracked} - {4'b0, u_dut.add_next_r} < u_dut.add_left_r);
    twice = twice || (found && here);
    found = found || here;
    elsewhere = elsewhere || (here && place_r != AT_ADD);

    // Prefetch buffer, by slot
    for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      offset = 4'(slot) - u_dut.u_prefetch.rd_ptr_r;
      here = 5'(offset) < u_dut.u_prefetch.count_r && u_dut.u_prefetch.mem_r[slot] == tracked;
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_PREFETCH && index_r == 5'(slot)));
    end

    // Grace list, by slot
    for (int slot = 0; slot < GRACE_DEPTH; slot++) begin
      here = ((1'(slot) != u_dut.u_grace.u_list.rd_ptr_r) ? 2'd1 : 2'd0)
             < u_dut.u_grace.u_list.count_r
          && u_dut.u_grace.u_list.mem_r[slot][CHUNK_W-1:0] == tracked;
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_GRACE && index_r == 5'(slot)));
    end

    // Staged ring line and gather line
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      here = 32'(entry) >= 32'(u_dut.u_reader.stage_pos_r)
          && 32'(entry) < 32'(u_dut.u_reader.stage_pos_r) + 32'(u_dut.u_reader.stage_left_r)
          && u_dut.u_reader.stage_r[entry][CHUNK_W-1:0] == tracked;
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_STAGE && index_r == 5'(entry)));
      here = 32'(entry) >= 32'(u_dut.tail[3:0])
          && 32'(entry) < 32'(u_dut.tail[3:0]) + 32'(u_dut.u_gather.gather_count_r)
          && u_dut.u_gather.gather_r[entry] == tracked;
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_GATHER && index_r == 5'(entry)));
      here = w_valid && w.strb[4*entry] && w.data[32*entry+:CHUNK_W] == tracked;
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_WRITE && index_r == 5'(entry)));
    end

    // Ring entries from the head, by position, less those whose write has not
    // reached DRAM
    ring_entries = 6'(u_dut.u_ring.ring_count_r) + 6'(u_dut.u_ring.ring_step_r);
    for (int index = 0; index < RING_ENTRIES; index++) begin
      distance = 5'(index) - u_dut.head[4:0];
      here = {1'b0, distance} < ring_entries && is_tracked_r[index]
          && !(w_valid && w.addr[6] == 1'(index / LINE_ENTRIES)
               && w.strb[4*(index%LINE_ENTRIES)]);
      twice = twice || (found && here);
      found = found || here;
      elsewhere = elsewhere || (here && !(place_r == AT_RING && index_r == 5'(index)));
    end
  end

  // A claim that the free count covers, with no foreground take beside it
  logic [32:0] need;
  logic [3:0] wait_r;
  logic covered;

  always_comb begin
    need = 33'(i_claim_count);
    if (!i_claim_full && 33'(i_reserve) + 33'(i_claim_count) > 33'(i_claim_present) + need) begin
      need = 33'(i_reserve) + 33'(i_claim_count) - 33'(i_claim_present);
    end
  end

  assign covered = i_claim_valid && !claim_gnt && !u_dut.u_count.free_exact[CHUNK_W+1]
                   && 33'(u_dut.u_count.free_exact[CHUNK_W:0]) >= need && u_dut.flush_idle
                   && !(i_fg_take && fg_avail);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else if (covered) wait_r <= wait_r + 1'b1;
    else wait_r <= '0;
  end

  // Hold a claim and the reserve until the grant
  logic claim_held_r;
  logic [COUNT_W-1:0] held_count_r;
  logic [COUNT_W-1:0] held_present_r;
  logic held_full_r;
  logic [31:0] reserve_r;

  always_ff @(posedge i_clk) begin
    claim_held_r <= i_rst_n && i_claim_valid && !claim_gnt;
    held_count_r <= i_claim_count;
    held_present_r <= i_claim_present;
    held_full_r <= i_claim_full;
    reserve_r <= i_reserve;
  end

  always_comb begin
    if (started_r) assume (i_reserve == reserve_r && i_tracked == tracked_r);
    if (claim_held_r) begin
      assume (i_claim_valid && i_claim_count == held_count_r && i_claim_present == held_present_r
              && i_claim_full == held_full_r);
    end
  end

  // Reach the tracked chunk coming back from the ring
  always_ff @(posedge i_clk) begin
    if (i_rst_n) cover (u_dut.pf_push0 && u_dut.stage_chunk == tracked);
  end

  // Reach a covered claim that waits before its grant
  always_comb begin
    if (i_rst_n && started_r) cover (wait_r == 4'd1 && claim_gnt);
  end

  // Every chunk of the pool is in exactly one place, and a covered claim is granted
  always_comb begin
    if (i_rst_n && started_r) begin
`ifndef SKIP_CHUNKS
      assert (!elsewhere);
      assert (found == tracked_added_r && !twice);
`endif
`ifdef CLAIM_WAIT
      assert (wait_r <= 4'(MAX_WAIT));
`endif
    end
  end

endmodule
