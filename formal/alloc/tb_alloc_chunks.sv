// Chunk ownership proof harness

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
  logic add_covers;
  logic hand_out;

  assign add_covers = ({4'b0, tracked} >= {4'b0, i_pool_base})
                      && ({4'b0, tracked} - {4'b0, i_pool_base} < i_pool_count);
  assign hand_out = (i_fg_take && fg_avail && fg_chunk == tracked)
                    || (i_take && take_valid && take_chunk == tracked);

  always_comb begin
    assume (i_pool_count == 32'd1);
    assume (32'(i_pool_base) + i_pool_count <= 32'(2 ** CHUNK_W));
    if (tracked_added_r && i_pool_add_start) assume (!add_covers);
    if (i_free_valid && i_free_chunk == tracked) assume (tracked_owned_r);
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
    end else begin
      if (i_pool_add_start && !u_dut.add_refuse && add_covers) tracked_added_r <= 1'b1;
      if (hand_out) tracked_owned_r <= 1'b1;
      else if (i_free_valid && free_ready && i_free_chunk == tracked) tracked_owned_r <= 1'b0;
    end
  end

  // Find the places that hold the tracked chunk, and whether any two do
  logic found;
  logic twice;
  logic [5:0] ring_entries;

  always_comb begin
    logic [4:0] slot;
    logic [5:0] position;
    logic here;
    found = tracked_owned_r;
    twice = 1'b0;

    // Waiting in a POOL_ADD
    here = u_dut.add_busy_r && ({4'b0, tracked} >= {4'b0, u_dut.add_next_r})
        && ({4'b0, tracked} - {4'b0, u_dut.add_next_r} < u_dut.add_left_r);
    twice = twice || (found && here);
    found = found || here;

    // Prefetch buffer
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      slot = 5'(u_dut.u_prefetch.rd_ptr_r) + 5'(index);
      here = 32'(index) < 32'(u_dut.u_prefetch.count_r)
          && u_dut.u_prefetch.mem_r[slot[3:0]] == tracked;
      twice = twice || (found && here);
      found = found || here;
    end

    // Grace list
    for (int index = 0; index < GRACE_DEPTH; index++) begin
      slot = 5'(u_dut.u_grace.u_list.rd_ptr_r) + 5'(index);
      here = 32'(index) < 32'(u_dut.u_grace.u_list.count_r)
          && u_dut.u_grace.u_list.mem_r[slot[0]][CHUNK_W-1:0] == tracked;
      twice = twice || (found && here);
      found = found || here;
    end

    // Staged ring line and gather line
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      here = 32'(entry) >= 32'(u_dut.u_reader.stage_pos_r)
          && 32'(entry) < 32'(u_dut.u_reader.stage_pos_r) + 32'(u_dut.u_reader.stage_left_r)
          && u_dut.u_reader.stage_r[entry][CHUNK_W-1:0] == tracked;
      twice = twice || (found && here);
      found = found || here;
      here = 32'(entry) >= 32'(u_dut.tail[3:0])
          && 32'(entry) < 32'(u_dut.tail[3:0]) + 32'(u_dut.u_gather.gather_count_r)
          && u_dut.u_gather.gather_r[entry] == tracked;
      twice = twice || (found && here);
      found = found || here;
      here = w_valid && w.strb[4*entry] && w.data[32*entry+:CHUNK_W] == tracked;
      twice = twice || (found && here);
      found = found || here;
    end

    // Ring entries from the head, less those whose write has not reached DRAM
    ring_entries = 6'(u_dut.u_ring.ring_count_r) + 6'(u_dut.u_ring.ring_step_r);
    for (int index = 0; index < RING_ENTRIES; index++) begin
      position = 6'(u_dut.head[4:0]) + 6'(index);
      here = index < 32'(ring_entries) && is_tracked_r[position[4:0]]
          && !(w_valid && w.addr[6] == position[4] && w.strb[4*position[3:0]]);
      twice = twice || (found && here);
      found = found || here;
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

  // Every chunk of the pool is in exactly one place
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (found == tracked_added_r && !twice);
      // assert (wait_r <= 4'(MAX_WAIT));
    end
  end

endmodule
