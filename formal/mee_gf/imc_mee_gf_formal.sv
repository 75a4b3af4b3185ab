// GF(2^64) product proof harness

`ifdef ASSUME_STEPS
`define STEP_CHECK(condition) assume (condition)
`else
`define STEP_CHECK(condition) assert (condition)
`endif

module imc_mee_gf_formal
  import imc_mee_pkg::*;
(
  input mac_t i_a,
  input mac_t i_b,

  // Products by the low bits of b, free in the product task
  input mac_t [MAC_W-1:0] i_low_products
);

  // x^64 + x^4 + x^3 + x + 1, without the x^64 term
  localparam mac_t REDUCTION = MAC_W'(5'b11011);

  mac_t product;
  mac_t [MAC_W:0] shifted;
  mac_t [MAC_W:0] reference;
  mac_t [MAC_W:0] partial;

  imc_mee_hash_gf_mul u_dut (
    .i_a(i_a),
    .i_b(i_b),
    .o_product(product)
  );

  // Shift and add over the bits of b, reducing every shift
  always_comb begin
    shifted[0] = i_a;
    reference[0] = '0;
    for (int unsigned bit_index = 0; bit_index < MAC_W; bit_index++) begin
      reference[bit_index+1] = reference[bit_index] ^ (i_b[bit_index] ? shifted[bit_index] : '0);
      shifted[bit_index+1] = {shifted[bit_index][MAC_W-2:0], 1'b0}
                             ^ (shifted[bit_index][MAC_W-1] ? REDUCTION : '0);
    end
  end

  // Products by the low bits of b alone
`ifdef ASSUME_STEPS
  // Take them free, tied to the product only by the steps that the steps task proves
  assign partial[MAC_W-1:0] = i_low_products;
`else
  for (genvar low = 0; low < MAC_W; low++) begin : g_partial
    localparam mac_t LOW_MASK = (MAC_W'(1) << low) - 1'b1;

    imc_mee_hash_gf_mul u_partial (
      .i_a(i_a),
      .i_b(i_b & LOW_MASK),
      .o_product(partial[low])
    );
  end
`endif

  assign partial[MAC_W] = product;

  // Each bit of b adds to the product what it adds to the reference
  always_comb begin
    `STEP_CHECK(partial[0] == '0);
    for (int unsigned bit_index = 0; bit_index < MAC_W; bit_index++) begin
      `STEP_CHECK((partial[bit_index+1] ^ reference[bit_index+1])
                  == (partial[bit_index] ^ reference[bit_index]));
    end
  end

`ifdef ASSUME_STEPS
  // Product equals the shift-and-add reference
  always_comb begin
    assert (product == reference[MAC_W]);
  end
`endif

endmodule
