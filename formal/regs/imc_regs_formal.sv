// Error register proof harness

module imc_regs_formal
  import imc_pkg::*;
#(
  localparam int unsigned SOURCES = 3
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_apb_psel,
  input logic i_apb_penable,
  input logic i_apb_pwrite,
  input logic [APB_ADDR_W-1:0] i_apb_paddr,
  input logic [APB_DATA_W-1:0] i_apb_pwdata,
  input logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input err_report_t [SOURCES-1:0] i_err
);

  localparam logic [32:0] COUNT_MAX = 33'h0_FFFF_FFFF;

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  imc_regs #(
    .ERR_SOURCES(SOURCES)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_apb_psel(i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite(i_apb_pwrite),
    .i_apb_paddr(i_apb_paddr),
    .i_apb_pwdata(i_apb_pwdata),
    .i_apb_pstrb(i_apb_pstrb),
    .i_apb_pprot(3'b000),
    .o_apb_prdata(prdata),
    .o_apb_pready(pready),
    .o_apb_pslverr(pslverr),
    .o_cfg(),
    .o_cmd_args(),
    .o_active_regions(),
    .o_cmd_start(),
    .i_cmd_busy('0),
    .i_cmd_done('0),
    .i_cmd_error('0),
    .i_err(i_err),
    .i_cnt_pulse('0),
    .i_dn_dropped('0),
    .i_free_chunks('0),
    .i_pool_chunks('0),
    .i_ring_head('0),
    .i_ring_tail('0),
    .i_pool_low(1'b0),
    .i_dn_quiet(1'b0),
    .o_irq(irq)
  );

  // Checks start with the first reset
  logic reset_seen_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  assign check = reset_seen_r && i_rst_n;

  // APB requester: an access phase follows each setup phase with the same transfer
  logic setup_r;
  logic [APB_ADDR_W-1:0] setup_addr_r;
  logic setup_write_r;
  logic [APB_DATA_W-1:0] setup_data_r;
  logic [APB_DATA_W/8-1:0] setup_strb_r;

  always_ff @(posedge i_clk) begin
    setup_r <= i_rst_n && i_apb_psel && !i_apb_penable;
    setup_addr_r <= i_apb_paddr;
    setup_write_r <= i_apb_pwrite;
    setup_data_r <= i_apb_pwdata;
    setup_strb_r <= i_apb_pstrb;
  end

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      assume (setup_r == (i_apb_psel && i_apb_penable));
      if (setup_r) begin
        assume (i_apb_paddr == setup_addr_r);
        assume (i_apb_pwrite == setup_write_r);
        assume (i_apb_pwdata == setup_data_r);
        assume (i_apb_pstrb == setup_strb_r);
      end
    end
  end

  // Reference of the error registers, from the Errors section of the specification. The
  // block registers its report inputs, so the reports reach the registers a cycle later.
  logic write_status;
  logic write_count;
  logic [ERR_KINDS-1:0] clear;
  logic [ERR_KINDS-1:0] seen;
  logic [1:0] reports;
  logic [31:0] written;
  logic [32:0] total;
  logic [ERR_KINDS-1:0] status_r;
  logic [31:0] count_r;
  logic capture_r;
  err_report_t [SOURCES-1:0] report_r;
  err_report_t [SOURCES-1:0] capture_err_r;
  addr_t addr_before_r;

  assign write_status = i_apb_psel && i_apb_penable && i_apb_pwrite && i_apb_paddr == REG_ERR_STATUS;
  assign write_count = i_apb_psel && i_apb_penable && i_apb_pwrite && i_apb_paddr == REG_ERR_COUNT;

  always_comb begin
    clear   = '0;
    written = i_apb_pwdata;
    for (int kind = 0; kind < ERR_KINDS; kind++) begin
      clear[kind] = write_status && i_apb_pwdata[kind];
    end
    seen = '0;
    reports = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (report_r[source].valid) begin
        seen[report_r[source].kind] = 1'b1;
        reports = reports + 1'b1;
      end
    end
    total = 33'(write_count ? written : count_r) + 33'(reports);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r  <= '0;
      count_r   <= '0;
      capture_r <= 1'b0;
      for (int source = 0; source < SOURCES; source++) report_r[source].valid <= 1'b0;
    end else begin
      report_r <= i_err;
      status_r  <= (status_r & ~clear) | seen;
      count_r   <= (total > COUNT_MAX) ? 32'hFFFF_FFFF : total[31:0];
      capture_r <= reports != '0 && (status_r & ~clear) == '0;
    end
    capture_err_r <= report_r;
    addr_before_r <= u_dut.err_addr_r;
  end

  // Every report is counted, its bit is set, and ERR_ADDR holds a first report's address
  logic address_matches;

  always_comb begin
    address_matches = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      if (capture_err_r[source].valid && capture_err_r[source].addr == u_dut.err_addr_r) begin
        address_matches = 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (check) begin
      assert (u_dut.err_count_r == count_r);
      assert (u_dut.err_status_r == status_r);
      assert (!capture_r || address_matches);
      assert (capture_r || !reset_seen_r || u_dut.err_addr_r == addr_before_r || $past(!i_rst_n));
    end
  end

  // Only legal kinds are reported
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      if (i_err[source].valid) assume (int'(i_err[source].kind) < ERR_KINDS);
    end
  end

endmodule
