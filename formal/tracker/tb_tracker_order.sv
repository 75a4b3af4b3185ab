// Tracker ordering proof harness

module tb_tracker_order
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 2,
  parameter int unsigned WRITE_TRACKERS = 2,
  parameter int unsigned PAGE_BITS = 1,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS),
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // New operations from the burst splitters
  input logic i_rd_req,
  input logic [ID_W-1:0] i_rd_id,
  input logic [LINE_ADDR_W-1:0] i_rd_line_addr,
  input logic i_rd_last,
  input logic [1:0] i_rd_err,
  input logic i_wr_req,
  input logic [ID_W-1:0] i_wr_id,
  input logic [LINE_ADDR_W-1:0] i_wr_line_addr,
  input logic i_wr_last,
  input logic [1:0] i_wr_err,
  input logic i_wr_partial,

  // Lookup port
  input logic i_rd_lk_grant,
  input logic i_wr_lk_grant,
  input logic i_direct_taken,

  // Metadata cache
  input logic i_mrsp_valid,
  input meta_rsp_t i_mrsp,
  input logic i_wdone_valid,
  input meta_wdone_t i_wdone,
  input wake_t i_wake,

  // Decompressor ports
  input logic [1:0] i_rd_valid,
  input logic [1:0][RTAG_W-1:0] i_rd_tag,
  input logic [1:0] i_rd_error,
  input logic [1:0] i_rmw_valid,
  input logic [1:0][WTAG_W-1:0] i_rmw_wtag,
  input logic [1:0] i_rmw_error,

  // Write buffer, compressor and R output
  input logic i_comp_grant,
  input logic i_fwd_grant,
  input logic i_fwd_done,
  input logic [RIDX_W-1:0] i_fwd_done_rtag,
  input logic [2:0] i_out_count,
  input logic i_out_inflight,
  input logic i_bready
);

  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Tracker wiring, as in the upstream slave
  logic rd_free_avail;
  logic [RIDX_W-1:0] rd_free_tag;
  logic wr_free_avail;
  logic [WIDX_W-1:0] wr_free_tag;
  logic [WIDX_W-1:0] new_wtag_r;
  logic rd_alloc;
  logic wr_alloc;
  logic rd_new;
  logic wr_new;
  logic [READ_TRACKERS-1:0] rd_live;
  logic [LINE_ADDR_W-1:0] rd_table[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] rd_pending;
  logic [WRITE_TRACKERS-1:0] wr_live;
  logic [LINE_ADDR_W-1:0] wr_table[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] rd_match_w;
  logic rd_match_new;
  logic [WRITE_TRACKERS-1:0] wr_match_w;
  logic [READ_TRACKERS-1:0] wr_match_r;
  logic [WRITE_TRACKERS-1:0] w_ltail;
  logic [WRITE_TRACKERS-1:0] w_done;
  logic [WRITE_TRACKERS-1:0] w_merged;
  logic [WRITE_TRACKERS-1:0] w_fail;
  logic [WRITE_TRACKERS-1:0] unused_old_zero;
  logic [WRITE_TRACKERS-1:0] unused_old_bank;
  logic attach;
  logic [WIDX_W-1:0] attach_wtag;
  wake_t wake_prev_r;
  logic rd_lk_any;
  logic rd_lk_busy;
  logic rd_lk_replay;
  logic [RIDX_W-1:0] rd_lk_tag;
  logic [LINE_ADDR_W-1:0] unused_rd_lk_line_addr;
  logic wr_lk_any;
  logic wr_lk_replay;
  logic [WIDX_W-1:0] wr_lk_tag;
  logic [LINE_ADDR_W-1:0] unused_wr_lk_line_addr;
  logic direct_valid;
  logic [RIDX_W-1:0] direct_tag;
  logic [LINE_ADDR_W-1:0] unused_direct_line_addr;
  logic comp_any;
  logic [WIDX_W-1:0] comp_wtag;
  logic [LINE_ADDR_W-1:0] unused_comp_line_addr;
  logic fwd_any;
  logic [RIDX_W-1:0] fwd_rtag;
  logic [WIDX_W-1:0] fwd_wtag;
  logic [1:0] unused_bypass;
  logic [ID_W-1:0] unused_bypass_id;
  logic unused_bypass_last;
  logic unused_sel;
  logic [RIDX_W-1:0] unused_sel_tag;
  logic [ID_W-1:0] unused_sel_id;
  logic unused_sel_last;
  logic [1:0] unused_sel_resp;
  logic unused_sel_zero;
  logic unused_sel_bank;
  logic unused_sel_count;
  logic [ID_W-1:0] unused_bid;
  logic [1:0] unused_bresp;
  logic unused_bvalid;
  logic unused_wr_line;

  // Neighbour state: lookups, answers and forwards in flight
  logic [READ_TRACKERS-1:0] rd_lookup_r;
  logic [READ_TRACKERS-1:0] rd_data_r;
  logic [WRITE_TRACKERS-1:0] wr_lookup_r;
  logic [WRITE_TRACKERS-1:0] wr_old_r;
  logic [WRITE_TRACKERS-1:0] wr_comp_r;
  logic [WRITE_TRACKERS-1:0] wr_wdone_r;
  logic [READ_TRACKERS-1:0] fwd_r;
  logic [WIDX_W-1:0] fwd_wtag_r[READ_TRACKERS];

  logic rd_lookup;
  logic [RIDX_W-1:0] rd_lookup_tag;
  logic mrsp_rd;
  logic mrsp_rmw;
  logic mrsp_wr;
  logic [RIDX_W-1:0] mrsp_rtag;
  logic [WIDX_W-1:0] mrsp_wtag;
  logic [1:0][RIDX_W-1:0] data_rtag;
  logic [1:0][WIDX_W-1:0] old_wtag;
  logic [WIDX_W-1:0] wdone_wtag;

  assign rd_alloc = i_rd_req && rd_free_avail && i_rst_n;
  assign wr_alloc = i_wr_req && wr_free_avail && i_rst_n;
  assign rd_new   = rd_alloc && (i_rd_err == RESP_OKAY);
  assign wr_new   = wr_alloc && (i_wr_err == RESP_OKAY);

  always_ff @(posedge i_clk) begin
    new_wtag_r <= wr_free_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_prev_r <= '0;
    else wake_prev_r <= i_wake;
  end

  imc_up_hazard #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_hazard (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_new(rd_new),
    .i_rd_line_addr(i_rd_line_addr),
    .i_wr_new(wr_new),
    .i_wr_line_addr(i_wr_line_addr),
    .i_rd_live(rd_live),
    .i_rd_table(rd_table),
    .i_wr_live(wr_live),
    .i_wr_table(wr_table),
    .o_rd_match_w(rd_match_w),
    .o_rd_match_new(rd_match_new),
    .o_wr_match_w(wr_match_w),
    .o_wr_match_r(wr_match_r)
  );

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
    .i_alloc_id(i_rd_id),
    .i_alloc_line_addr(i_rd_line_addr),
    .i_alloc_last(i_rd_last),
    .i_alloc_err(i_rd_err),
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
    .o_line_addr(rd_table),
    .o_pending(rd_pending),
    .o_lk_any(rd_lk_any),
    .o_lk_busy(rd_lk_busy),
    .o_lk_replay(rd_lk_replay),
    .o_lk_tag(rd_lk_tag),
    .o_lk_line_addr(unused_rd_lk_line_addr),
    .i_lk_grant(i_rd_lk_grant),
    .o_direct_valid(direct_valid),
    .o_direct_tag(direct_tag),
    .o_direct_line_addr(unused_direct_line_addr),
    .i_direct_taken(i_direct_taken),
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
    .i_fwd_grant(i_fwd_grant),
    .i_fwd_done(i_fwd_done),
    .i_fwd_done_rtag(i_fwd_done_rtag),
    .i_out_count(i_out_count),
    .i_out_inflight(i_out_inflight),
    .o_bypass(unused_bypass),
    .o_bypass_id(unused_bypass_id),
    .o_bypass_last(unused_bypass_last),
    .o_sel(unused_sel),
    .o_sel_tag(unused_sel_tag),
    .o_sel_id(unused_sel_id),
    .o_sel_last(unused_sel_last),
    .o_sel_resp(unused_sel_resp),
    .o_sel_zero(unused_sel_zero),
    .o_sel_bank(unused_sel_bank),
    .o_sel_count(unused_sel_count)
  );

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
    .i_alloc_id(i_wr_id),
    .i_alloc_line_addr(i_wr_line_addr),
    .i_alloc_last(i_wr_last),
    .i_alloc_err(i_wr_err),
    .i_alloc_partial(i_wr_partial),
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
    .o_line_addr(wr_table),
    .o_lk_any(wr_lk_any),
    .o_lk_replay(wr_lk_replay),
    .o_lk_tag(wr_lk_tag),
    .o_lk_line_addr(unused_wr_lk_line_addr),
    .i_lk_grant(i_wr_lk_grant),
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
    .o_comp_line_addr(unused_comp_line_addr),
    .i_comp_grant(i_comp_grant),
    .o_old_zero(unused_old_zero),
    .o_old_bank(unused_old_bank),
    .i_fwd_release(i_fwd_done),
    .i_fwd_release_wtag(fwd_wtag_r[i_fwd_done_rtag]),
    .o_bid(unused_bid),
    .o_bresp(unused_bresp),
    .o_bvalid(unused_bvalid),
    .i_bready(i_bready),
    .o_wr_line(unused_wr_line)
  );

  // Check the ordering properties
  imc_up_order_check #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_new(rd_new),
    .i_rd_tag(rd_free_tag),
    .i_rd_line_addr(i_rd_line_addr),
    .i_wr_new(wr_new),
    .i_wr_tag(wr_free_tag),
    .i_wr_line_addr(i_wr_line_addr),
    .i_rd_live(rd_live),
    .i_rd_pending(rd_pending),
    .i_wr_live(wr_live),
    .i_wr_done(w_done),
    .i_rd_lookup(rd_lookup),
    .i_rd_lookup_tag(rd_lookup_tag),
    .i_rd_attach(attach),
    .i_rd_attach_tag(direct_tag),
    .i_rd_attach_wtag(attach_wtag),
    .i_fwd(fwd_any),
    .i_fwd_rtag(fwd_rtag),
    .i_fwd_wtag(fwd_wtag),
    .i_wr_lookup(i_wr_lk_grant),
    .i_wr_lookup_tag(wr_lk_tag),
    .i_wr_comp(comp_any),
    .i_wr_comp_tag(comp_wtag)
  );

  // Decode the neighbours' events
  assign rd_lookup = i_rd_lk_grant || i_direct_taken;
  assign rd_lookup_tag = i_rd_lk_grant ? rd_lk_tag : direct_tag;
  assign mrsp_rd = i_mrsp_valid && (i_mrsp.kind == LK_READ);
  assign mrsp_rmw = i_mrsp_valid && (i_mrsp.kind == LK_RMW);
  assign mrsp_wr = i_mrsp_valid && (i_mrsp.kind == LK_WRITE);
  assign mrsp_rtag = i_mrsp.tag[RIDX_W-1:0];
  assign mrsp_wtag = i_mrsp.tag[WIDX_W-1:0];
  assign wdone_wtag = i_wdone.wtag[WIDX_W-1:0];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      data_rtag[p] = i_rd_tag[p][RIDX_W-1:0];
      old_wtag[p]  = i_rmw_wtag[p][WIDX_W-1:0];
    end
  end

  // Follow each request to its answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_lookup_r <= '0;
      rd_data_r <= '0;
      wr_lookup_r <= '0;
      wr_old_r <= '0;
      wr_comp_r <= '0;
      wr_wdone_r <= '0;
      fwd_r <= '0;
    end else begin
      if (rd_lookup) rd_lookup_r[rd_lookup_tag] <= 1'b1;
      if (mrsp_rd) begin
        rd_lookup_r[mrsp_rtag] <= 1'b0;
        rd_data_r[mrsp_rtag]   <= (i_mrsp.status == MRSP_ISSUED);
      end
      for (int p = 0; p < 2; p++) begin
        if (i_rd_valid[p]) rd_data_r[data_rtag[p]] <= 1'b0;
        if (i_rmw_valid[p]) wr_old_r[old_wtag[p]] <= 1'b0;
      end
      if (i_wr_lk_grant) wr_lookup_r[wr_lk_tag] <= 1'b1;
      if (mrsp_rmw) begin
        wr_lookup_r[mrsp_wtag] <= 1'b0;
        wr_old_r[mrsp_wtag] <= (i_mrsp.status == MRSP_ISSUED);
      end
      if (comp_any && i_comp_grant) wr_comp_r[comp_wtag] <= 1'b1;
      if (mrsp_wr) begin
        wr_comp_r[mrsp_wtag]  <= 1'b0;
        wr_wdone_r[mrsp_wtag] <= (i_mrsp.status == MRSP_ISSUED);
      end
      if (i_wdone_valid) wr_wdone_r[wdone_wtag] <= 1'b0;
      if (fwd_any && i_fwd_grant) fwd_r[fwd_rtag] <= 1'b1;
      if (i_fwd_done) fwd_r[i_fwd_done_rtag] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_any && i_fwd_grant) fwd_wtag_r[fwd_rtag] <= fwd_wtag;
  end

  // Hold reset in the first cycle, and keep each neighbour to its protocol
  always_comb begin
    if (init_r) assume (!i_rst_n);

    // Two IDs and two lines
    assume (i_rd_id[ID_W-1:1] == '0);
    assume (i_wr_id[ID_W-1:1] == '0);
    assume (i_rd_line_addr[LINE_ADDR_W-1:1] == '0);
    assume (i_wr_line_addr[LINE_ADDR_W-1:1] == '0);

    // One grant of the lookup port a cycle, each for a request on offer
    assume (!(i_rd_lk_grant && i_wr_lk_grant));
    assume (!(i_direct_taken && (i_rd_lk_grant || i_wr_lk_grant)));
    assume (!i_rd_lk_grant || rd_lk_any);
    assume (!i_wr_lk_grant || wr_lk_any);
    assume (!i_direct_taken || direct_valid);

    // One answer per lookup, compressor request or forward, in any order
    assume (!mrsp_rd || rd_lookup_r[mrsp_rtag]);
    assume (!mrsp_rmw || wr_lookup_r[mrsp_wtag]);
    assume (!mrsp_wr || wr_comp_r[mrsp_wtag]);
    assume (!i_wdone_valid || wr_wdone_r[wdone_wtag]);
    assume (!i_fwd_done || fwd_r[i_fwd_done_rtag]);

    // Lines return only after an issued answer, one operation per port
    for (int p = 0; p < 2; p++) begin
      assume (!i_rd_valid[p] || rd_data_r[data_rtag[p]]);
      assume (!i_rmw_valid[p] || wr_old_r[old_wtag[p]]);
      assume (!(i_rd_valid[p] && i_rmw_valid[p]));
    end
    assume (!(i_rd_valid[0] && i_rd_valid[1] && (data_rtag[0] == data_rtag[1])));
    assume (!(i_rmw_valid[0] && i_rmw_valid[1] && (old_wtag[0] == old_wtag[1])));
  end

endmodule
