// Tag block address

module imc_mee_tag_addr
  import imc_mee_pkg::*;
(
  input line_addr_t i_base,
  input logic [TAGBLK_W-1:0] i_block,
  output addr_t o_addr
);

  line_addr_t offset;
  line_addr_t carry_out;
  line_addr_t pass;

  assign offset = LINE_ADDR_W'(i_block);

  // Carry over doubling spans, because a ripple through the line address does not fit the
  // cycle in which the sum is needed
  always_comb begin
    carry_out = i_base & offset;
    pass = i_base ^ offset;
    for (int unsigned span = 1; span < LINE_ADDR_W; span = span * 2) begin
      carry_out = carry_out | (pass & (carry_out << span));
      pass = pass & (pass << span);
    end
  end

  assign o_addr = {i_base ^ offset ^ {carry_out[LINE_ADDR_W-2:0], 1'b0}, 6'h0};

`ifndef SYNTHESIS
  // verilog_format: off
  always_comb begin
    if (!$isunknown({i_base, i_block})) begin
      a_sum: assert (o_addr == {i_base + offset, 6'h0})
      else $error("tag block address differs from the sum of base and block");
    end
  end
  // verilog_format: on
`endif

endmodule
