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
  output logic [IDX_W-1:0] o_idx
);

  logic [N-1:0] above_r;
  logic [N-1:0] masked;

  // Find the lowest set bit
  function automatic logic [IDX_W-1:0] first_set(logic [N-1:0] vector);
    first_set = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (vector[i]) first_set = IDX_W'(i);
    end
  endfunction

  // Prefer requests above the last grant
  assign masked = i_req & above_r;
  assign o_any  = |i_req;
  assign o_idx  = (|masked) ? first_set(masked) : first_set(i_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
    end else if (i_advance && o_any) begin
      for (int i = 0; i < N; i++) above_r[i] <= (i > int'(o_idx));
    end
  end

endmodule
