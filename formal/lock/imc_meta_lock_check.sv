// Page lock proof harness

module imc_meta_lock_check
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 8,
  parameter int unsigned PAGE_BITS = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input addr_t i_meta_base,
  input logic i_lk_valid,
  input meta_rd_req_t i_lk,
  input logic i_wr_valid,
  input comp_rsp_t i_wr,
  input page_t i_probe_page,
  input logic i_fg_ar_ready,
  input logic i_fg_w_ready,
  input logic i_fill_ar_ready,
  input logic i_fill_r_valid,
  input dn_r_t i_fill_r,
  input logic i_wb_w_ready,
  input logic i_b_valid,
  input dn_b_t i_b,
  input logic i_epoch,
  input logic i_chunk_avail,
  input chunk_t i_chunk,
  input logic i_lock_req_valid,
  input logic i_lock_req_slot,
  input page_t i_lock_req_page,
  input logic i_unlock_valid,
  input logic i_unlock_slot,
  input page_t i_unlock_page,
  input logic i_unlock_write,
  input entry_t i_unlock_entry,
  input logic i_unpack_ready,
  input logic [15:0] i_hot_threshold,
  input logic i_inval_req,
  input logic i_flush_req
);

  // Lock slot states as the lock unit numbers them
  localparam logic [3:0] LS_IDLE = 4'd0;
  localparam logic [3:0] LS_DRAIN = 4'd4;
  localparam logic [3:0] LS_GRANT = 4'd6;
  localparam logic [3:0] LS_HELD = 4'd7;
  localparam logic [3:0] LS_REFUSE = 4'd8;

  logic lock_req_ready;
  logic gnt_valid;
  logic gnt_slot;
  logic gnt_error;
  logic unlock_ready;
  logic lock_take;
  logic unlock_take;
  logic grant;

  // Holder model at the ports
  logic started_r = 1'b0;
  logic reset_seen_r = 1'b0;
  logic [1:0][3:0] state;
  logic [1:0] owner;
  logic [1:0] held_r;
  page_t [1:0] held_page_r;
  page_t [1:0] req_page_r;
  logic unlock_wait_r;
  logic unlock_slot_r;
  logic unlock_write_r;
  page_t unlock_page_r;

  imc_meta_cache #(
    .META_ENTRIES(META_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_meta_base(i_meta_base),
    .i_enable(1'b1),
    .i_lk_valid(i_lk_valid),
    .i_lk(i_lk),
    .o_lk_ready(),
    .i_wr_valid(i_wr_valid),
    .i_wr(i_wr),
    .o_wr_ready(),
    .i_probe_page(i_probe_page),
    .o_probe_base_valid(),
    .o_probe_base_idx(),
    .o_mrsp_valid(),
    .o_mrsp(),
    .o_wdone_valid(),
    .o_wdone(),
    .o_wake(),
    .o_fg_ar_valid(),
    .o_fg_ar(),
    .i_fg_ar_ready(i_fg_ar_ready),
    .o_fg_w_valid(),
    .o_fg_w(),
    .i_fg_w_ready(i_fg_w_ready),
    .o_fill_ar_valid(),
    .o_fill_ar(),
    .i_fill_ar_ready(i_fill_ar_ready),
    .i_fill_r_valid(i_fill_r_valid),
    .i_fill_r(i_fill_r),
    .o_wb_w_valid(),
    .o_wb_w(),
    .i_wb_w_ready(i_wb_w_ready),
    .i_b_valid(i_b_valid),
    .i_b(i_b),
    .i_epoch(i_epoch),
    .o_epoch_inc(),
    .i_chunk_avail(i_chunk_avail),
    .i_chunk(i_chunk),
    .o_chunk_take(),
    .i_lock_req_valid(i_lock_req_valid),
    .i_lock_req_slot(i_lock_req_slot),
    .i_lock_req_page(i_lock_req_page),
    .o_lock_req_ready(lock_req_ready),
    .o_lock_gnt_valid(gnt_valid),
    .o_lock_gnt_slot(gnt_slot),
    .o_lock_gnt_error(gnt_error),
    .o_lock_gnt_entry(),
    .i_unlock_valid(i_unlock_valid),
    .i_unlock_slot(i_unlock_slot),
    .i_unlock_page(i_unlock_page),
    .i_unlock_write(i_unlock_write),
    .i_unlock_entry(i_unlock_entry),
    .o_unlock_ready(unlock_ready),
    .o_unpack_valid(),
    .o_unpack_page(),
    .i_unpack_ready(i_unpack_ready),
    .o_evict_valid(),
    .o_evict_page(),
    .o_evict_header(),
    .o_evict_access(),
    .o_hot_valid(),
    .o_hot_page(),
    .i_hot_threshold(i_hot_threshold),
    .i_inval_req(i_inval_req),
    .o_inval_done(),
    .i_flush_req(i_flush_req),
    .o_flush_done(),
    .o_flush_error(),
    .o_err(),
    .o_hit(),
    .o_miss(),
    .o_grow()
  );

  assign lock_take = i_lock_req_valid && lock_req_ready;
  assign unlock_take = i_unlock_valid && unlock_ready;
  assign grant = gnt_valid && !gnt_error;

  // Record requested and held pages
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
      held_r <= '0;
      unlock_wait_r <= 1'b0;
    end else begin
      if (grant) held_r[gnt_slot] <= 1'b1;
      if (unlock_take) held_r[i_unlock_slot] <= 1'b0;
      unlock_wait_r <= i_unlock_valid && !unlock_ready;
    end
    if (lock_take) req_page_r[i_lock_req_slot] <= i_lock_req_page;
    if (grant) held_page_r[gnt_slot] <= req_page_r[gnt_slot];
    unlock_slot_r  <= i_unlock_slot;
    unlock_write_r <= i_unlock_write;
    unlock_page_r  <= i_unlock_page;
  end

  // Start in reset; the engine unlocks only what it holds and keeps a waiting unlock stable
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_unlock_valid) assume (held_r[i_unlock_slot]);
    if (unlock_wait_r) begin
      assume (i_unlock_valid);
      assume (i_unlock_slot == unlock_slot_r);
      assume (i_unlock_write == unlock_write_r);
      assume (i_unlock_page == unlock_page_r);
    end
  end

  // One owner per page: no grant for a page held by the other slot, nor for a holding slot
  always_comb begin
    if (reset_seen_r && grant) begin
      assert (!held_r[gnt_slot]);
      assert (!(held_r[!gnt_slot] && (held_page_r[!gnt_slot] == req_page_r[gnt_slot])));
    end
  end

  // Invariants that tie the holder model to the lock slots, for the induction
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      state[slot] = 4'(u_dut.u_lock.state_r[slot]);
      owner[slot] = (state[slot] >= LS_DRAIN) && (state[slot] <= LS_HELD);
    end
    if (reset_seen_r) begin
      assert (u_dut.unlock_seen_r == unlock_wait_r);
      assert (u_dut.unlock_slot_r == unlock_slot_r);
      assert (u_dut.unlock_write_r == unlock_write_r);
      assert (!(owner[0] && owner[1] && (u_dut.u_lock.page_r[0] == u_dut.u_lock.page_r[1])));
      assert (!((state[0] == LS_GRANT) && (state[1] == LS_GRANT)));
      assert (!(u_dut.rd_pending_r && u_dut.rd_to_lock_r)
              || (state[u_dut.rd_lock_slot_r] == LS_GRANT));
      assert (!(u_dut.u_answer.gnt_valid_r && !u_dut.u_answer.gnt_error_r)
              || (state[u_dut.u_answer.gnt_slot_r] == LS_HELD));
      for (int slot = 0; slot < 2; slot++) begin
        assert ((state[slot] <= LS_HELD) || (state[slot] == LS_REFUSE));
        assert ((state[slot] != LS_GRANT)
                || (u_dut.rd_pending_r && u_dut.rd_to_lock_r && (u_dut.rd_lock_slot_r == 1'(slot))));
        assert (!held_r[slot] || (state[slot] == LS_HELD));
        assert ((state[slot] != LS_HELD) || held_r[slot]
                || (grant && (gnt_slot == 1'(slot))));
        assert ((state[slot] == LS_IDLE) || (req_page_r[slot] == u_dut.u_lock.page_r[slot]));
        assert (!held_r[slot] || (held_page_r[slot] == req_page_r[slot]));
      end
    end
  end

endmodule
