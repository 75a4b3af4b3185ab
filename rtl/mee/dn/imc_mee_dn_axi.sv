// Encryption engine downstream AXI4 master

module imc_mee_dn_axi
  import imc_mee_pkg::*;
#(
  parameter int unsigned SOURCES = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  // The master reads only the share and the lockdown flag of the configuration
  // verilator lint_off UNUSEDSIGNAL
  input mee_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  input logic [HASH_POWERS-1:0][MAC_W-1:0] i_hash_pow,

  // Read requests and answers
  input logic [SOURCES-1:0] i_rd_valid,
  input dn_rd_req_t [SOURCES-1:0] i_rd,
  output logic [SOURCES-1:0] o_rd_ready,
  output logic o_early_valid,
  output dn_early_t o_early,
  output logic o_rsp_valid,
  output dn_rd_rsp_t o_rsp,

  // Write requests and answers
  input logic [SOURCES-1:0] i_wr_valid,
  input dn_wr_req_t [SOURCES-1:0] i_wr,
  output logic [SOURCES-1:0] o_wr_ready,
  output logic o_sig_valid,
  output dn_sig_t o_sig,
  output logic o_b_valid,
  output dn_b_t o_b,

  // AXI4 master
  output logic [ID_W-1:0] o_dn_awid,
  output logic [ADDR_W-1:0] o_dn_awaddr,
  output logic [7:0] o_dn_awlen,
  output logic [2:0] o_dn_awsize,
  output logic [1:0] o_dn_awburst,
  output logic o_dn_awlock,
  output logic [3:0] o_dn_awcache,
  output logic [2:0] o_dn_awprot,
  output logic [3:0] o_dn_awqos,
  output logic o_dn_awvalid,
  input logic i_dn_awready,
  output logic [DATA_W-1:0] o_dn_wdata,
  output logic [STRB_W-1:0] o_dn_wstrb,
  output logic o_dn_wlast,
  output logic o_dn_wvalid,
  input logic i_dn_wready,
  input logic [ID_W-1:0] i_dn_bid,
  input logic [1:0] i_dn_bresp,
  input logic i_dn_bvalid,
  output logic o_dn_bready,
  output logic [ID_W-1:0] o_dn_arid,
  output logic [ADDR_W-1:0] o_dn_araddr,
  output logic [7:0] o_dn_arlen,
  output logic [2:0] o_dn_arsize,
  output logic [1:0] o_dn_arburst,
  output logic o_dn_arlock,
  output logic [3:0] o_dn_arcache,
  output logic [2:0] o_dn_arprot,
  output logic [3:0] o_dn_arqos,
  output logic o_dn_arvalid,
  input logic i_dn_arready,
  input logic [ID_W-1:0] i_dn_rid,
  input logic [DATA_W-1:0] i_dn_rdata,
  input logic [1:0] i_dn_rresp,
  // Every read is a single beat, so RLAST carries nothing new
  // verilator lint_off UNUSEDSIGNAL
  input logic i_dn_rlast,
  // verilator lint_on UNUSEDSIGNAL
  input logic i_dn_rvalid,
  output logic o_dn_rready,

  output logic o_idle
);

  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  logic arvalid;
  logic awvalid;
  logic wvalid;
  logic rd_idle;
  logic wr_idle;

  // Responses are taken in every cycle outside reset
  assign o_dn_rready  = i_rst_n;
  assign o_dn_bready  = i_rst_n;

  // Valids are low from the first cycle of reset, before the registers clear
  assign o_dn_arvalid = arvalid && i_rst_n;
  assign o_dn_awvalid = awvalid && i_rst_n;
  assign o_dn_wvalid  = wvalid && i_rst_n;

  // Single 64-byte beats with every attribute at zero
  assign o_dn_arlen   = '0;
  assign o_dn_arsize  = AXI_SIZE_LINE;
  assign o_dn_arburst = AXI_BURST_INCR;
  assign o_dn_arlock  = 1'b0;
  assign o_dn_arcache = '0;
  assign o_dn_arprot  = '0;
  assign o_dn_arqos   = '0;
  assign o_dn_awlen   = '0;
  assign o_dn_awsize  = AXI_SIZE_LINE;
  assign o_dn_awburst = AXI_BURST_INCR;
  assign o_dn_awlock  = 1'b0;
  assign o_dn_awcache = '0;
  assign o_dn_awprot  = '0;
  assign o_dn_awqos   = '0;
  assign o_dn_wlast   = 1'b1;

  imc_mee_dn_rd #(
    .SOURCES(SOURCES)
  ) u_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_share(i_cfg.rekey_share),
    .i_hash_pow(i_hash_pow),
    .i_rd_valid(i_rd_valid),
    .i_rd(i_rd),
    .o_rd_ready(o_rd_ready),
    .o_early_valid(o_early_valid),
    .o_early(o_early),
    .o_rsp_valid(o_rsp_valid),
    .o_rsp(o_rsp),
    .o_arvalid(arvalid),
    .o_arid(o_dn_arid),
    .o_araddr(o_dn_araddr),
    .i_arready(i_dn_arready),
    .i_rid(i_dn_rid),
    .i_rdata(i_dn_rdata),
    .i_rresp(i_dn_rresp),
    .i_rvalid(i_dn_rvalid),
    .o_idle(rd_idle)
  );

  imc_mee_dn_wr #(
    .SOURCES(SOURCES)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_share(i_cfg.rekey_share),
    .i_lockdown(i_cfg.lockdown),
    .i_hash_pow(i_hash_pow),
    .i_wr_valid(i_wr_valid),
    .i_wr(i_wr),
    .o_wr_ready(o_wr_ready),
    .o_sig_valid(o_sig_valid),
    .o_sig(o_sig),
    .o_b_valid(o_b_valid),
    .o_b(o_b),
    .o_awvalid(awvalid),
    .o_awid(o_dn_awid),
    .o_awaddr(o_dn_awaddr),
    .i_awready(i_dn_awready),
    .o_wvalid(wvalid),
    .o_wdata(o_dn_wdata),
    .o_wstrb(o_dn_wstrb),
    .i_wready(i_dn_wready),
    .i_bid(i_dn_bid),
    .i_bresp(i_dn_bresp),
    .i_bvalid(i_dn_bvalid),
    .o_idle(wr_idle)
  );

  assign o_idle = rd_idle && wr_idle;

  // verilog_format: off
`ifndef SYNTHESIS
  a_reset_silent: assert property (@(posedge i_clk)
    !i_rst_n |-> !o_dn_arvalid && !o_dn_awvalid && !o_dn_wvalid)
    else $error("valid driven in reset");
  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_arvalid && !i_dn_arready |=> o_dn_arvalid && $stable({o_dn_arid, o_dn_araddr}))
    else $error("AR changed while stalled");
  a_sources: assert property (@(posedge i_clk) SOURCES == 4)
    else $error("the master serves four sources, SOURCES is %0d", SOURCES);

  // W beats never outnumber AWs
  int unsigned aw_count;
  int unsigned w_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count <= 0;
      w_count <= 0;
    end else begin
      aw_count <= aw_count + 32'(o_dn_awvalid && i_dn_awready);
      w_count <= w_count + 32'(o_dn_wvalid && i_dn_wready);
    end
  end

  a_w_behind_aw: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_wvalid && i_dn_wready |-> w_count < aw_count)
    else $error("W beat sent before its AW");
`endif
  // verilog_format: on

endmodule
