// Upstream AXI4 slave and transaction tracker

module imc_up_axi
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24
) (
  input logic i_clk,
  input logic i_rst_n,

  // AXI4 slave
  input logic [ID_W-1:0] i_awid,
  input logic [ADDR_W-1:0] i_awaddr,
  input logic [7:0] i_awlen,
  input logic [2:0] i_awsize,
  input logic [1:0] i_awburst,
  input logic i_awvalid,
  output logic o_awready,
  input logic [DATA_W-1:0] i_wdata,
  input logic [STRB_W-1:0] i_wstrb,
  input logic i_wlast,
  input logic i_wvalid,
  output logic o_wready,
  output logic [ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,
  output logic o_bvalid,
  input logic i_bready,
  input logic [ID_W-1:0] i_arid,
  input logic [ADDR_W-1:0] i_araddr,
  input logic [7:0] i_arlen,
  input logic [2:0] i_arsize,
  input logic [1:0] i_arburst,
  input logic i_arvalid,
  output logic o_arready,
  output logic [ID_W-1:0] o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast,
  output logic o_rvalid,
  input logic i_rready,

  // Configuration
  input logic i_enable,
  input logic [31:0] i_page_count,

  // Metadata cache
  output logic o_lk_valid,
  output meta_rd_req_t o_lk,
  input logic i_lk_ready,
  input logic i_mrsp_valid,
  input meta_rsp_t i_mrsp,
  input logic i_wdone_valid,
  input meta_wdone_t i_wdone,
  input wake_t i_wake,
  output page_t o_probe_page,
  input logic i_probe_base_valid,
  input logic [BASE_IDX_W-1:0] i_probe_base_idx,

  // Compressor
  output logic o_comp_valid,
  output comp_req_t o_comp,
  input logic i_comp_ready,

  // Decompressor outputs
  input logic [1:0] i_rd_valid,
  input logic [1:0][RTAG_W-1:0] i_rd_tag,
  input data_t [1:0] i_rd_data,
  input logic [1:0] i_rd_error,
  input logic [1:0] i_rmw_valid,
  input logic [1:0][WTAG_W-1:0] i_rmw_wtag,
  input data_t [1:0] i_rmw_data,
  input logic [1:0] i_rmw_error,

  // Counter pulses
  output logic o_rd_line,
  output logic o_wr_line
);

  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W;
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS);
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS);

  // Beats
  logic rd_beat_valid;
  logic [ID_W-1:0] rd_beat_id;
  logic [LINE_ADDR_W-1:0] rd_beat_line_addr;
  logic rd_beat_last;
  logic rd_beat_outside;
  logic rd_alloc;
  logic [1:0] rd_beat_resp;
  logic wr_beat_valid;
  logic [ID_W-1:0] wr_beat_id;
  logic [LINE_ADDR_W-1:0] wr_beat_line_addr;
  logic wr_beat_last;
  logic wr_beat_outside;
  logic wr_alloc;
  logic [1:0] wr_beat_resp;

  // W beat register
  logic w_room;
  logic w_accept;
  logic w_hold;
  logic w_held_r;
  logic [DATA_W-1:0] w_held_data_r;
  logic [STRB_W-1:0] w_held_strb_r;
  logic w_held_last_r;
  logic [DATA_W-1:0] w_data;
  logic [STRB_W-1:0] w_strb;
  logic w_last;

  // Tracker tables
  logic rd_free_avail;
  logic [RIDX_W-1:0] rd_free_tag;
  logic wr_free_avail;
  logic [WIDX_W-1:0] wr_free_tag;
  logic [WIDX_W-1:0] new_wtag_r;
  logic [READ_TRACKERS-1:0] rd_live;
  logic [LINE_ADDR_W-1:0] rd_line_addr[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] rd_pending;
  logic [WRITE_TRACKERS-1:0] wr_live;
  logic [LINE_ADDR_W-1:0] wr_line_addr[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] rd_match_w;
  logic rd_match_new;
  logic [WRITE_TRACKERS-1:0] wr_match_w;
  logic [READ_TRACKERS-1:0] wr_match_r;
  logic [WRITE_TRACKERS-1:0] w_ltail;
  logic [WRITE_TRACKERS-1:0] w_done;
  logic [WRITE_TRACKERS-1:0] w_merged;
  logic [WRITE_TRACKERS-1:0] w_fail;
  logic [WRITE_TRACKERS-1:0] w_old_zero;
  logic [WRITE_TRACKERS-1:0] w_old_bank;
  logic attach;
  logic [WIDX_W-1:0] attach_wtag;
  wake_t wake_prev_r;

  // Lookup port
  logic rd_lk_any;
  logic rd_lk_busy;
  logic rd_lk_replay;
  logic [RIDX_W-1:0] rd_lk_tag;
  logic [LINE_ADDR_W-1:0] rd_lk_line_addr;
  logic rd_lk_grant;
  logic wr_lk_any;
  logic wr_lk_replay;
  logic [WIDX_W-1:0] wr_lk_tag;
  logic [LINE_ADDR_W-1:0] wr_lk_line_addr;
  logic wr_lk_grant;
  logic direct_valid;
  logic [RIDX_W-1:0] direct_tag;
  logic [LINE_ADDR_W-1:0] direct_line_addr;
  logic direct_ok;
  logic direct_taken;
  logic lk_load;
  logic pick_wr;
  logic lk_room;
  logic lk_out_valid;
  meta_rd_req_t lk_pick;
  meta_rd_req_t lk_out;
  meta_rd_req_t direct_req;

  // Write buffer and forwarding
  logic comp_any;
  logic [WIDX_W-1:0] comp_wtag;
  logic [LINE_ADDR_W-1:0] comp_line_addr;
  logic comp_grant;
  logic fwd_any;
  logic [RIDX_W-1:0] fwd_rtag;
  logic [WIDX_W-1:0] fwd_wtag;
  logic fwd_grant;
  logic fwd_valid;
  logic [RIDX_W-1:0] fwd_done_rtag;
  logic [WIDX_W-1:0] fwd_done_wtag;
  logic [DATA_W-1:0] fwd_data;

  // R output
  logic [2:0] out_count;
  logic out_inflight;
  logic [1:0] bypass;
  logic [ID_W-1:0] bypass_id;
  logic bypass_last;
  logic sel;
  logic [RIDX_W-1:0] sel_tag;
  logic [ID_W-1:0] sel_id;
  logic sel_last;
  logic [1:0] sel_resp;
  logic sel_zero;
  logic sel_bank;
  logic sel_count;

  // Answer a beat that touches no page
  function automatic logic [1:0] beat_resp(logic outside, logic enable);
    if (!enable) beat_resp = RESP_SLVERR;
    else if (outside) beat_resp = RESP_DECERR;
    else beat_resp = RESP_OKAY;
  endfunction

  // Split read bursts, the first beat straight from AR
  imc_up_burst #(
    .FIRST_FROM_INPUT(1'b1),
    .PAGE_BITS(PAGE_BITS)
  ) u_ar_burst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_page_count(i_page_count),
    .i_id(i_arid),
    .i_addr(i_araddr),
    .i_len(i_arlen),
    .i_size(i_arsize),
    .i_burst(i_arburst),
    .i_valid(i_arvalid),
    .o_ready(o_arready),
    .i_take_ok(rd_free_avail),
    .o_beat_valid(rd_beat_valid),
    .o_beat_id(rd_beat_id),
    .o_beat_line_addr(rd_beat_line_addr),
    .o_beat_last(rd_beat_last),
    .o_beat_outside(rd_beat_outside),
    .i_beat_take(rd_alloc)
  );

  // Split write bursts, one beat per W transfer
  imc_up_burst #(
    .FIRST_FROM_INPUT(1'b0),
    .PAGE_BITS(PAGE_BITS)
  ) u_aw_burst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_page_count(i_page_count),
    .i_id(i_awid),
    .i_addr(i_awaddr),
    .i_len(i_awlen),
    .i_size(i_awsize),
    .i_burst(i_awburst),
    .i_valid(i_awvalid),
    .o_ready(o_awready),
    .i_take_ok(wr_free_avail),
    .o_beat_valid(wr_beat_valid),
    .o_beat_id(wr_beat_id),
    .o_beat_line_addr(wr_beat_line_addr),
    .o_beat_last(wr_beat_last),
    .o_beat_outside(wr_beat_outside),
    .i_beat_take(wr_alloc)
  );

  // Create line operations; reset reaches only the ready outputs, since every register
  // behind these enables is reset
  assign rd_alloc = rd_beat_valid && rd_free_avail;
  assign rd_beat_resp = beat_resp(rd_beat_outside, i_enable);
  assign wr_beat_resp = beat_resp(wr_beat_outside, i_enable);

  // Take a W beat straight into a line operation when its registered burst beat and a free
  // tracker wait for it, else into the W register. WREADY then follows registers alone, and
  // a beat that comes with its AW or ahead of it is still taken at once.
  assign w_room = wr_beat_valid && wr_free_avail;
  assign o_wready = i_rst_n && (!w_held_r || w_room);
  assign w_accept = i_wvalid && (!w_held_r || w_room);
  assign w_hold = w_accept && (w_held_r || !w_room);
  assign wr_alloc = w_room && (w_held_r || i_wvalid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_held_r <= 1'b0;
    else if (w_room || w_hold) w_held_r <= w_hold;
  end

  always_ff @(posedge i_clk) begin
    if (w_hold) begin
      w_held_data_r <= i_wdata;
      w_held_strb_r <= i_wstrb;
      w_held_last_r <= i_wlast;
    end
  end

  assign w_data = w_held_r ? w_held_data_r : i_wdata;
  assign w_strb = w_held_r ? w_held_strb_r : i_wstrb;
  assign w_last = w_held_r ? w_held_last_r : i_wlast;

  always_ff @(posedge i_clk) begin
    new_wtag_r <= wr_free_tag;
  end

  // Keep the previous cycle's wake events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_prev_r <= '0;
    else wake_prev_r <= i_wake;
  end

  // Compare new operations by line
  imc_up_hazard #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_hazard (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_new(rd_alloc && (rd_beat_resp == RESP_OKAY)),
    .i_rd_line_addr(rd_beat_line_addr),
    .i_wr_new(wr_alloc && (wr_beat_resp == RESP_OKAY)),
    .i_wr_line_addr(wr_beat_line_addr),
    .i_rd_live(rd_live),
    .i_rd_table(rd_line_addr),
    .i_wr_live(wr_live),
    .i_wr_table(wr_line_addr),
    .o_rd_match_w(rd_match_w),
    .o_rd_match_new(rd_match_new),
    .o_wr_match_w(wr_match_w),
    .o_wr_match_r(wr_match_r)
  );

  // Track reads
  imc_tracker_rd #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_free_avail(rd_free_avail),
    .o_free_tag(rd_free_tag),
    .i_alloc(rd_alloc),
    .i_alloc_id(rd_beat_id),
    .i_alloc_line_addr(rd_beat_line_addr),
    .i_alloc_last(rd_beat_last),
    .i_alloc_err(rd_beat_resp),
    .i_match_w(rd_match_w),
    .i_match_new(rd_match_new),
    .i_new_wtag(new_wtag_r),
    .i_w_ltail(w_ltail),
    .i_w_done(w_done),
    .i_w_merged(w_merged),
    .i_w_fail(w_fail),
    .o_attach(attach),
    .o_attach_wtag(attach_wtag),
    .o_live(rd_live),
    .o_line_addr(rd_line_addr),
    .o_pending(rd_pending),
    .o_lk_any(rd_lk_any),
    .o_lk_busy(rd_lk_busy),
    .o_lk_replay(rd_lk_replay),
    .o_lk_tag(rd_lk_tag),
    .o_lk_line_addr(rd_lk_line_addr),
    .i_lk_grant(rd_lk_grant),
    .o_direct_valid(direct_valid),
    .o_direct_tag(direct_tag),
    .o_direct_line_addr(direct_line_addr),
    .i_direct_taken(direct_taken),
    .i_mrsp_valid(i_mrsp_valid),
    .i_mrsp(i_mrsp),
    .i_wake(i_wake),
    .i_wake_prev(wake_prev_r),
    .i_rd_valid(i_rd_valid),
    .i_rd_tag(i_rd_tag),
    .i_rd_error(i_rd_error),
    .o_fwd_any(fwd_any),
    .o_fwd_rtag(fwd_rtag),
    .o_fwd_wtag(fwd_wtag),
    .i_fwd_grant(fwd_grant),
    .i_fwd_done(fwd_valid),
    .i_fwd_done_rtag(fwd_done_rtag),
    .i_out_count(out_count),
    .i_out_inflight(out_inflight),
    .o_bypass(bypass),
    .o_bypass_id(bypass_id),
    .o_bypass_last(bypass_last),
    .o_sel(sel),
    .o_sel_tag(sel_tag),
    .o_sel_id(sel_id),
    .o_sel_last(sel_last),
    .o_sel_resp(sel_resp),
    .o_sel_zero(sel_zero),
    .o_sel_bank(sel_bank),
    .o_sel_count(sel_count)
  );

  // Track writes
  imc_tracker_wr #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_free_avail(wr_free_avail),
    .o_free_tag(wr_free_tag),
    .i_alloc(wr_alloc),
    .i_alloc_id(wr_beat_id),
    .i_alloc_line_addr(wr_beat_line_addr),
    .i_alloc_last(wr_beat_last),
    .i_alloc_err(wr_beat_resp),
    .i_alloc_partial(!(&w_strb)),
    .i_match_w(wr_match_w),
    .i_match_r(wr_match_r),
    .i_r_pending(rd_pending),
    .o_ltail(w_ltail),
    .o_done(w_done),
    .o_merged(w_merged),
    .o_fail(w_fail),
    .i_attach(attach),
    .i_attach_wtag(attach_wtag),
    .o_live(wr_live),
    .o_line_addr(wr_line_addr),
    .o_lk_any(wr_lk_any),
    .o_lk_replay(wr_lk_replay),
    .o_lk_tag(wr_lk_tag),
    .o_lk_line_addr(wr_lk_line_addr),
    .i_lk_grant(wr_lk_grant),
    .i_mrsp_valid(i_mrsp_valid),
    .i_mrsp(i_mrsp),
    .i_wdone_valid(i_wdone_valid),
    .i_wdone(i_wdone),
    .i_wake(i_wake),
    .i_wake_prev(wake_prev_r),
    .i_rmw_valid(i_rmw_valid),
    .i_rmw_wtag(i_rmw_wtag),
    .i_rmw_error(i_rmw_error),
    .o_comp_any(comp_any),
    .o_comp_tag(comp_wtag),
    .o_comp_line_addr(comp_line_addr),
    .i_comp_grant(comp_grant),
    .o_old_zero(w_old_zero),
    .o_old_bank(w_old_bank),
    .i_fwd_release(fwd_valid),
    .i_fwd_release_wtag(fwd_done_wtag),
    .o_bid(o_bid),
    .o_bresp(o_bresp),
    .o_bvalid(o_bvalid),
    .i_bready(i_bready),
    .o_wr_line(o_wr_line)
  );

  // Drive the lookup port from a two-entry buffer of held requests, else from a settled
  // read. The buffer takes a pick while it has room, so the trackers' picks reload from
  // flops and not from the lookup port's ready, which comes late from the cache.
  assign pick_wr = wr_lk_any && (wr_lk_replay || !rd_lk_replay);
  assign lk_load = lk_room && (rd_lk_any || wr_lk_any);
  assign rd_lk_grant = lk_load && !pick_wr;
  assign wr_lk_grant = lk_load && pick_wr;
  assign direct_ok = !lk_out_valid && !rd_lk_busy && !wr_lk_any;
  assign direct_taken = direct_valid && direct_ok && i_lk_ready;

  always_comb begin
    lk_pick.kind = pick_wr ? LK_RMW : LK_READ;
    lk_pick.tag = pick_wr ? tag_t'(wr_lk_tag) : tag_t'(rd_lk_tag);
    lk_pick.page = pick_wr ? page_t'(wr_lk_line_addr[LINE_ADDR_W-1:LINE_W])
                           : page_t'(rd_lk_line_addr[LINE_ADDR_W-1:LINE_W]);
    lk_pick.line = pick_wr ? wr_lk_line_addr[LINE_W-1:0] : rd_lk_line_addr[LINE_W-1:0];
  end

  imc_skid #(
    .WIDTH($bits(meta_rd_req_t))
  ) u_lk_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(lk_load),
    .i_data (lk_pick),
    .o_ready(lk_room),
    .o_valid(lk_out_valid),
    .o_data (lk_out),
    .i_ready(i_lk_ready)
  );

  always_comb begin
    direct_req.kind = LK_READ;
    direct_req.tag  = tag_t'(direct_tag);
    direct_req.page = page_t'(direct_line_addr[LINE_ADDR_W-1:LINE_W]);
    direct_req.line = direct_line_addr[LINE_W-1:0];
  end

  assign o_lk_valid = i_rst_n && (lk_out_valid || (direct_valid && direct_ok));
  assign o_lk = lk_out_valid ? lk_out : direct_req;

  // Buffer and merge write data
  imc_up_wbuf #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_wbuf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wr_en(wr_alloc && (wr_beat_resp == RESP_OKAY)),
    .i_wr_tag(wr_free_tag),
    .i_wdata(w_data),
    .i_wstrb(w_strb),
    .i_rmw_valid(i_rmw_valid),
    .i_rmw_wtag(i_rmw_wtag),
    .i_rmw_data(i_rmw_data),
    .i_rmw_error(i_rmw_error),
    .i_comp_any(comp_any),
    .i_comp_wtag(comp_wtag),
    .i_comp_line_addr(comp_line_addr),
    .o_comp_grant(comp_grant),
    .i_fwd_any(fwd_any),
    .i_fwd_rtag(fwd_rtag),
    .i_fwd_wtag(fwd_wtag),
    .o_fwd_grant(fwd_grant),
    .i_old_zero(w_old_zero),
    .i_old_bank(w_old_bank),
    .o_comp_valid(o_comp_valid),
    .o_comp(o_comp),
    .i_comp_ready(i_comp_ready),
    .o_probe_page(o_probe_page),
    .i_probe_base_valid(i_probe_base_valid),
    .i_probe_base_idx(i_probe_base_idx),
    .i_bank_busy(i_rd_valid[1]),
    .o_fwd_valid(fwd_valid),
    .o_fwd_rtag(fwd_done_rtag),
    .o_fwd_wtag(fwd_done_wtag),
    .o_fwd_data(fwd_data)
  );

  // Buffer read data and drive R
  imc_up_rdata #(
    .READ_TRACKERS(READ_TRACKERS)
  ) u_rdata (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_valid(i_rd_valid),
    .i_rd_tag(i_rd_tag),
    .i_rd_data(i_rd_data),
    .i_rd_error(i_rd_error),
    .i_fwd_valid(fwd_valid),
    .i_fwd_rtag(fwd_done_rtag),
    .i_fwd_data(fwd_data),
    .i_bypass(bypass),
    .i_bypass_id(bypass_id),
    .i_bypass_last(bypass_last),
    .i_sel(sel),
    .i_sel_tag(sel_tag),
    .i_sel_id(sel_id),
    .i_sel_last(sel_last),
    .i_sel_resp(sel_resp),
    .i_sel_zero(sel_zero),
    .i_sel_bank(sel_bank),
    .i_sel_count(sel_count),
    .o_count(out_count),
    .o_inflight(out_inflight),
    .o_rid(o_rid),
    .o_rdata(o_rdata),
    .o_rresp(o_rresp),
    .o_rlast(o_rlast),
    .o_rvalid(o_rvalid),
    .i_rready(i_rready),
    .o_rd_line(o_rd_line)
  );

`ifndef SYNTHESIS
  // Check same-line ordering at the tracker ports
  imc_up_order_check #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_order_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_new(rd_alloc && (rd_beat_resp == RESP_OKAY)),
    .i_rd_tag(rd_free_tag),
    .i_rd_line_addr(rd_beat_line_addr),
    .i_wr_new(wr_alloc && (wr_beat_resp == RESP_OKAY)),
    .i_wr_tag(wr_free_tag),
    .i_wr_line_addr(wr_beat_line_addr),
    .i_rd_live(rd_live),
    .i_rd_pending(rd_pending),
    .i_wr_live(wr_live),
    .i_wr_done(w_done),
    .i_rd_lookup(rd_lk_grant || direct_taken),
    .i_rd_lookup_tag(rd_lk_grant ? rd_lk_tag : direct_tag),
    .i_rd_attach(attach),
    .i_rd_attach_tag(direct_tag),
    .i_rd_attach_wtag(attach_wtag),
    .i_fwd(fwd_any),
    .i_fwd_rtag(fwd_rtag),
    .i_fwd_wtag(fwd_wtag),
    .i_wr_lookup(wr_lk_grant),
    .i_wr_lookup_tag(wr_lk_tag),
    .i_wr_comp(comp_any),
    .i_wr_comp_tag(comp_wtag)
  );

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_alloc |-> (w_last == wr_beat_last))
  else $error("WLAST does not match the burst length");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && w_held_r && !w_room |=> w_held_r && $stable(
      {w_held_data_r, w_held_strb_r, w_held_last_r}
  ))
  else $error("held W beat lost or changed before its line operation");
  a_lk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && lk_out_valid && !i_lk_ready |=> lk_out_valid && $stable(
      lk_out
  ))
  else $error("held lookup changed while stalled");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid && !o_arready |=> i_arvalid)
  else $error("AR valid dropped before its handshake");
  a_rd_port_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rd_valid[0] && i_rmw_valid[0]) && !(i_rd_valid[1] && i_rmw_valid[1]))
  else $error("read and old line on one decompressor port");
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_arready && !o_awready && !o_wready && !o_rvalid
                   && !o_bvalid && !o_lk_valid && !o_comp_valid)
  else $error("ready or valid asserted in reset");
`endif

endmodule
