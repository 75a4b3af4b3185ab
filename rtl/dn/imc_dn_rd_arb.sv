// Downstream read arbiter and AR register

module imc_dn_rd_arb
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_quiet,
  input logic [3:0] i_mig_share,
  input logic i_fg_valid,
  input dn_ar_t i_fg,
  output logic o_fg_ready,
  input logic i_fill_valid,
  input dn_ar_t i_fill,
  output logic o_fill_ready,
  input logic i_ring_valid,
  input dn_ar_t i_ring,
  output logic o_ring_ready,
  input logic i_mig_valid,
  input dn_ar_t i_mig,
  output logic o_mig_ready,
  output logic o_grant_valid,
  output dn_ar_t o_grant,
  output logic o_arvalid,
  output id_t o_arid,
  output addr_t o_araddr,
  output logic [7:0] o_arlen,
  input logic i_arready
);

  logic ar_valid_r;
  id_t ar_id_r;
  addr_t ar_addr_r;
  logic [0:0] ar_len_r;
  logic ring_turn_r;
  logic can_issue;
  logic high_waiting;
  logic mig_first;
  logic fill_take;
  logic ring_take;
  logic fg_take;
  logic mig_take;
  logic take;
  dn_ar_t pick;

  // Grant into an empty or draining AR register
  assign can_issue = !i_quiet && (!ar_valid_r || i_arready);
  assign high_waiting = i_fill_valid || i_ring_valid;

  // Fills and ring reads first, turn about between them
  assign o_fill_ready = can_issue && (!i_ring_valid || !ring_turn_r);
  assign o_ring_ready = can_issue && (!i_fill_valid || ring_turn_r);

  // Foreground reads are registered straight from the metadata RAM, so their ready must stay shallow
  assign o_fg_ready = can_issue && !high_waiting && (!i_mig_valid || !mig_first);
  assign o_mig_ready = can_issue && !high_waiting && (!i_fg_valid || mig_first);

  assign fill_take = i_fill_valid && o_fill_ready;
  assign ring_take = i_ring_valid && o_ring_ready;
  assign fg_take = i_fg_valid && o_fg_ready;
  assign mig_take = i_mig_valid && o_mig_ready;
  assign take = fill_take || ring_take || fg_take || mig_take;

  // Select the granted request
  always_comb begin
    case (1'b1)
      fill_take: pick = i_fill;
      ring_take: pick = i_ring;
      mig_take:  pick = i_mig;
      default:   pick = i_fg;
    endcase
  end

  imc_dn_share u_share (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mig_share(i_mig_share),
    .i_fg_valid(i_fg_valid),
    .i_fg_take(fg_take),
    .i_mig_take(mig_take),
    .o_mig_first(mig_first)
  );

  // AR register and the high-priority turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r  <= 1'b0;
      ring_turn_r <= 1'b0;
    end else begin
      if (take) ar_valid_r <= 1'b1;
      else if (i_arready) ar_valid_r <= 1'b0;
      if (fill_take && i_ring_valid) ring_turn_r <= 1'b1;
      else if (ring_take && i_fill_valid) ring_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      ar_id_r   <= pick.id;
      ar_addr_r <= pick.addr;
      ar_len_r  <= pick.len;
    end
  end

  assign o_grant_valid = take;
  assign o_grant = pick;
  assign o_arvalid = ar_valid_r;
  assign o_arid = ar_id_r;
  assign o_araddr = ar_addr_r;
  assign o_arlen = 8'(ar_len_r);

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({fill_take, ring_take, fg_take, mig_take}))
    else $error("two read requesters granted");
  a_quiet_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quiet |-> !take)
    else $error("read granted during the quiet period");
`endif
  // verilog_format: on

endmodule
