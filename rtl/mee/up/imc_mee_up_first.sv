// Lowest set bit in log depth

module imc_mee_up_first #(
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
  input logic [WIDTH-1:0] i_bits,
  output logic o_any,
  output logic [INDEX_W-1:0] o_index
);

  logic [WIDTH-1:0] below;
  logic [WIDTH-1:0] onehot;

  // Prefix OR of the bits under each position, one doubling span per level
  always_comb begin
    below = i_bits << 1;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      below = below | (below << span);
    end
  end

  assign onehot = i_bits & ~below;
  assign o_any  = |i_bits;

  // Encode the one-hot result with an OR per index bit
  always_comb begin
    for (int b = 0; b < INDEX_W; b++) begin
      logic bit_any;
      bit_any = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (((i >> b) & 1) != 0) bit_any = bit_any | onehot[i];
      end
      o_index[b] = bit_any;
    end
  end

`ifndef SYNTHESIS
  a_first_set :
  assert final (!o_any || (i_bits[o_index] && ((i_bits & ((WIDTH'(1) << o_index) - 1'b1)) == '0)))
  else $error("first set bit wrong");
`endif

endmodule
