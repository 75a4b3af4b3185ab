// Compressor input arbiter

module imc_comp_arb
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_fg_valid,
  input comp_req_t i_fg,
  output logic o_fg_ready,
  input logic i_mig_valid,
  input comp_req_t i_mig,
  output logic o_mig_ready,
  output logic o_valid,
  output comp_req_t o_req,
  input logic i_ready
);

  logic prefer_mig_r;
  logic held_r;
  logic held_mig_r;
  logic pick_mig;

  // Pick a requester, keeping a stalled choice until it is taken
  always_comb begin
    if (held_r) pick_mig = held_mig_r;
    else if (i_fg_valid && i_mig_valid) pick_mig = prefer_mig_r;
    else pick_mig = i_mig_valid;
  end

  assign o_valid = pick_mig ? i_mig_valid : i_fg_valid;
  assign o_req = pick_mig ? i_mig : i_fg;
  assign o_fg_ready = i_ready && !pick_mig;
  assign o_mig_ready = i_ready && pick_mig;

  // Track the turn and the held choice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_mig_r <= 1'b0;
      held_r <= 1'b0;
      held_mig_r <= 1'b0;
    end else begin
      held_r <= o_valid && !i_ready;
      held_mig_r <= pick_mig;
      if (o_valid && i_ready && i_fg_valid && i_mig_valid) prefer_mig_r <= !pick_mig;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_out_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_req))
    else $error("compressor request changed while stalled");
  a_one_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fg_ready && o_mig_ready))
    else $error("both requesters granted");
`endif
  // verilog_format: on

endmodule
