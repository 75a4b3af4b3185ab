// Carry-select adder

module imc_comp_adder #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned BLOCK = 8
) (
  input  logic [WIDTH-1:0] i_a,
  input  logic [WIDTH-1:0] i_b,
  input  logic             i_carry,
  output logic [WIDTH-1:0] o_sum,
  output logic             o_carry
);

  localparam int unsigned BLOCKS = WIDTH / BLOCK;

  logic [BLOCKS:0] carry;

  assign carry[0] = i_carry;

  // Add each block for both carries in, then pick by the carry from below
  // Write the blocks out to keep every carry chain short, because synthesis
  // left to itself built 64-bit ripple chains here inside the top.
  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    logic [BLOCK-1:0] a;
    logic [BLOCK-1:0] b;
    logic [  BLOCK:0] sum_without;
    logic [  BLOCK:0] sum_with;

    assign a = i_a[block*BLOCK+:BLOCK];
    assign b = i_b[block*BLOCK+:BLOCK];
    assign sum_without = {1'b0, a} + {1'b0, b};
    assign sum_with = {1'b0, a} + {1'b0, b} + (BLOCK + 1)'(1);
    assign o_sum[block*BLOCK+:BLOCK] = carry[block] ? sum_with[BLOCK-1:0] : sum_without[BLOCK-1:0];
    assign carry[block+1] = carry[block] ? sum_with[BLOCK] : sum_without[BLOCK];
  end

  assign o_carry = carry[BLOCKS];

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    a_whole_blocks: assert (WIDTH % BLOCK == 0)
      else $fatal(1, "width %0d is not a whole number of %0d-bit blocks", WIDTH, BLOCK);
  end
`endif
  // verilog_format: on

endmodule
