// Base-line cache testbench

module tb_base;

  logic small_done;
  int   small_errors;
  logic large_done;
  int   large_errors;

  // The smallest and the largest cache and page space of the specification's ranges
  tb_base_body #(
    .BASE_ENTRIES(16),
    .PAGE_BITS(12)
  ) u_small (
    .o_done  (small_done),
    .o_errors(small_errors)
  );

  tb_base_body #(
    .BASE_ENTRIES(64),
    .PAGE_BITS(28)
  ) u_large (
    .o_done  (large_done),
    .o_errors(large_errors)
  );

  // Report once both sizes have run
  initial begin
    wait (small_done === 1'b1 && large_done === 1'b1);
    $display("16 entries: %0d mismatches, 64 entries: %0d mismatches", small_errors, large_errors);
    if ((small_errors == 0) && (large_errors == 0)) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d mismatches", small_errors + large_errors);
    end
    $finish;
  end

endmodule
