// Region geometry as the registers read it

module imc_mee_regs_geometry_view
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_capture,
  input logic [PAGES_W-1:0] i_setup_pages,
  input logic i_load,
  input logic [PAGES_W-1:0] i_data_pages,
  input logic [PAGE_ADDR_W-1:0] i_data_base,
  input line_addr_t i_ctr_base,
  input line_addr_t i_tag_base,
  input line_addr_t i_tree_base,
  output logic [MAX_LEVELS:1][PAGES_W-1:0] o_nodes,
  output level_t o_tree_levels,
  output logic [PAGES_W-1:0] o_tree_lines,
  output logic [MAX_LEVELS:1][LINE_ADDR_W-1:0] o_level_base,
  output logic o_enable_ok
);

  logic layout_ok;
  logic pages_ok;

  // The shape goes out as it is
  imc_mee_regs_geometry u_geometry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_capture(i_capture),
    .i_setup_pages(i_setup_pages),
    .i_load(i_load),
    .i_data_pages(i_data_pages),
    .i_data_base(i_data_base),
    .i_ctr_base(i_ctr_base),
    .i_tag_base(i_tag_base),
    .i_tree_base(i_tree_base),
    .o_nodes(o_nodes),
    .o_tree_levels(o_tree_levels),
    .o_tree_lines(o_tree_lines),
    .o_level_base(o_level_base),
    .o_layout_ok(layout_ok),
    .o_pages_ok(pages_ok)
  );

  // Show the two checks only together, as the enable reads them
  assign o_enable_ok = layout_ok && pages_ok;

endmodule
