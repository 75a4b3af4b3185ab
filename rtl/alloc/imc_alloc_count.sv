// Free count and claims

module imc_alloc_count
  import imc_pkg::*;
#(
  parameter  int unsigned FREE_W      = CHUNK_W + 2,
  parameter  int unsigned CLAIMED_W   = 8,
  parameter  int unsigned ENTRY_CNT_W = 5,
  parameter  int unsigned LOSS_W      = 7,
  localparam int unsigned DELTA_W     = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [31:0] i_reserve,
  input logic i_flush_idle,

  // Claims from page operations
  input logic i_claim_valid,
  input logic [COUNT_W-1:0] i_claim_count,
  input logic [COUNT_W-1:0] i_claim_present,
  input logic i_claim_full,
  output logic o_claim_gnt,
  input logic i_release_valid,
  input logic [COUNT_W-1:0] i_release_count,

  // Chunks entering and leaving the free count
  input logic i_free_accept,
  input logic i_fg_pop,
  input logic i_take_pop,
  input logic i_read_loss,
  input logic [ENTRY_CNT_W-1:0] i_read_count,
  input logic [ENTRY_CNT_W-1:0] i_failed_count,
  input logic [LOSS_W-1:0] i_lost,
  input logic i_loss_busy,

  output logic o_above_reserve,
  output logic o_fg_allowed,
  output logic [FREE_W-1:0] o_avail,
  output logic [31:0] o_free_count,
  output logic [CLAIMED_W-1:0] o_claimed
);

  localparam int unsigned RESERVE_LOW_W = COUNT_W + 2;

  logic [FREE_W-1:0] avail_r;
  logic [FREE_W-1:0] avail_nxt;
  logic [FREE_W-DELTA_W-1:0] avail_up_r;
  logic [FREE_W-DELTA_W-1:0] avail_down_r;
  logic [FREE_W-DELTA_W-1:0] avail_up_nxt;
  logic [FREE_W-DELTA_W-1:0] avail_down_nxt;
  logic avail_short;
  logic [32:0] avail_wide;
  logic [CLAIMED_W-1:0] claimed_r;
  (* keep *) logic [DELTA_W-1:0] avail_delta;
  (* keep *) logic [DELTA_W-1:0] avail_delta_less;
  logic [CLAIMED_W-1:0] claimed_delta;
  logic [32-RESERVE_LOW_W:0] reserve_up_r;
  logic [32-RESERVE_LOW_W:0] reserve_down_r;
  logic [32:0] reserve_plus_r;
  logic claim_seen_r;
  logic [32:0] claim_need;
  logic [32:0] claim_need_r;
  logic claim_enough;
  logic claim_gnt;
  logic fg_taken_r;
  logic claim_taken_r;
  logic loss_taken_r;
  logic [DELTA_W-1:0] step_r;
  logic [FREE_W-1:0] free_exact;
  logic [31:0] free_count_r;

  // Every change reaches the free count a cycle later, so that its compares
  // start at flops. A late free or release only delays a grant. Takes and grants
  // must not see a count that is too high, so a grant or a loss blocks the next
  // cycle's takes and claims, and after a foreground take the compares ask for
  // one chunk more.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fg_taken_r <= 1'b0;
      claim_taken_r <= 1'b0;
      loss_taken_r <= 1'b0;
      step_r <= '0;
    end else begin
      fg_taken_r <= i_fg_pop;
      claim_taken_r <= claim_gnt;
      loss_taken_r <= i_read_loss || (i_failed_count != '0) || (i_lost != '0);
      step_r <= i_fg_pop ? avail_delta_less : avail_delta;
    end
  end

  // Ring losses after a claim can take the free count below zero, so its top bit
  // marks a shortfall that only frees and additions can make up
  assign avail_short = avail_r[FREE_W-1];
  assign avail_wide = 33'(avail_r[FREE_W-2:0]);
  assign o_above_reserve = !avail_short && (fg_taken_r ? (avail_wide > reserve_plus_r)
                                                   : (avail_wide > {1'b0, i_reserve}));
  assign o_fg_allowed = o_above_reserve && !claim_taken_r && !loss_taken_r && !i_loss_busy;

  // Hold the claim threshold a cycle to keep the compare off the count adder. The
  // reserve moves by the small signed difference of count and present, so only its
  // low bits are added, and the high bits pick a copy held one up or one down.
  always_comb begin
    logic [COUNT_W:0] change;
    logic [RESERVE_LOW_W+1:0] low_sum;
    logic [32-RESERVE_LOW_W:0] high;
    change = {1'b0, i_claim_count} - {1'b0, i_claim_present};
    low_sum = {2'b00, i_reserve[RESERVE_LOW_W-1:0]}
              + {{(RESERVE_LOW_W + 1 - COUNT_W) {change[COUNT_W]}}, change};
    unique case (low_sum[RESERVE_LOW_W+1:RESERVE_LOW_W])
      2'b01:   high = reserve_up_r;
      2'b11:   high = reserve_down_r;
      default: high = {1'b0, i_reserve[31:RESERVE_LOW_W]};
    endcase
    if (i_claim_full || (i_reserve < 32'(i_claim_present))) begin
      claim_need = 33'(i_claim_count);
    end else begin
      claim_need = {high, low_sum[RESERVE_LOW_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_up_r   <= '0;
      reserve_down_r <= '0;
      reserve_plus_r <= '0;
    end else begin
      reserve_up_r   <= {1'b0, i_reserve[31:RESERVE_LOW_W]} + 1'b1;
      reserve_down_r <= {1'b0, i_reserve[31:RESERVE_LOW_W]} - 1'b1;
      reserve_plus_r <= {1'b0, i_reserve} + 1'b1;
    end
  end

  // Grant nothing while ring losses are still being taken off the count
  assign claim_enough = fg_taken_r ? (avail_wide > claim_need_r) : (avail_wide >= claim_need_r);
  assign claim_gnt = i_claim_valid && claim_seen_r && i_flush_idle && !avail_short && !i_loss_busy
                     && !loss_taken_r && claim_enough;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_seen_r <= 1'b0;
      claim_need_r <= '0;
    end else begin
      claim_seen_r <= i_claim_valid && !claim_gnt;
      claim_need_r <= claim_need;
    end
  end

  assign o_claim_gnt = claim_gnt;

  // Count changes of this cycle. The foreground take comes late from the metadata cache,
  // so the step is formed without it and with it, and the take picks one. Both are kept
  // nets, so synthesis does not fold the take back into the sum.
  always_comb begin
    avail_delta   = DELTA_W'(i_free_accept);
    claimed_delta = -CLAIMED_W'(i_take_pop);
    if (claim_gnt) begin
      avail_delta   = avail_delta - DELTA_W'(i_claim_count);
      claimed_delta = claimed_delta + CLAIMED_W'(i_claim_count);
    end
    if (i_release_valid) begin
      avail_delta   = avail_delta + DELTA_W'(i_release_count);
      claimed_delta = claimed_delta - CLAIMED_W'(i_release_count);
    end
    if (i_read_loss) avail_delta = avail_delta - DELTA_W'(i_read_count);
    avail_delta = avail_delta - DELTA_W'(i_failed_count) - DELTA_W'(i_lost);
    avail_delta_less = avail_delta - DELTA_W'(1);
  end

  imc_alloc_step #(
    .WIDTH (FREE_W),
    .STEP_W(DELTA_W)
  ) u_avail_step (
    .i_count(avail_r),
    .i_high_up(avail_up_r),
    .i_high_down(avail_down_r),
    .i_step(step_r),
    .o_count(avail_nxt),
    .o_high_up(avail_up_nxt),
    .o_high_down(avail_down_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
      avail_up_r <= 1;
      avail_down_r <= '1;
      claimed_r <= '0;
    end else begin
      avail_r <= avail_nxt;
      avail_up_r <= avail_up_nxt;
      avail_down_r <= avail_down_nxt;
      claimed_r <= claimed_r + claimed_delta;
    end
  end

  // Report the free count of the last cycle, with its changes applied
  imc_alloc_step #(
    .WIDTH (FREE_W),
    .STEP_W(DELTA_W)
  ) u_exact_step (
    .i_count(avail_r),
    .i_high_up(avail_up_r),
    .i_high_down(avail_down_r),
    .i_step(step_r),
    .o_count(free_exact),
    // Only the count is needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_high_up(),
    .o_high_down()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
    end else begin
      free_count_r <= free_exact[FREE_W-1] ? '0 : 32'(free_exact[FREE_W-2:0]);
    end
  end

  assign o_free_count = free_count_r;
  assign o_avail = free_exact;
  assign o_claimed = claimed_r;

`ifndef SYNTHESIS
  a_avail_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_up_r == avail_r[FREE_W-1:DELTA_W] + 1'b1
    && avail_down_r == avail_r[FREE_W-1:DELTA_W] - 1'b1)
  else $error("free count copies out of step");
  a_claim_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_gnt |-> 32'(claimed_r) + 32'(i_claim_count) < 2 ** CLAIMED_W)
  else $error("claimed chunks past the claim counter");
  a_claim_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> 32'(i_release_count) + 32'(i_take_pop) <= claimed_r)
  else $error("release of more chunks than claimed");
  a_take_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_pop |-> claimed_r != '0)
  else $error("claimed take without a claim");
  a_grant_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_taken_r |-> !claim_gnt)
  else $error("claims granted in consecutive cycles");
  a_foreground_above_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fg_pop |-> o_fg_allowed)
  else $error("foreground take at or below the reserve");
`endif

endmodule
