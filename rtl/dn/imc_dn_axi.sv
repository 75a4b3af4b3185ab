// Downstream AXI4 master

module imc_dn_axi
  import imc_pkg::*;
#(
  parameter int unsigned DN_QUIET_CYCLES = 512
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [3:0] i_mig_share,

  // Read requesters
  input  logic   i_fg_ar_valid,
  input  dn_ar_t i_fg_ar,
  output logic   o_fg_ar_ready,
  input  logic   i_fill_ar_valid,
  input  dn_ar_t i_fill_ar,
  output logic   o_fill_ar_ready,
  input  logic   i_ring_ar_valid,
  input  dn_ar_t i_ring_ar,
  output logic   o_ring_ar_ready,
  input  logic   i_mig_ar_valid,
  input  dn_ar_t i_mig_ar,
  output logic   o_mig_ar_ready,

  // Write requesters
  input  logic  i_fg_w_valid,
  input  dn_w_t i_fg_w,
  output logic  o_fg_w_ready,
  input  logic  i_wb_w_valid,
  input  dn_w_t i_wb_w,
  output logic  o_wb_w_ready,
  input  logic  i_ring_w_valid,
  input  dn_w_t i_ring_w,
  output logic  o_ring_w_ready,
  input  logic  i_mig_w_valid,
  input  dn_w_t i_mig_w,
  output logic  o_mig_w_ready,

  // Responses
  output logic  o_dec_valid,
  output dn_r_t o_dec,
  output logic  o_fill_r_valid,
  output dn_r_t o_fill_r,
  output logic  o_ring_r_valid,
  output dn_r_t o_ring_r,
  output logic  o_meta_b_valid,
  output dn_b_t o_meta_b,
  output logic  o_ring_b_valid,
  output dn_b_t o_ring_b,
  output logic  o_mig_b_valid,
  output dn_b_t o_mig_b,

  // Read epochs
  input logic i_epoch_inc,
  input logic [1:0] i_epoch_dec,
  input logic [1:0] i_epoch_dec_epoch,
  output logic o_epoch,
  output logic [3:0] o_epoch_gen,

  output logic o_quiet,
  output logic [DN_ERR_REPORTS-1:0] o_dropped,
  output err_report_t [DN_ERR_REPORTS-1:0] o_err,

  // AXI4 master
  output logic [ID_W-1:0] o_awid,
  output logic [ADDR_W-1:0] o_awaddr,
  output logic [7:0] o_awlen,
  output logic [2:0] o_awsize,
  output logic [1:0] o_awburst,
  output logic o_awlock,
  output logic [3:0] o_awcache,
  output logic [2:0] o_awprot,
  output logic [3:0] o_awqos,
  output logic o_awvalid,
  input logic i_awready,
  output logic [DATA_W-1:0] o_wdata,
  output logic [STRB_W-1:0] o_wstrb,
  output logic o_wlast,
  output logic o_wvalid,
  input logic i_wready,
  input logic [ID_W-1:0] i_bid,
  input logic [1:0] i_bresp,
  input logic i_bvalid,
  output logic o_bready,
  output logic [ID_W-1:0] o_arid,
  output logic [ADDR_W-1:0] o_araddr,
  output logic [7:0] o_arlen,
  output logic [2:0] o_arsize,
  output logic [1:0] o_arburst,
  output logic o_arlock,
  output logic [3:0] o_arcache,
  output logic [2:0] o_arprot,
  output logic [3:0] o_arqos,
  output logic o_arvalid,
  input logic i_arready,
  input logic [ID_W-1:0] i_rid,
  input logic [DATA_W-1:0] i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rlast,
  input logic i_rvalid,
  output logic o_rready
);

  localparam int unsigned QUIET_W = $clog2(DN_QUIET_CYCLES + 1);
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  logic quiet_r;
  logic hold;
  logic [QUIET_W-1:0] quiet_count_r;
  logic rd_grant_valid;
  dn_ar_t rd_grant;
  logic ar_sent;
  logic aw_sent;
  logic arvalid;
  logic awvalid;
  logic wvalid;
  logic epoch_inc_r;
  logic epoch_inc_epoch_r;

  // Quiet period after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= (DN_QUIET_CYCLES != 0);
      quiet_count_r <= '0;
    end else if (quiet_r) begin
      quiet_count_r <= quiet_count_r + 1'b1;
      if (quiet_count_r == QUIET_W'(DN_QUIET_CYCLES - 1)) quiet_r <= 1'b0;
    end
  end

  assign o_quiet = quiet_r;

  // Nothing is granted or routed in the quiet period. The reset pin stays off this flag and
  // the grant logic behind it, because every register they feed clears in reset anyway.
  assign hold = quiet_r;

  // Responses are taken from the first cycle after reset, so ready follows the reset pin
  assign o_rready = i_rst_n;
  assign o_bready = i_rst_n;

  // Valids are held low from the first cycle of reset, before the registers clear
  assign o_arvalid = arvalid && i_rst_n;
  assign o_awvalid = awvalid && i_rst_n;
  assign o_wvalid = wvalid && i_rst_n;

  // Handshakes that make a request outstanding
  assign ar_sent = o_arvalid && i_arready;
  assign aw_sent = o_awvalid && i_awready;

  // Fixed AXI attributes
  assign o_arsize = AXI_SIZE_LINE;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arlock = 1'b0;
  assign o_arcache = AXI_CACHE_MODIFIABLE;
  assign o_arprot = '0;
  assign o_arqos = '0;
  assign o_awsize = AXI_SIZE_LINE;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awlock = 1'b0;
  assign o_awcache = AXI_CACHE_MODIFIABLE;
  assign o_awprot = '0;
  assign o_awqos = '0;

  imc_dn_rd_arb u_rd_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_quiet(hold),
    .i_mig_share(i_mig_share),
    .i_fg_valid(i_fg_ar_valid),
    .i_fg(i_fg_ar),
    .o_fg_ready(o_fg_ar_ready),
    .i_fill_valid(i_fill_ar_valid),
    .i_fill(i_fill_ar),
    .o_fill_ready(o_fill_ar_ready),
    .i_ring_valid(i_ring_ar_valid),
    .i_ring(i_ring_ar),
    .o_ring_ready(o_ring_ar_ready),
    .i_mig_valid(i_mig_ar_valid),
    .i_mig(i_mig_ar),
    .o_mig_ready(o_mig_ar_ready),
    .o_grant_valid(rd_grant_valid),
    .o_grant(rd_grant),
    .o_arvalid(arvalid),
    .o_arid(o_arid),
    .o_araddr(o_araddr),
    .o_arlen(o_arlen),
    .i_arready(i_arready)
  );

  imc_dn_wr_arb u_wr_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_quiet(hold),
    .i_mig_share(i_mig_share),
    .i_fg_valid(i_fg_w_valid),
    .i_fg(i_fg_w),
    .o_fg_ready(o_fg_w_ready),
    .i_wb_valid(i_wb_w_valid),
    .i_wb(i_wb_w),
    .o_wb_ready(o_wb_w_ready),
    .i_ring_valid(i_ring_w_valid),
    .i_ring(i_ring_w),
    .o_ring_ready(o_ring_w_ready),
    .i_mig_valid(i_mig_w_valid),
    .i_mig(i_mig_w),
    .o_mig_ready(o_mig_w_ready),
    .o_awvalid(awvalid),
    .o_awid(o_awid),
    .o_awaddr(o_awaddr),
    .o_awlen(o_awlen),
    .i_awready(i_awready),
    .o_wvalid(wvalid),
    .o_wdata(o_wdata),
    .o_wstrb(o_wstrb),
    .o_wlast(o_wlast),
    .i_wready(i_wready)
  );

  imc_dn_resp u_resp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_quiet(hold),
    .i_rd_grant_valid(rd_grant_valid),
    .i_rd_grant(rd_grant),
    .i_ar_sent(ar_sent),
    .i_ar_sent_id(o_arid),
    .i_aw_sent(aw_sent),
    .i_aw_sent_id(o_awid),
    .i_rid(i_rid),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
    .i_rvalid(i_rvalid),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .i_bvalid(i_bvalid),
    .o_dec_valid(o_dec_valid),
    .o_dec(o_dec),
    .o_fill_r_valid(o_fill_r_valid),
    .o_fill_r(o_fill_r),
    .o_ring_r_valid(o_ring_r_valid),
    .o_ring_r(o_ring_r),
    .o_meta_b_valid(o_meta_b_valid),
    .o_meta_b(o_meta_b),
    .o_ring_b_valid(o_ring_b_valid),
    .o_ring_b(o_ring_b),
    .o_mig_b_valid(o_mig_b_valid),
    .o_mig_b(o_mig_b),
    .o_dropped(o_dropped),
    .o_err(o_err)
  );

  // Register the count event at the boundary, with the epoch its read was issued in, because
  // it comes late from the metadata cache's lookup through the read grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_inc_r <= 1'b0;
    end else begin
      epoch_inc_r <= i_epoch_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    epoch_inc_epoch_r <= o_epoch;
  end

  imc_dn_epoch u_epoch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_inc(epoch_inc_r),
    .i_inc_epoch(epoch_inc_epoch_r),
    .i_dec(i_epoch_dec),
    .i_dec_epoch(i_epoch_dec_epoch),
    .o_epoch(o_epoch),
    .o_gen(o_epoch_gen)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  logic [7:0] aw_len_queue [$];
  logic [7:0] w_ahead_queue [$];
  logic [7:0] w_beat_r;

  // Pair every W burst with its AW, whichever of the two comes first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_queue.delete();
      w_ahead_queue.delete();
      w_beat_r <= '0;
    end else begin
      if (o_awvalid && i_awready) begin
        if (w_ahead_queue.size() != 0) begin
          a_aw_after_w: assert (w_ahead_queue.pop_front() == o_awlen)
            else $error("AW length %0d does not match the W burst sent ahead of it", o_awlen);
        end else begin
          aw_len_queue.push_back(o_awlen);
        end
      end
      if (o_wvalid && i_wready) begin
        if (aw_len_queue.size() != 0) begin
          a_w_beats: assert (o_wlast == (w_beat_r == aw_len_queue[0]))
            else $error("W beat %0d of a burst of %0d has last %0b",
                        w_beat_r, aw_len_queue[0] + 1, o_wlast);
        end
        if (o_wlast) begin
          w_beat_r <= '0;
          if (aw_len_queue.size() != 0) void'(aw_len_queue.pop_front());
          else w_ahead_queue.push_back(w_beat_r);
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
    end
  end

  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable({o_arid, o_araddr, o_arlen}))
    else $error("AR changed while stalled");
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable({o_awid, o_awaddr, o_awlen}))
    else $error("AW changed while stalled");
  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable({o_wdata, o_wstrb, o_wlast}))
    else $error("W changed while stalled");
  a_quiet_silent: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet_r |-> !o_arvalid && !o_awvalid && !o_wvalid)
    else $error("request issued during the quiet period");
  a_reset_silent: assert property (@(posedge i_clk)
    !i_rst_n |=> !o_arvalid && !o_awvalid && !o_wvalid)
    else $error("valid driven in reset");

  // Reference of the routing proof: each ID's requester, taken at its grant, and the requests
  // sent on AR and AW that no response has answered yet
  typedef enum logic [1:0] {
    OWNER_FG = 2'd0,
    OWNER_META = 2'd1,
    OWNER_RING = 2'd2,
    OWNER_MIG = 2'd3
  } owner_e;

  owner_e rd_owner [2**ID_W];
  owner_e wr_owner [2**ID_W];
  logic rd_sent [2**ID_W];
  int unsigned wr_sent [2**ID_W];
  logic r_answer_r;
  logic r_stray_r;
  owner_e r_owner_r;
  logic b_answer_r;
  logic b_stray_r;
  owner_e b_owner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (rd_sent[id]) rd_sent[id] <= 1'b0;
      foreach (wr_sent[id]) wr_sent[id] <= 0;
      r_answer_r <= 1'b0;
      r_stray_r <= 1'b0;
      b_answer_r <= 1'b0;
      b_stray_r <= 1'b0;
    end else begin
      if (i_fg_ar_valid && o_fg_ar_ready) rd_owner[i_fg_ar.id] <= OWNER_FG;
      if (i_fill_ar_valid && o_fill_ar_ready) rd_owner[i_fill_ar.id] <= OWNER_META;
      if (i_ring_ar_valid && o_ring_ar_ready) rd_owner[i_ring_ar.id] <= OWNER_RING;
      if (i_mig_ar_valid && o_mig_ar_ready) rd_owner[i_mig_ar.id] <= OWNER_MIG;
      if (i_fg_w_valid && o_fg_w_ready) wr_owner[i_fg_w.id] <= OWNER_FG;
      if (i_wb_w_valid && o_wb_w_ready) wr_owner[i_wb_w.id] <= OWNER_META;
      if (i_ring_w_valid && o_ring_w_ready) wr_owner[i_ring_w.id] <= OWNER_RING;
      if (i_mig_w_valid && o_mig_w_ready) wr_owner[i_mig_w.id] <= OWNER_MIG;
      r_answer_r <= i_rvalid && !quiet_r && rd_sent[i_rid];
      r_stray_r <= i_rvalid && !quiet_r && !rd_sent[i_rid];
      r_owner_r <= rd_owner[i_rid];
      b_answer_r <= i_bvalid && !quiet_r && wr_sent[i_bid] != 0;
      b_stray_r <= i_bvalid && !quiet_r && wr_sent[i_bid] == 0;
      b_owner_r <= wr_owner[i_bid];
      if (i_rvalid && !quiet_r && rd_sent[i_rid] && i_rlast) rd_sent[i_rid] <= 1'b0;
      if (ar_sent) rd_sent[o_arid] <= 1'b1;
      if (aw_sent) begin
        wr_sent[o_awid] <= wr_sent[o_awid] + 1
                           - int'(i_bvalid && !quiet_r && i_bid == o_awid && wr_sent[i_bid] != 0);
      end
      if (i_bvalid && !quiet_r && wr_sent[i_bid] != 0 && !(aw_sent && i_bid == o_awid)) begin
        wr_sent[i_bid] <= wr_sent[i_bid] - 1;
      end
    end
  end

  // Every answer is routed once, to its own requester, and every other response is dropped,
  // counted and reported
  a_r_routed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dec_valid || o_fill_r_valid || o_ring_r_valid) == r_answer_r)
    else $error("read response routed %0b, answers a request sent on AR %0b",
                $sampled(o_dec_valid || o_fill_r_valid || o_ring_r_valid), $sampled(r_answer_r));
  a_r_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_answer_r |-> (r_owner_r inside {OWNER_FG, OWNER_MIG} ? o_dec_valid
                    : r_owner_r == OWNER_META ? o_fill_r_valid : o_ring_r_valid))
    else $error("read response routed away from its requester");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_r_stray: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && r_stray_r |=> o_dropped[DN_REPORT_R] && o_err[DN_REPORT_R].valid
                  && o_err[DN_REPORT_R].kind == ERR_UNMATCHED)
    else $error("unmatched read beat not dropped, counted and reported");
  a_b_routed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_meta_b_valid || o_ring_b_valid || o_mig_b_valid) == b_answer_r)
    else $error("write response routed %0b, answers a request sent on AW %0b",
                $sampled(o_meta_b_valid || o_ring_b_valid || o_mig_b_valid), $sampled(b_answer_r));
  a_b_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_answer_r |-> (b_owner_r inside {OWNER_FG, OWNER_META} ? o_meta_b_valid
                    : b_owner_r == OWNER_RING ? o_ring_b_valid : o_mig_b_valid))
    else $error("write response routed away from its requester");
  a_b_stray: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && b_stray_r |=> o_dropped[DN_REPORT_B] && o_err[DN_REPORT_B].valid
                  && o_err[DN_REPORT_B].kind == ERR_UNMATCHED)
    else $error("unmatched write response not dropped, counted and reported");
`endif
  // verilog_format: on

endmodule
