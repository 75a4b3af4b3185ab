// Request arbiter with a held grant

module imc_mee_rekey_pick #(
  parameter  int unsigned SOURCES = 2,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned SRC_W   = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [SOURCES-1:0] i_valid,
  input logic [SOURCES-1:0][WIDTH-1:0] i_data,
  output logic [SOURCES-1:0] o_ready,

  output logic o_valid,
  output logic [WIDTH-1:0] o_data,
  input logic i_ready
);

  logic [SRC_W-1:0] grant;
  logic [SRC_W-1:0] last_r;
  logic [SRC_W-1:0] held_r;
  logic hold_r;
  logic found;

  // Keep a stalled grant, otherwise take turns from the last one served
  always_comb begin
    grant = held_r;
    found = hold_r;
    for (int source = 0; source < SOURCES; source++) begin
      if (!found && source > int'(last_r) && i_valid[source]) begin
        grant = SRC_W'(source);
        found = 1'b1;
      end
    end
    for (int source = 0; source < SOURCES; source++) begin
      if (!found && i_valid[source]) begin
        grant = SRC_W'(source);
        found = 1'b1;
      end
    end
  end

  assign o_valid = |i_valid;

  // Select the granted request by AND-OR, so no index passes the last source
  always_comb begin
    o_data  = '0;
    o_ready = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant == SRC_W'(source)) begin
        o_data = o_data | i_data[source];
        o_ready[source] = i_ready;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
      held_r <= '0;
      hold_r <= 1'b0;
    end else begin
      hold_r <= o_valid && !i_ready;
      held_r <= grant;
      if (o_valid && i_ready) last_r <= grant;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_held_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> int'(held_r) < SOURCES && i_valid[held_r])
    else $error("stalled request withdrawn");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_held_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_data))
    else $error("stalled request changed");
  a_grant_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> int'(grant) < SOURCES && i_valid[grant])
    else $error("grant to a source without a request");
`endif
  // verilog_format: on

endmodule
