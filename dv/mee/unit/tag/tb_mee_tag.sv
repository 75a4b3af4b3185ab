// Tag cache testbench at both ends of TAG_ENTRIES and the default

module tb_mee_tag;

  localparam int unsigned BUILDS = 3;

  logic [BUILDS-1:0] done;
  int errors[BUILDS];

  tb_tag #(
    .ENTRIES(128),
    .NAME("128 entries")
  ) u_small (
    .o_done  (done[0]),
    .o_errors(errors[0])
  );

  tb_tag #(
    .ENTRIES(512),
    .NAME("512 entries")
  ) u_default (
    .o_done  (done[1]),
    .o_errors(errors[1])
  );

  tb_tag #(
    .ENTRIES(1024),
    .NAME("1024 entries")
  ) u_large (
    .o_done  (done[2]),
    .o_errors(errors[2])
  );

  // Report once every build has finished
  initial begin
    int total;
    wait (done == '1);
    total = errors[0] + errors[1] + errors[2];
    if (total != 0) $fatal(1, "%0d errors over the three builds", total);
    $display("PASS");
    $finish;
  end

endmodule
