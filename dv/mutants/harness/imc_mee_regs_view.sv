// Encryption engine registers as an APB requester reads them

module imc_mee_regs_view
  import imc_mee_pkg::*;
#(
  parameter int unsigned ERR_PORTS = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_apb_psel,
  input logic i_apb_penable,
  input logic i_apb_pwrite,
  input logic [APB_ADDR_W-1:0] i_apb_paddr,
  input logic [APB_DATA_W-1:0] i_apb_pwdata,
  input logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input logic [2:0] i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,
  output mee_cfg_t o_cfg,
  output logic [KEY_W-1:0] o_key,
  output logic o_key_load,
  input logic i_key_busy,
  input logic i_key_done,
  output logic o_init_start,
  input logic i_init_busy,
  input logic i_init_done,
  input logic i_init_error,
  output logic o_flush_start,
  input logic i_flush_busy,
  input logic i_flush_done,
  input logic i_flush_error,
  input logic i_idle,
  input err_rpt_t [ERR_PORTS-1:0] i_err,
  input perf_evt_t i_perf,
  input logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] i_root,
  output logic o_irq
);

  logic [APB_DATA_W-1:0] prdata;

  // Every output but the read data goes out as it is
  imc_mee_regs #(
    .ERR_PORTS(ERR_PORTS)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_apb_psel(i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite(i_apb_pwrite),
    .i_apb_paddr(i_apb_paddr),
    .i_apb_pwdata(i_apb_pwdata),
    .i_apb_pstrb(i_apb_pstrb),
    .i_apb_pprot(i_apb_pprot),
    .o_apb_prdata(prdata),
    .o_apb_pready(o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .o_cfg(o_cfg),
    .o_key(o_key),
    .o_key_load(o_key_load),
    .i_key_busy(i_key_busy),
    .i_key_done(i_key_done),
    .o_init_start(o_init_start),
    .i_init_busy(i_init_busy),
    .i_init_done(i_init_done),
    .i_init_error(i_init_error),
    .o_flush_start(o_flush_start),
    .i_flush_busy(i_flush_busy),
    .i_flush_done(i_flush_done),
    .i_flush_error(i_flush_error),
    .i_idle(i_idle),
    .i_err(i_err),
    .i_perf(i_perf),
    .i_root(i_root),
    .o_irq(o_irq)
  );

  // Show the read data only while the transfer is ready, where APB defines it
  assign o_apb_prdata = o_apb_pready ? prdata : '0;

endmodule
