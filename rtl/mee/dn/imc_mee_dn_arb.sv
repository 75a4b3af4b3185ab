// Four-source arbiter with the re-encryption share

module imc_mee_dn_arb
  import imc_mee_pkg::*;
#(
  parameter int unsigned SOURCES = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [2:0] i_share,
  input logic i_enable,
  input logic [SOURCES-1:0] i_valid,
  output logic [SOURCES-1:0] o_grant
);

  localparam int unsigned FG_SOURCES = SOURCES - 1;
  localparam int unsigned REKEY = int'(DN_SRC_REKEY);

  logic [FG_SOURCES-1:0] fg_valid;
  logic [FG_SOURCES-1:0] fg_grant;
  logic [FG_SOURCES-1:0] last_r;
  logic any_fg;
  logic rk_first;
  logic pick_rk;

  assign fg_valid = i_valid[FG_SOURCES-1:0];
  assign any_fg   = fg_valid != '0;
  assign pick_rk  = i_valid[REKEY] && (!any_fg || rk_first);

  // Round robin over the foreground sources, starting after the last one granted
  always_comb begin
    logic found;
    fg_grant = '0;
    found = 1'b0;
    for (int offset = 1; offset <= FG_SOURCES; offset++) begin
      for (int source = 0; source < FG_SOURCES; source++) begin
        if (!found && last_r[(source+FG_SOURCES-offset)%FG_SOURCES] && fg_valid[source]) begin
          fg_grant[source] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_grant = '0;
    if (i_enable) begin
      if (pick_rk) o_grant[REKEY] = 1'b1;
      else o_grant[FG_SOURCES-1:0] = fg_grant;
    end
  end

  // Last foreground source granted, one-hot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= FG_SOURCES'(1) << (FG_SOURCES - 1);
    end else if (o_grant[FG_SOURCES-1:0] != '0) begin
      last_r <= o_grant[FG_SOURCES-1:0];
    end
  end

  imc_mee_dn_share u_share (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_share(i_share),
    .i_fg_valid(any_fg),
    .i_fg_take(o_grant[FG_SOURCES-1:0] != '0),
    .i_rk_take(o_grant[REKEY]),
    .o_rk_first(rk_first)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  a_sources: assert property (@(posedge i_clk) SOURCES == 4)
    else $error("the arbiter serves four sources, SOURCES is %0d", SOURCES);
  a_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant))
    else $error("more than one grant");
  a_grant_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_valid) == '0)
    else $error("grant to a source without a request");
  a_work_conserving: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid != '0 |-> o_grant != '0)
    else $error("requests waiting and nothing granted");
  a_last_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot(last_r))
    else $error("round-robin pointer lost");
`endif
  // verilog_format: on

endmodule
