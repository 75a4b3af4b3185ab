// Upstream slave testbench under the runner's top name

module tb_mee_up;
  tb_up u_tb ();
endmodule
