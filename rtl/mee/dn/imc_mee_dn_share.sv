// Re-encryption share of one channel

module imc_mee_dn_share (
  input logic i_clk,
  input logic i_rst_n,
  input logic [2:0] i_share,
  input logic i_fg_valid,
  input logic i_fg_take,
  input logic i_rk_take,
  output logic o_rk_first
);

  localparam int unsigned WINDOW = 8;
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned USED_W = SLOT_W + 1;

  logic [SLOT_W-1:0] slot_r;
  logic [USED_W-1:0] rk_used_r;
  logic take;

  assign take = i_fg_take || i_rk_take;

  // Re-encryption wins a contended grant while its share of this window lasts
  assign o_rk_first = rk_used_r < USED_W'(i_share);

  // Count the grants of the window and the re-encryption grants taken over waiting foreground
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      rk_used_r <= '0;
    end else if (take) begin
      slot_r <= slot_r + 1'b1;
      if (slot_r == SLOT_W'(WINDOW - 1)) begin
        rk_used_r <= '0;
      end else if (i_rk_take && i_fg_valid) begin
        rk_used_r <= rk_used_r + 1'b1;
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_take: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fg_take && i_rk_take))
    else $error("foreground and re-encryption granted together");
  a_share_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rk_take && i_fg_valid |-> rk_used_r < USED_W'(i_share))
    else $error("re-encryption took more than its share over waiting foreground");
`endif
  // verilog_format: on

endmodule
