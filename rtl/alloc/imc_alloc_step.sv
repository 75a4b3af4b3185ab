// Chunk count step

module imc_alloc_step #(
  parameter  int unsigned WIDTH  = 29,
  parameter  int unsigned STEP_W = 8,
  localparam int unsigned HIGH_W = WIDTH - STEP_W
) (
  input  logic [ WIDTH-1:0] i_count,
  input  logic [HIGH_W-1:0] i_high_up,
  input  logic [HIGH_W-1:0] i_high_down,
  input  logic [STEP_W-1:0] i_step,
  output logic [ WIDTH-1:0] o_count,
  output logic [HIGH_W-1:0] o_high_up,
  output logic [HIGH_W-1:0] o_high_down
);

  // The step arrives late in the cycle, so it is added to the low bits alone.
  // Its carry then only selects among registers that hold the high bits one up
  // and one down, and those copies step on with adders that start at flops.
  logic [HIGH_W-1:0] high;
  logic [STEP_W+1:0] low_sum;
  logic [HIGH_W-1:0] up_next;
  logic [HIGH_W-1:0] down_next;

  assign high = i_count[WIDTH-1:STEP_W];
  assign low_sum = {2'b00, i_count[STEP_W-1:0]} + {{2{i_step[STEP_W-1]}}, i_step};
  assign up_next = i_high_up + 1'b1;
  assign down_next = i_high_down - 1'b1;

  always_comb begin
    unique case (low_sum[STEP_W+1:STEP_W])
      2'b01: begin
        o_count = {i_high_up, low_sum[STEP_W-1:0]};
        o_high_up = up_next;
        o_high_down = high;
      end
      2'b11: begin
        o_count = {i_high_down, low_sum[STEP_W-1:0]};
        o_high_up = high;
        o_high_down = down_next;
      end
      default: begin
        o_count = {high, low_sum[STEP_W-1:0]};
        o_high_up = i_high_up;
        o_high_down = i_high_down;
      end
    endcase
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > STEP_W)
    else $fatal(1, "count must be wider than its step");
  end
`endif

endmodule
