// Re-encryption engine testbench under the runner's top name

module tb_mee_rekey;
  tb_rekey u_tb ();
endmodule
