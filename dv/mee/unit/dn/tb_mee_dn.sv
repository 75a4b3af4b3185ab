// Downstream master testbench under the runner's top name

module tb_mee_dn;
  tb_dn u_tb ();
endmodule
