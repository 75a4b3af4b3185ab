// Round-robin arbiter

module imc_up_arb #(
  parameter int unsigned N = 8,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [N-1:0] i_req,
  input logic i_advance,
  output logic o_any,
  output logic [IDX_W-1:0] o_idx,
  output logic [N-1:0] o_grant
);

  // The last grant is held as a group and a member within it
  localparam int unsigned MEMBER_W = (IDX_W > 1) ? IDX_W / 2 : 1;
  localparam int unsigned MEMBERS = 1 << MEMBER_W;
  localparam int unsigned GROUPS = (N + MEMBERS - 1) / MEMBERS;

  typedef struct packed {
    logic [GROUPS-1:0]  group_above;
    logic [GROUPS-1:0]  group_last;
    logic [MEMBERS-1:0] member_above;
  } mask_t;

  mask_t mask_r;
  mask_t mask_nxt;
  mask_t masked_mask;
  mask_t all_mask;
  logic [N-1:0] above;
  logic masked_any;
  logic [N-1:0] masked_onehot;
  logic [IDX_W-1:0] masked_idx;
  logic all_any;
  logic [N-1:0] all_onehot;
  logic [IDX_W-1:0] all_idx;

  // Decode an index into the groups above its own, its group and the members above it
  function automatic mask_t decode(logic [IDX_W-1:0] index);
    int unsigned group;
    int unsigned member;
    group  = int'(index) / MEMBERS;
    member = int'(index) % MEMBERS;
    for (int g = 0; g < GROUPS; g++) begin
      decode.group_above[g] = (g > group);
      decode.group_last[g]  = (g == group);
    end
    for (int m = 0; m < MEMBERS; m++) begin
      decode.member_above[m] = (m > member);
    end
  endfunction

  // Mark the requests above the last grant with one gate from the mask flops, so the search
  // does not start behind a compare on the last index
  always_comb begin
    for (int i = 0; i < N; i++) begin
      above[i] = mask_r.group_above[i/MEMBERS]
        || (mask_r.group_last[i/MEMBERS] && mask_r.member_above[i%MEMBERS]);
    end
  end

  // Search above the last grant and from the bottom side by side
  imc_up_first #(
    .N(N)
  ) u_masked (
    .i_vector(i_req & above),
    .o_any(masked_any),
    .o_onehot(masked_onehot),
    .o_idx(masked_idx)
  );

  imc_up_first #(
    .N(N)
  ) u_all (
    .i_vector(i_req),
    .o_any(all_any),
    .o_onehot(all_onehot),
    .o_idx(all_idx)
  );

  assign o_any = all_any;
  assign o_grant = masked_any ? masked_onehot : all_onehot;
  assign o_idx = masked_any ? masked_idx : all_idx;

  // Decode both indices before the select, so the small compares run beside it
  assign masked_mask = decode(masked_idx);
  assign all_mask = decode(all_idx);
  assign mask_nxt = masked_any ? masked_mask : all_mask;

  // Move the priority past the grant; the empty reset mask starts the search from the bottom
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_advance && o_any) begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  a_group_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mask_r.group_last))
  else $error("round-robin mask holds more than one last group");
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_grant
  ) && (o_any == (o_grant != '0)))
  else $error("round-robin grant is not one request");
`endif

endmodule
