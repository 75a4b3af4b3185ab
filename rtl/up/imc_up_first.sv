// Lowest set bit of a vector

module imc_up_first #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic [N-1:0] i_vector,
  output logic o_any,
  output logic [N-1:0] o_onehot,
  output logic [IDX_W-1:0] o_idx
);

  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned SPAN = 1 << LEVELS;

  // Any bit set in each aligned block, one row per block size
  logic [SPAN-1:0] block_any[LEVELS+1];

  // Build the block flags as a balanced OR tree
  always_comb begin
    block_any[0] = SPAN'(i_vector);
    for (int level = 1; level <= LEVELS; level++) begin
      block_any[level] = '0;
      for (int block = 0; block < (SPAN >> level); block++) begin
        block_any[level][block] = block_any[level-1][2*block] | block_any[level-1][2*block+1];
      end
    end
  end

  // Keep a bit when every lower sibling block on its way to the root is empty. The search is
  // written as a tree so that synthesis keeps it log-deep rather than a chain along the vector.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_onehot[i] = i_vector[i];
      for (int level = 0; level < LEVELS; level++) begin
        if (((i >> level) & 1) == 1) begin
          o_onehot[i] = o_onehot[i] & !block_any[level][(i>>level)-1];
        end
      end
    end
  end

  assign o_any = block_any[LEVELS][0];

  // Encode with OR trees
  always_comb begin
    o_idx = '0;
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      for (int i = 0; i < N; i++) begin
        if (((i >> bit_index) & 1) == 1) o_idx[bit_index] = o_idx[bit_index] | o_onehot[i];
      end
    end
  end

endmodule
