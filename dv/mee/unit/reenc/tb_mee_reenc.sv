// Page re-encryption testbench under the runner's top name

module tb_mee_reenc;
  tb_reenc u_tb ();
endmodule
