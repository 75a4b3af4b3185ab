// Region decode of a line address

module imc_mee_up_region
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,
  input line_addr_t i_rd_line,
  output logic [1:0] o_rd_class,
  output rline_t o_rd_rline,
  input line_addr_t i_wr_line,
  output logic [1:0] o_wr_class,
  output rline_t o_wr_rline
);

  localparam logic [1:0] CLASS_PROT = 2'd0;
  localparam logic [1:0] CLASS_BYPASS = 2'd1;
  localparam logic [1:0] CLASS_SLVERR = 2'd2;
  localparam logic [1:0] CLASS_DECERR = 2'd3;
  localparam int unsigned PAGE_SHIFT = 6;
  localparam int unsigned TAG_SHIFT = 3;

  // Region ends, registered from the configuration
  logic [PAGE_ADDR_W:0] data_end_r;
  logic [LINE_ADDR_W:0] ctr_end_r;
  logic [LINE_ADDR_W:0] tag_end_r;
  logic [LINE_ADDR_W:0] tree_end_r;
  logic [PAGE_ADDR_W-1:0] data_base_r;
  logic [PAGES_W-1:0] data_pages_r;
  line_addr_t ctr_base_r;
  line_addr_t tag_base_r;
  line_addr_t top_base_r;
  logic [PAGES_W-1:0] top_nodes_r;

  // Take the bases and sizes a cycle ahead of the sums; the configuration changes only
  // while the engine is disabled. The operands load during reset too, so the ends are
  // right from the first cycle after it.
  always_ff @(posedge i_clk) begin
    data_base_r  <= i_cfg.data_base;
    data_pages_r <= i_cfg.data_pages;
    ctr_base_r   <= i_cfg.ctr_base;
    tag_base_r   <= i_cfg.tag_base;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_base_r  <= '0;
      top_nodes_r <= '0;
    end else begin
      top_base_r  <= i_cfg.tree_base;
      top_nodes_r <= '0;
      for (int k = 1; k <= MAX_LEVELS; k++) begin
        if (32'(i_cfg.tree_levels) == k) begin
          top_base_r  <= i_cfg.level_base[k];
          top_nodes_r <= i_cfg.level_nodes[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_end_r <= '0;
      ctr_end_r  <= '0;
      tag_end_r  <= '0;
      tree_end_r <= '0;
    end else begin
      data_end_r <= {1'b0, data_base_r} + (PAGE_ADDR_W + 1)'(data_pages_r);
      ctr_end_r  <= {1'b0, ctr_base_r} + (LINE_ADDR_W + 1)'(data_pages_r);
      tag_end_r  <= {1'b0, tag_base_r} + ((LINE_ADDR_W + 1)'(data_pages_r) << TAG_SHIFT);
      tree_end_r <= {1'b0, top_base_r} + (LINE_ADDR_W + 1)'(top_nodes_r);
    end
  end

  // Classify one line
  function automatic logic [1:0] classify(
      logic enable, logic bypass_en, logic lockdown, logic [PAGE_ADDR_W-1:0] data_base,
      line_addr_t ctr_base, line_addr_t tag_base, line_addr_t tree_base, line_addr_t line,
      logic [PAGE_ADDR_W:0] data_end, logic [LINE_ADDR_W:0] ctr_end, logic [LINE_ADDR_W:0] tag_end,
      logic [LINE_ADDR_W:0] tree_end_line);
    logic [PAGE_ADDR_W-1:0] page;
    logic in_data;
    logic in_meta;
    page = line[LINE_ADDR_W-1:PAGE_SHIFT];
    in_data = (page >= data_base) && ({1'b0, page} < data_end);
    in_meta = ((line >= ctr_base) && ({1'b0, line} < ctr_end))
              || ((line >= tag_base) && ({1'b0, line} < tag_end))
              || ((line >= tree_base) && ({1'b0, line} < tree_end_line));
    if (!enable || lockdown || in_meta) classify = CLASS_SLVERR;
    else if (in_data) classify = CLASS_PROT;
    else if (bypass_en) classify = CLASS_BYPASS;
    else classify = CLASS_DECERR;
  endfunction

  // Page and line inside the data region
  function automatic rline_t region_line(logic [PAGE_ADDR_W-1:0] data_base, line_addr_t line);
    return {page_t'(line[LINE_ADDR_W-1:PAGE_SHIFT] - data_base), line[PAGE_SHIFT-1:0]};
  endfunction

  assign o_rd_class = classify(
      i_cfg.enable,
      i_cfg.bypass_en,
      i_cfg.lockdown,
      i_cfg.data_base,
      i_cfg.ctr_base,
      i_cfg.tag_base,
      i_cfg.tree_base,
      i_rd_line,
      data_end_r,
      ctr_end_r,
      tag_end_r,
      tree_end_r
  );
  assign o_wr_class = classify(
      i_cfg.enable,
      i_cfg.bypass_en,
      i_cfg.lockdown,
      i_cfg.data_base,
      i_cfg.ctr_base,
      i_cfg.tag_base,
      i_cfg.tree_base,
      i_wr_line,
      data_end_r,
      ctr_end_r,
      tag_end_r,
      tree_end_r
  );
  assign o_rd_rline = region_line(i_cfg.data_base, i_rd_line);
  assign o_wr_rline = region_line(i_cfg.data_base, i_wr_line);

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_data_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_cfg.enable && $stable(
      i_cfg
  ) |=> data_end_r == {1'b0, i_cfg.data_base} + (PAGE_ADDR_W + 1)'(i_cfg.data_pages))
  else $error("region end out of step with the configuration");
`endif

endmodule
