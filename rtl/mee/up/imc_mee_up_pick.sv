// Round-robin request picker

module imc_mee_up_pick #(
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [WIDTH-1:0] i_req,
  input logic i_take,
  output logic o_valid,
  output logic [INDEX_W-1:0] o_index
);

  logic [INDEX_W-1:0] next_r;
  logic [WIDTH-1:0] upper;
  logic upper_any;
  logic [INDEX_W-1:0] upper_index;
  logic [INDEX_W-1:0] lower_index;
  logic lower_any;
  logic held_r;
  logic [INDEX_W-1:0] held_index_r;
  logic held_live;
  logic [(1 << INDEX_W)-1:0] req_padded;

  // Prefer requests at or above the pointer
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      upper[i] = i_req[i] && (INDEX_W'(i) >= next_r);
    end
  end

  imc_mee_up_first #(
    .WIDTH(WIDTH)
  ) u_upper (
    .i_bits (upper),
    .o_any  (upper_any),
    .o_index(upper_index)
  );

  imc_mee_up_first #(
    .WIDTH(WIDTH)
  ) u_lower (
    .i_bits (i_req),
    .o_any  (lower_any),
    .o_index(lower_index)
  );

  // Keep offering a stalled choice while it still requests, so the channel holds steady
  assign req_padded = (1 << INDEX_W)'(i_req);
  assign held_live = held_r && req_padded[held_index_r];
  assign o_valid = lower_any;
  assign o_index = held_live ? held_index_r : (upper_any ? upper_index : lower_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
      held_r <= 1'b0;
      held_index_r <= '0;
    end else begin
      held_r <= o_valid && !i_take;
      held_index_r <= o_index;
      if (o_valid && i_take) begin
        next_r <= (o_index == INDEX_W'(WIDTH - 1)) ? '0 : o_index + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("pick taken with no request");
  a_pick_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> req_padded[o_index])
  else $error("picked index does not request");
`endif

endmodule
