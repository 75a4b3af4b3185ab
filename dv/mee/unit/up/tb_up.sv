// Upstream slave testbench at both ends of the read tracker range

module tb_up;

  logic done_small;
  logic done_large;
  int   errors_small;
  int   errors_large;

  tb_up_env #(
    .READ_TRACKERS(32),
    .NAME("small")
  ) u_small (
    .o_done  (done_small),
    .o_errors(errors_small)
  );

  tb_up_env #(
    .READ_TRACKERS(96),
    .NAME("large")
  ) u_large (
    .o_done  (done_large),
    .o_errors(errors_large)
  );

  initial begin
    wait (done_small && done_large);
    if (errors_small + errors_large == 0) begin
      $display("PASS");
    end else begin
      $display("ERROR: %0d errors", errors_small + errors_large);
    end
    $finish;
  end

endmodule
