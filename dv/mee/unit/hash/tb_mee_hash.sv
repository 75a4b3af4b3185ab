// Tag units testbench under the runner's top name

module tb_mee_hash;
  tb_hash u_tb ();
endmodule
