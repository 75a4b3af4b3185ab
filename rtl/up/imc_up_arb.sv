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

  logic [N-1:0] above_r;
  logic masked_any;
  logic [N-1:0] masked_onehot;
  logic [IDX_W-1:0] masked_idx;
  logic [N-1:0] plain_onehot;
  logic [IDX_W-1:0] plain_idx;
  logic [N-1:0] masked_above;
  logic [N-1:0] plain_above;

  // Prefer requests above the last grant
  imc_up_first #(
    .N(N)
  ) u_masked (
    .i_vector(i_req & above_r),
    .o_any(masked_any),
    .o_onehot(masked_onehot),
    .o_above(masked_above),
    .o_idx(masked_idx)
  );

  imc_up_first #(
    .N(N)
  ) u_plain (
    .i_vector(i_req),
    .o_any(o_any),
    .o_onehot(plain_onehot),
    .o_above(plain_above),
    .o_idx(plain_idx)
  );

  assign o_idx   = masked_any ? masked_idx : plain_idx;

  assign o_grant = masked_any ? masked_onehot : plain_onehot;

  // Move the priority past the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
    end else if (i_advance && o_any) begin
      above_r <= masked_any ? masked_above : plain_above;
    end
  end

endmodule
