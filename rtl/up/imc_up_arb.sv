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

  logic [IDX_W-1:0] last_r;
  logic [N-1:0] above;
  logic masked_any;
  logic [N-1:0] masked_onehot;
  logic [IDX_W-1:0] masked_idx;
  logic all_any;
  logic [N-1:0] all_onehot;
  logic [IDX_W-1:0] all_idx;

  // Decode the requests above the last grant from its index, so no search feeds the
  // priority register
  always_comb begin
    for (int i = 0; i < N; i++) begin
      above[i] = (IDX_W'(i) > last_r);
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

  assign o_any   = all_any;
  assign o_grant = masked_any ? masked_onehot : all_onehot;
  assign o_idx   = masked_any ? masked_idx : all_idx;

  // Move the priority past the grant; the reset value puts every request above it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '1;
    end else if (i_advance && o_any) begin
      last_r <= o_idx;
    end
  end

endmodule
