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
  logic [SHARE_W-1:0] mig_used;
  logic [SHARE_W-1:0] share;
  logic take_r;
  logic mig_over_fg_r;

  // Clamp the share to the window
  assign share = (i_mig_share > SHARE_W'(WINDOW)) ? SHARE_W'(WINDOW) : i_mig_share;

  // Register the grants and count them a cycle later, because they come late from the
  // write port's ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
      mig_over_fg_r <= 1'b0;
    end else begin
      take_r <= i_fg_take || i_mig_take;
      mig_over_fg_r <= i_mig_take && i_fg_valid;
    end
  end

  // Count grants of the window and the migration grants taken over waiting foreground
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      mig_used_r <= '0;
    end else if (take_r) begin
      slot_r <= slot_r + 1'b1;
      if (slot_r == SLOT_W'(WINDOW - 1)) begin
        mig_used_r <= '0;
      end else if (mig_over_fg_r) begin
        mig_used_r <= mig_used_r + 1'b1;
      end
    end
  end

  // Add the grant still being counted
  always_comb begin
    mig_used = mig_used_r;
    if (take_r && (slot_r == SLOT_W'(WINDOW - 1))) mig_used = '0;
    else if (take_r && mig_over_fg_r) mig_used = mig_used_r + 1'b1;
  end

  // Migration wins a contended grant while its share of this window lasts
  assign o_mig_first = (mig_used < share);

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_take: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fg_take && i_mig_take))
    else $error("foreground and migration granted together");
  a_share_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mig_take && i_fg_valid |-> mig_used < share)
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

  // The rest of one window and the share of the next is the longest wait. The edge at which
  // the share changes is left out, because the count still holds grants of the old share there.
  a_fg_wait_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    share < SHARE_W'(WINDOW) && share == wait_share_r |-> fg_wait_grants_r <= 5'(2 * share))
    else $error("foreground waited through %0d migration grants with share %0d",
                $sampled(fg_wait_grants_r), $sampled(share));
`endif
  // verilog_format: on

endmodule
