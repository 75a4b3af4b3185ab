// Drain tracking of pages under re-encryption

module imc_mee_up_park
  import imc_mee_pkg::*;
#(
  parameter int unsigned OPS = 192
) (
  input logic i_clk,
  input logic i_rst_n,
  input rekey_lock_t [REKEY_SLOTS-1:0] i_lock,
  input logic [OPS-1:0] i_busy,
  input rline_t i_rline[OPS],
  output logic [REKEY_SLOTS-1:0] o_drained
);

  // Cycles a lock must be seen before the drained result covers it
  localparam int unsigned SETTLE = 3;
  localparam int unsigned AGE_W = 2;

  logic [REKEY_SLOTS-1:0][OPS-1:0] match_r;
  logic [REKEY_SLOTS-1:0][AGE_W-1:0] age_r;
  logic [REKEY_SLOTS-1:0] drained_r;

  for (genvar s = 0; s < REKEY_SLOTS; s++) begin : g_slot

    // Compare every busy operation's page with the lock, then reduce
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        match_r[s] <= '0;
        age_r[s] <= '0;
        drained_r[s] <= 1'b0;
      end else begin
        for (int j = 0; j < OPS; j++) begin
          match_r[s][j] <= i_busy[j] && (i_rline[j][RLINE_W-1:LINE_W] == i_lock[s].page);
        end
        if (!i_lock[s].valid) age_r[s] <= '0;
        else if (32'(age_r[s]) < SETTLE) age_r[s] <= age_r[s] + 1'b1;
        drained_r[s] <= i_lock[s].valid && (32'(age_r[s]) >= SETTLE) && !(|match_r[s]);
      end
    end

`ifndef SYNTHESIS
    a_drained_locked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drained[s] |-> $past(
        i_lock[s].valid
    ))
    else $error("drained raised without a lock");
`endif
  end

  assign o_drained = drained_r;

endmodule
