// Engine reset from unknown state, gate level

module tb_gate_mee_reset;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned WATCH_CYCLES = 64;
  localparam int unsigned RESETS = 2;

  logic clk;
  logic rst_n;
  logic [12:0] control;
  int unsigned failures;

  // Control outputs of the engine. RLAST is left out, because it is qualified by RVALID as
  // the payload is.
  logic up_awready;
  logic up_wready;
  logic up_bvalid;
  logic up_arready;
  logic up_rvalid;
  logic dn_awvalid;
  logic dn_wvalid;
  logic dn_bready;
  logic dn_arvalid;
  logic dn_rready;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Leave every input idle and every data input unknown
  imc_mee_top u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_up_awid('x),
    .i_up_awaddr('x),
    .i_up_awlen('x),
    .i_up_awsize('x),
    .i_up_awburst('x),
    .i_up_awlock('x),
    .i_up_awcache('x),
    .i_up_awprot('x),
    .i_up_awqos('x),
    .i_up_awvalid(1'b0),
    .o_up_awready(up_awready),
    .i_up_wdata('x),
    .i_up_wstrb('x),
    .i_up_wlast('x),
    .i_up_wvalid(1'b0),
    .o_up_wready(up_wready),
    .o_up_bid(),
    .o_up_bresp(),
    .o_up_bvalid(up_bvalid),
    .i_up_bready(1'b1),
    .i_up_arid('x),
    .i_up_araddr('x),
    .i_up_arlen('x),
    .i_up_arsize('x),
    .i_up_arburst('x),
    .i_up_arlock('x),
    .i_up_arcache('x),
    .i_up_arprot('x),
    .i_up_arqos('x),
    .i_up_arvalid(1'b0),
    .o_up_arready(up_arready),
    .o_up_rid(),
    .o_up_rdata(),
    .o_up_rresp(),
    .o_up_rlast(),
    .o_up_rvalid(up_rvalid),
    .i_up_rready(1'b1),
    .o_dn_awid(),
    .o_dn_awaddr(),
    .o_dn_awlen(),
    .o_dn_awsize(),
    .o_dn_awburst(),
    .o_dn_awlock(),
    .o_dn_awcache(),
    .o_dn_awprot(),
    .o_dn_awqos(),
    .o_dn_awvalid(dn_awvalid),
    .i_dn_awready(1'b1),
    .o_dn_wdata(),
    .o_dn_wstrb(),
    .o_dn_wlast(),
    .o_dn_wvalid(dn_wvalid),
    .i_dn_wready(1'b1),
    .i_dn_bid('x),
    .i_dn_bresp('x),
    .i_dn_bvalid(1'b0),
    .o_dn_bready(dn_bready),
    .o_dn_arid(),
    .o_dn_araddr(),
    .o_dn_arlen(),
    .o_dn_arsize(),
    .o_dn_arburst(),
    .o_dn_arlock(),
    .o_dn_arcache(),
    .o_dn_arprot(),
    .o_dn_arqos(),
    .o_dn_arvalid(dn_arvalid),
    .i_dn_arready(1'b1),
    .i_dn_rid('x),
    .i_dn_rdata('x),
    .i_dn_rresp('x),
    .i_dn_rlast('x),
    .i_dn_rvalid(1'b0),
    .o_dn_rready(dn_rready),
    .i_apb_psel(1'b0),
    .i_apb_penable(1'b0),
    .i_apb_pwrite('x),
    .i_apb_paddr('x),
    .i_apb_pwdata('x),
    .i_apb_pstrb('x),
    .i_apb_pprot('x),
    .o_apb_prdata(),
    .o_apb_pready(apb_pready),
    .o_apb_pslverr(apb_pslverr),
    .o_irq(irq)
  );

  assign control = {
    up_awready,
    up_wready,
    up_bvalid,
    up_arready,
    up_rvalid,
    dn_awvalid,
    dn_wvalid,
    dn_bready,
    dn_arvalid,
    dn_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Check the control outputs in the last reset cycle and after each reset
  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      failures++;
      $error("%s cycle %0d: control outputs unknown (%b)", phase, cycle, control);
    end
  endtask

  initial begin
    failures = 0;
    rst_n = 1'b0;
    for (int unsigned reset = 0; reset < RESETS; reset++) begin
      $display("gate reset %0d: holding reset for %0d cycles", reset, RESET_CYCLES);
      rst_n = 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      #0.5 check_known("in reset", RESET_CYCLES);
      @(negedge clk) rst_n = 1'b1;
      for (int unsigned cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
        @(negedge clk);
        check_known("after reset", cycle);
      end
    end
    if (failures == 0) $display("PASS");
    else $error("FAIL: %0d checks saw unknown control outputs", failures);
    $finish;
  end

endmodule
