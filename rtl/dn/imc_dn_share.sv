// Migration share of one channel

module imc_dn_share (
  input logic i_clk,
  input logic i_rst_n,
  input logic [3:0] i_mig_share,
  input logic i_fg_valid,
  input logic i_fg_take,
  input logic i_mig_take,
  output logic o_mig_first
);

  localparam int unsigned WINDOW = 8;
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned SHARE_W = 4;

  logic [SLOT_W-1:0] slot_r;
  logic [SHARE_W-1:0] mig_used_r;
  logic [SHARE_W-1:0] share;
  logic take;

  // Clamp the share to the window
  assign share = (i_mig_share > SHARE_W'(WINDOW)) ? SHARE_W'(WINDOW) : i_mig_share;
  assign take = i_fg_take || i_mig_take;

  // Migration wins a contended grant while its share of this window lasts
  assign o_mig_first = (mig_used_r < share);

  // Count grants of the window and the migration grants taken over waiting foreground
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      mig_used_r <= '0;
    end else if (take) begin
      slot_r <= slot_r + 1'b1;
      if (slot_r == SLOT_W'(WINDOW - 1)) begin
        mig_used_r <= '0;
      end else if (i_mig_take && i_fg_valid) begin
        mig_used_r <= mig_used_r + 1'b1;
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_take: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fg_take && i_mig_take))
    else $error("foreground and migration granted together");
  a_share_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mig_take && i_fg_valid |-> mig_used_r < share)
    else $error("migration took more than its share");

  // Migration grants while one foreground request waits, from the last change of the share
  logic [4:0] fg_wait_grants_r;
  logic [SHARE_W-1:0] wait_share_r;

  always_ff @(posedge i_clk) begin
    wait_share_r <= share;
    if (!i_rst_n || !i_fg_valid || i_fg_take || share != wait_share_r) begin
      fg_wait_grants_r <= '0;
    end else if (i_mig_take && fg_wait_grants_r != '1) begin
      fg_wait_grants_r <= fg_wait_grants_r + 1'b1;
    end
  end

  // The rest of one window and the share of the next is the longest wait
  a_fg_wait_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    share < SHARE_W'(WINDOW) |-> fg_wait_grants_r <= 5'(2 * share))
    else $error("foreground waited through %0d migration grants with share %0d",
                fg_wait_grants_r, share);
`endif
  // verilog_format: on

endmodule
