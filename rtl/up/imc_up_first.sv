// Lowest set bit of a vector

module imc_up_first #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic [N-1:0] i_vector,
  output logic o_any,
  output logic [N-1:0] o_onehot,
  output logic [N-1:0] o_above,
  output logic [IDX_W-1:0] o_idx
);

  logic [N-1:0] below;

  // Mark every bit with a set bit at or below it, in log steps
  always_comb begin
    below = i_vector;
    for (int step = 1; step < N; step = step * 2) begin
      below = below | (below << step);
    end
  end

  // Keep the lowest set bit and encode it with OR trees
  assign o_onehot = i_vector & ~(below << 1);
  assign o_above = below << 1;
  assign o_any = |i_vector;

  always_comb begin
    o_idx = '0;
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      for (int i = 0; i < N; i++) begin
        if (((i >> bit_index) & 1) == 1) o_idx[bit_index] = o_idx[bit_index] | o_onehot[i];
      end
    end
  end

endmodule
