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

  // The vector is searched in groups: the first group with a bit set, and the first bit of
  // every group side by side. Synthesis keeps this two levels deep, where a search along the
  // whole vector ends up as a chain.
  localparam int unsigned MEMBER_W = (IDX_W > 2) ? 2 : IDX_W;
  localparam int unsigned MEMBERS = 1 << MEMBER_W;
  localparam int unsigned GROUPS = (N + MEMBERS - 1) / MEMBERS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [GROUPS*MEMBERS-1:0] vector;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_first;
  logic [GROUPS-1:0][MEMBERS-1:0] member_first;
  logic [GROUP_W-1:0] group_idx;
  logic [MEMBER_W-1:0] member_idx;

  assign vector = (GROUPS * MEMBERS)'(i_vector);

  // Find the first bit of each group and whether the group has any
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |vector[group*MEMBERS+:MEMBERS];
      for (int member = 0; member < MEMBERS; member++) begin
        member_first[group][member] = vector[group*MEMBERS+member];
        for (int lower = 0; lower < member; lower++) begin
          member_first[group][member] = member_first[group][member] & !vector[group*MEMBERS+lower];
        end
      end
    end
  end

  // Find the first group with a bit set
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_first[group] = group_any[group];
      for (int lower = 0; lower < group; lower++) begin
        group_first[group] = group_first[group] & !group_any[lower];
      end
    end
  end

  // Keep the first bit of the first group
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_onehot[i] = group_first[i/MEMBERS] & member_first[i/MEMBERS][i%MEMBERS];
    end
  end

  assign o_any = |group_any;

  // Encode the group and the member apart
  always_comb begin
    group_idx  = '0;
    member_idx = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_first[group]) group_idx = group_idx | GROUP_W'(group);
      for (int member = 0; member < MEMBERS; member++) begin
        if (group_first[group] && member_first[group][member]) begin
          member_idx = member_idx | MEMBER_W'(member);
        end
      end
    end
  end

  assign o_idx = IDX_W'({group_idx, member_idx});

endmodule
