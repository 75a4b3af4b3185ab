// GF(2^64) multiplier

module imc_mee_hash_gf_mul
  import imc_mee_pkg::*;
(
  input  mac_t i_a,
  input  mac_t i_b,
  output mac_t o_product
);

  localparam int unsigned WIDE_W = 2 * MAC_W - 1;
  localparam int unsigned FOLD_W = MAC_W + 3;
  localparam int unsigned SPILL_W = FOLD_W - MAC_W;

  // x^64 + x^4 + x^3 + x + 1, without the x^64 term
  localparam logic [4:0] REDUCTION = 5'b11011;

  logic [ WIDE_W-1:0] wide;
  logic [  MAC_W-2:0] high;
  logic [ FOLD_W-1:0] fold;
  logic [SPILL_W-1:0] spill;
  logic [SPILL_W+3:0] spill_fold;

  // Form the carry-less product
  always_comb begin
    wide = '0;
    for (int unsigned bit_index = 0; bit_index < MAC_W; bit_index++) begin
      wide ^= (WIDE_W'(i_a) & {WIDE_W{i_b[bit_index]}}) << bit_index;
    end
  end

  // Fold the high half down once, then fold its three spilled bits again
  assign high = wide[WIDE_W-1:MAC_W];

  always_comb begin
    fold = '0;
    for (int unsigned term = 0; term < 5; term++) begin
      if (REDUCTION[term]) fold ^= FOLD_W'(high) << term;
    end
  end

  assign spill = fold[FOLD_W-1:MAC_W];

  always_comb begin
    spill_fold = '0;
    for (int unsigned term = 0; term < 5; term++) begin
      if (REDUCTION[term]) spill_fold ^= (SPILL_W + 4)'(spill) << term;
    end
  end

  assign o_product = wide[MAC_W-1:0] ^ fold[MAC_W-1:0] ^ MAC_W'(spill_fold);

`ifndef SYNTHESIS
  mac_t reference;

  // Shift and add over the bits of b, reducing every shift
  always_comb begin
    mac_t shifted;
    reference = '0;
    shifted = i_a;
    for (int unsigned bit_index = 0; bit_index < MAC_W; bit_index++) begin
      if (i_b[bit_index]) reference ^= shifted;
      shifted = {shifted[MAC_W-2:0], 1'b0} ^ (shifted[MAC_W-1] ? MAC_W'(REDUCTION) : '0);
    end
  end

  always_comb begin
    a_reference :
    assert final (o_product == reference)
    else $error("product differs from the shift-and-add reference");
    if (i_b == MAC_W'(1)) begin
      a_identity :
      assert final (o_product == i_a)
      else $error("product by one changed its operand");
    end
    if (i_a == '0 || i_b == '0) begin
      a_zero :
      assert final (o_product == '0)
      else $error("product by zero is not zero");
    end
  end
`endif

endmodule
