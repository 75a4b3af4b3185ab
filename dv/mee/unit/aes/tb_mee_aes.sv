// AES engine testbench under the runner's top name

module tb_mee_aes;
  tb_aes u_tb ();
endmodule
