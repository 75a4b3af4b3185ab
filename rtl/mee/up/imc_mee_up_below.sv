// Any set bit below each position, in three short levels

module imc_mee_up_below #(
  parameter int unsigned WIDTH = 8
) (
  input  logic [WIDTH-1:0] i_bits,
  output logic [WIDTH-1:0] o_below
);

  // Blocks of eight bits, and groups of eight blocks. Each level ORs at most eight terms,
  // so a chain that synthesis builds from them stays short.
  localparam int unsigned SPAN = 8;
  localparam int unsigned BLOCKS = (WIDTH + SPAN - 1) / SPAN;
  localparam int unsigned GROUPS = (BLOCKS + SPAN - 1) / SPAN;

  logic [BLOCKS*SPAN-1:0] bits;
  logic [GROUPS*SPAN-1:0] block_any;
  logic [GROUPS-1:0] group_any;

  assign bits = (BLOCKS * SPAN)'(i_bits);

  // Reduce the blocks and the groups
  always_comb begin
    block_any = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      block_any[b] = |bits[b*SPAN+:SPAN];
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |block_any[g*SPAN+:SPAN];
    end
  end

  // Combine the bits below in the block, the blocks below in the group and the groups below
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic in_block;
      logic in_group;
      logic in_lower_groups;
      in_block = 1'b0;
      in_group = 1'b0;
      in_lower_groups = 1'b0;
      for (int k = (i / SPAN) * SPAN; k < i; k++) begin
        in_block = in_block | bits[k];
      end
      for (int b = (i / (SPAN * SPAN)) * SPAN; b < i / SPAN; b++) begin
        in_group = in_group | block_any[b];
      end
      for (int g = 0; g < i / (SPAN * SPAN); g++) begin
        in_lower_groups = in_lower_groups | group_any[g];
      end
      o_below[i] = in_block || in_group || in_lower_groups;
    end
  end

endmodule
