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
  logic [2*N-1:0] search;
  logic [2*N-1:0] below;
  logic [2*N-1:0] first;
  logic [2*N-1:0] past;
  logic masked_any;

  // Search the requests above the last grant, then all of them, as one vector. The lower
  // half wins when it has a request, so the grant needs no select between two searches.
  assign search = {i_req, i_req & above_r};

  always_comb begin
    below = search;
    for (int step = 1; step < 2 * N; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign first = search & ~(below << 1);
  assign past = below << 1;
  assign masked_any = below[N-1];

  // Fold the halves into one grant and encode it with OR trees
  assign o_grant = first[N-1:0] | first[2*N-1:N];
  assign o_any = |i_req;

  always_comb begin
    o_idx = '0;
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      for (int i = 0; i < N; i++) begin
        if (((i >> bit_index) & 1) == 1) o_idx[bit_index] = o_idx[bit_index] | o_grant[i];
      end
    end
  end

  // Move the priority past the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
    end else if (i_advance && o_any) begin
      above_r <= masked_any ? past[N-1:0] : past[2*N-1:N];
    end
  end

endmodule
