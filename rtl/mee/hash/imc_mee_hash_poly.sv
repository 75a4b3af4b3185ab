// PolyHash over one beat

module imc_mee_hash_poly
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic [HASH_POWERS-1:0][MAC_W-1:0] i_hash_pow,
  input logic i_valid,
  input dn_kind_e i_kind,
  input data_t i_data,
  output logic o_valid,
  output mac_t o_hash
);

  localparam int unsigned WORDS = DATA_W / MAC_W;

  logic [WORDS-1:0][MAC_W-1:0] words;
  logic [WORDS-1:0][MAC_W-1:0] words_r;
  logic [WORDS-1:0][MAC_W-1:0] products;
  logic [WORDS-1:0][MAC_W-1:0] products_r;
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow_r;
  mac_t sum;
  mac_t hash_r;
  logic [HASH_LAT-1:0] valid_r;

  // Select the words to hash
  // A node's body is hashed as P_8 of its seven words behind a zero word, which equals
  // P_7 of the body, so both kinds use the same powers. Other kinds hash zero words.
  always_comb begin
    unique case (i_kind)
      DN_DATA: words = i_data;
      DN_NODE: words = {i_data[BODY_W-1:0], MAC_W'(0)};
      default: words = '0;
    endcase
  end

  // Multiply word w by H^(8-w)
  for (genvar word = 0; word < WORDS; word++) begin : g_word
    imc_mee_hash_gf_mul u_mul (
      .i_a(words_r[word]),
      .i_b(hash_pow_r[WORDS-1-word]),
      .o_product(products[word])
    );
  end

  // Sum the products
  always_comb begin
    sum = '0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      sum ^= products_r[word];
    end
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[HASH_LAT-2:0], i_valid};
    end
  end

  // Keep a local copy of the powers
  // They change only at KEY_LOAD, before any beat, and the copy takes the long route from
  // the AES engine off the multiplier paths.
  always_ff @(posedge i_clk) begin
    hash_pow_r <= i_hash_pow;
  end

  // Words, products and sum
  always_ff @(posedge i_clk) begin
    if (i_valid) words_r <= words;
    if (valid_r[0]) products_r <= products;
    if (valid_r[1]) hash_r <= sum;
  end

  assign o_valid = valid_r[HASH_LAT-1];
  assign o_hash  = hash_r;

`ifndef SYNTHESIS
  // verilog_format: off
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |-> ##HASH_LAT o_valid)
    else $error("hash input without an output HASH_LAT cycles later");
  a_no_extra: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> $past(i_valid, HASH_LAT))
    else $error("hash output without an input HASH_LAT cycles before");
  a_three_stages: assert property (@(posedge i_clk) HASH_LAT == 3)
    else $error("the hash pipeline has three stages, HASH_LAT is %0d", HASH_LAT);
  a_kind_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !$isunknown(i_kind))
    else $error("hash input valid with an unknown kind");
  // verilog_format: on
`endif

endmodule
