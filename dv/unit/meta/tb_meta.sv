// Metadata cache testbench

module tb_meta;

  localparam int unsigned WATCHDOG_TIME = 1000000;

  logic small_done;
  int   small_errors;
  logic large_done;
  int   large_errors;

  // The smallest and the largest cache of the specification's range
  tb_meta_body #(
    .META_ENTRIES(128)
  ) u_small (
    .o_done  (small_done),
    .o_errors(small_errors)
  );

  // The large cache also takes a table base whose address sum carries across its halves
  tb_meta_body #(
    .META_ENTRIES(1024),
    .META_BASE(40'h12_347F_FF80)
  ) u_large (
    .o_done  (large_done),
    .o_errors(large_errors)
  );

  // Report once both sizes have run
  initial begin
    wait (small_done === 1'b1 && large_done === 1'b1);
    $display("128 entries: %0d mismatches, 1024 entries: %0d mismatches", small_errors,
             large_errors);
    if ((small_errors == 0) && (large_errors == 0)) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d mismatches", small_errors + large_errors);
    end
    $finish;
  end

  // Fail a run that does not end
  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_TIME / 2);
  end

endmodule
