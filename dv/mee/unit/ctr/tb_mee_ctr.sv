// Counter cache testbench under the runner's top name

module tb_mee_ctr;
  tb_ctr u_tb ();
endmodule
