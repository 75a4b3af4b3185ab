// Read epochs for the grace period

module imc_dn_epoch (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_inc,
  input logic i_inc_epoch,
  input logic [1:0] i_dec,
  input logic [1:0] i_dec_epoch,
  output logic o_epoch,
  output logic [3:0] o_gen
);

  localparam int unsigned COUNT_W = 10;
  localparam int unsigned DECS = 2;

  logic epoch_r;
  logic [3:0] gen_r;
  logic [1:0][COUNT_W-1:0] count_r;
  logic [1:0][COUNT_W-1:0] count_nxt;
  logic flip;

  // Move every epoch count by its reads in and out
  always_comb begin
    count_nxt = count_r;
    if (i_inc) count_nxt[i_inc_epoch] = count_nxt[i_inc_epoch] + 1'b1;
    for (int dec = 0; dec < DECS; dec++) begin
      if (i_dec[dec]) count_nxt[i_dec_epoch[dec]] = count_nxt[i_dec_epoch[dec]] - 1'b1;
    end
  end

  // Flip once the older epoch has drained. A read counted a cycle late may still belong to
  // the older epoch, so it holds the flip until its count is in.
  assign flip = (count_r[!epoch_r] == '0) && !(i_inc && (i_inc_epoch != epoch_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
      gen_r   <= '0;
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (flip) begin
        epoch_r <= !epoch_r;
        gen_r   <= gen_r + 1'b1;
      end
    end
  end

  assign o_epoch = epoch_r;
  assign o_gen   = gen_r;

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar side = 0; side < 2; side++) begin : g_check
    logic [1:0] decs;
    logic [COUNT_W:0] held;
    assign decs = 2'(i_dec[0] && i_dec_epoch[0] == side) + 2'(i_dec[1] && i_dec_epoch[1] == side);
    assign held = (COUNT_W + 1)'(count_r[side]) + (COUNT_W + 1)'(i_inc && i_inc_epoch == side);
    a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held >= (COUNT_W + 1)'(decs))
      else $error("epoch %0d count went below zero", side);
    a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[side] != '1)
      else $error("epoch %0d count overflowed", side);
  end
`endif
  // verilog_format: on

endmodule
