// Root counters of the tree

module imc_mee_ctr_root
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_clear,

  // Read and increment of one counter
  input logic [ROOT_IDX_W-1:0] i_idx,
  output node_ctr_t o_value,
  input logic i_inc,
  output node_ctr_t o_inc_value,

  output logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] o_root
);

  logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] root_r;

  assign o_root = root_r;
  assign o_value = root_r[i_idx];
  assign o_inc_value = NODE_CTR_W'(count_up(COUNTER_W'(o_value)));

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      root_r <= '0;
    end else if (i_inc) begin
      root_r[i_idx] <= o_inc_value;
    end
  end

`ifndef SYNTHESIS
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inc |-> o_inc_value != '0)
  else $error("root counter wrapped");
`endif

endmodule
