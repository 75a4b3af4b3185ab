// Write-side tag unit

module imc_mee_hash_sign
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
  input mac_t i_mask,
  input logic [USER_W-1:0] i_user,
  output logic o_valid,
  output data_t o_data,
  output mac_t o_mac,
  output logic [USER_W-1:0] o_user
);

  data_t data_r[HASH_LAT];
  mac_t mask_r[HASH_LAT];
  logic [USER_W-1:0] user_r[HASH_LAT];
  logic [HASH_LAT-1:0] node_r;
  logic [HASH_LAT-1:0] tagged_r;
  logic [HASH_LAT-1:0] valid_r;
  logic hash_valid;
  mac_t hash;
  mac_t tag;

  // Hash the beat
  imc_mee_hash_poly u_poly (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hash_pow(i_hash_pow),
    .i_valid(i_valid),
    .i_kind(i_kind),
    .i_data(i_data),
    .o_valid(hash_valid),
    .o_hash(hash)
  );

  // Carry the beat, mask, kind and routing bits beside the hash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[HASH_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r[0]   <= i_data;
      mask_r[0]   <= i_mask;
      user_r[0]   <= i_user;
      node_r[0]   <= (i_kind == DN_NODE);
      tagged_r[0] <= (i_kind inside {DN_DATA, DN_NODE});
    end
    for (int unsigned stage = 1; stage < HASH_LAT; stage++) begin
      if (valid_r[stage-1]) begin
        data_r[stage]   <= data_r[stage-1];
        mask_r[stage]   <= mask_r[stage-1];
        user_r[stage]   <= user_r[stage-1];
        node_r[stage]   <= node_r[stage-1];
        tagged_r[stage] <= tagged_r[stage-1];
      end
    end
  end

  // Place a node's tag over its top word
  assign tag = hash ^ mask_r[HASH_LAT-1];

  always_comb begin
    o_data = data_r[HASH_LAT-1];
    if (node_r[HASH_LAT-1]) o_data[DATA_W-1:BODY_W] = tag;
  end

  assign o_valid = valid_r[HASH_LAT-1];
  assign o_mac   = tagged_r[HASH_LAT-1] ? tag : '0;
  assign o_user  = user_r[HASH_LAT-1];

`ifndef SYNTHESIS
  // verilog_format: off
  a_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == hash_valid)
    else $error("beat and hash out of step");
  a_no_extra: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> $past(i_valid, HASH_LAT))
    else $error("sign output without an input HASH_LAT cycles before");
  // verilog_format: on
`endif

endmodule
