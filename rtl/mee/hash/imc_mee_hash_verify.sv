// Read-side tag unit

module imc_mee_hash_verify
  import imc_mee_pkg::*;
#(
  parameter int unsigned USER_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [HASH_POWERS-1:0][MAC_W-1:0] i_hash_pow,
  input logic i_valid,
  input dn_kind_e i_kind,
  input data_t i_data,
  input logic [USER_W-1:0] i_user,
  output logic o_valid,
  output data_t o_data,
  output mac_t o_hash,
  output logic [USER_W-1:0] o_user
);

  data_t data_r[HASH_LAT];
  logic [USER_W-1:0] user_r[HASH_LAT];
  logic [HASH_LAT-1:0] valid_r;
  logic hash_valid;

  // Hash the beat
  imc_mee_hash_poly u_poly (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hash_pow(i_hash_pow),
    .i_valid(i_valid),
    .i_kind(i_kind),
    .i_data(i_data),
    .o_valid(hash_valid),
    .o_hash(o_hash)
  );

  // Carry the beat and its routing bits beside the hash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[HASH_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r[0] <= i_data;
      user_r[0] <= i_user;
    end
    for (int unsigned stage = 1; stage < HASH_LAT; stage++) begin
      if (valid_r[stage-1]) begin
        data_r[stage] <= data_r[stage-1];
        user_r[stage] <= user_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[HASH_LAT-1];
  assign o_data  = data_r[HASH_LAT-1];
  assign o_user  = user_r[HASH_LAT-1];

`ifndef SYNTHESIS
  // verilog_format: off
  a_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == hash_valid)
    else $error("beat and hash out of step");
  a_no_extra: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> $past(i_valid, HASH_LAT))
    else $error("verify output without an input HASH_LAT cycles before");
  // verilog_format: on
`endif

endmodule
