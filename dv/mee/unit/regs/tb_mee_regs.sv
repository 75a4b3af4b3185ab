// Register testbench under the runner's top name

module tb_mee_regs;
  tb_regs u_tb ();
endmodule
