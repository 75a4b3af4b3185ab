// Counter cache testbench

module tb_ctr;

  logic clk;
  logic [2:0] start;
  logic [2:0] finished;
  int errors[3];

  initial clk = 1'b0;
  always #1 clk = !clk;

  tb_ctr_env #(
    .ENTRIES(256),
    .NAME("default")
  ) u_default (
    .clk(clk),
    .start(start[0]),
    .finished(finished[0]),
    .error_count(errors[0])
  );

  tb_ctr_env #(
    .ENTRIES(64),
    .NAME("small")
  ) u_small (
    .clk(clk),
    .start(start[1]),
    .finished(finished[1]),
    .error_count(errors[1])
  );

  tb_ctr_env #(
    .ENTRIES(512),
    .NAME("large")
  ) u_large (
    .clk(clk),
    .start(start[2]),
    .finished(finished[2]),
    .error_count(errors[2])
  );

  // Run the three builds one after another
  initial begin
    int total;
    start = '0;
    for (int build = 0; build < 3; build++) begin
      start[build] = 1'b1;
      wait (finished[build]);
    end
    total = errors[0] + errors[1] + errors[2];
    if (total != 0) $fatal(1, "%0d errors", total);
    $display("PASS");
    $finish;
  end

endmodule
