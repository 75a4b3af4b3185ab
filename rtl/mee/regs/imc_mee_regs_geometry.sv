// Tree shape and region checks

module imc_mee_regs_geometry
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Page count of the APB transfer, and its load into DATA_PAGES
  input logic i_capture,
  input logic [PAGES_W-1:0] i_setup_pages,
  input logic i_load,

  // Layout registers
  input logic [PAGES_W-1:0] i_data_pages,
  input logic [PAGE_ADDR_W-1:0] i_data_base,
  input line_addr_t i_ctr_base,
  input line_addr_t i_tag_base,
  input line_addr_t i_tree_base,

  // Shape, at most a cycle behind DATA_PAGES, and the checks a cycle behind the shape
  output logic [MAX_LEVELS:1][PAGES_W-1:0] o_nodes,
  output level_t o_tree_levels,
  output logic [PAGES_W-1:0] o_tree_lines,
  output logic [MAX_LEVELS:1][LINE_ADDR_W-1:0] o_level_base,
  output logic o_layout_ok,
  output logic o_pages_ok
);

  localparam int unsigned LEVELS = MAX_LEVELS;
  localparam int unsigned SUM_W = PAGES_W + 3 * LEVELS;
  localparam int unsigned TREE_LINES_W = PAGES_W;
  localparam int unsigned END_W = LINE_ADDR_W + 1;
  localparam int unsigned PAGE_REGIONS = 3;
  localparam logic [END_W-1:0] ADDR_SPACE = END_W'(1) << LINE_ADDR_W;
  localparam logic [PAGES_W-1:0] PAGES_MAX = PAGES_W'(1) << PAGE_W;
  localparam logic [PAGES_W-1:0] ROOT_NODES = PAGES_W'(ROOT_CTRS);

  logic [LEVELS:1][PAGES_W-1:0] setup_nodes;
  logic [LEVELS:1][PAGES_W-1:0] setup_nodes_r;
  logic [PAGES_W-1:0] setup_pages_r;
  logic [LEVELS:1][PAGES_W-1:0] nodes_r;
  logic [LEVELS+1:1][TREE_LINES_W-1:0] offsets;
  logic [LEVELS+1:1][TREE_LINES_W-1:0] offsets_r;
  level_t tree_levels;
  level_t tree_levels_r;
  logic [TREE_LINES_W-1:0] tree_lines_r;
  logic [LEVELS:1][LINE_ADDR_W-1:0] level_base_r;
  logic [PAGE_REGIONS-1:0][END_W-1:0] region_start;
  logic [PAGE_REGIONS-1:0][END_W-1:0] region_size;
  logic [PAGE_REGIONS-1:0][END_W-1:0] region_end_r;
  logic [PAGE_REGIONS-1:0][END_W-1:0] tree_gap_r;
  logic [PAGE_REGIONS-1:0] tree_below_r;
  logic [END_W-1:0] tree_start;
  logic [END_W-1:0] tree_room_r;
  logic layout_ok;
  logic layout_ok_r;
  logic pages_ok_r;

  // Level node counts: N(k) = ceil(N / 8^k), one add each from the write data, which
  // APB holds through the transfer, so a DATA_PAGES write loads them with the page count
  always_comb begin
    for (int level = 1; level <= LEVELS; level++) begin
      logic [SUM_W-1:0] sum;
      sum = SUM_W'(i_setup_pages) + ((SUM_W'(1) << (3 * level)) - 1'b1);
      setup_nodes[level] = PAGES_W'(sum >> (3 * level));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      setup_nodes_r <= setup_nodes;
      setup_pages_r <= i_setup_pages;
    end
  end

  // Levels stop at the first one of at most 64 nodes, counted from the same write data
  always_comb begin
    tree_levels = '0;
    if (setup_pages_r > ROOT_NODES) tree_levels = tree_levels + 1'b1;
    for (int level = 1; level < LEVELS; level++) begin
      if (setup_nodes_r[level] > ROOT_NODES) tree_levels = tree_levels + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int level = 1; level <= LEVELS; level++) nodes_r[level] <= PAGES_W'(1);
      tree_levels_r <= '0;
    end else if (i_load) begin
      nodes_r <= setup_nodes_r;
      tree_levels_r <= tree_levels;
    end
  end

  // Offsets count lines from TREE_BASE
  always_comb begin
    for (int level = 1; level <= LEVELS + 1; level++) begin
      offsets[level] = '0;
      for (int below = 1; below < level; below++) begin
        offsets[level] = offsets[level] + nodes_r[below];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_lines_r <= '0;
      offsets_r <= '0;
    end else begin
      tree_lines_r <= offsets[int'(tree_levels_r)+1];
      offsets_r <= offsets;
    end
  end

  // Region starts and sizes in lines: data, counter and tag, then the tree
  always_comb begin
    region_start[0] = END_W'({i_data_base, 6'd0});
    region_start[1] = END_W'(i_ctr_base);
    region_start[2] = END_W'(i_tag_base);
    region_size[0] = END_W'(i_data_pages) << 6;
    region_size[1] = END_W'(i_data_pages);
    region_size[2] = END_W'(i_data_pages) << 3;
    tree_start = END_W'(i_tree_base);
  end

  // Take every add out of the compare stage. The tree size is known a cycle after the
  // others, so the tree is compared through the distance of each start from TREE_BASE
  // and the room above it, which leave only compares once the size arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_end_r <= '0;
      tree_gap_r   <= '0;
      tree_below_r <= '0;
      tree_room_r  <= '0;
    end else begin
      for (int region = 0; region < PAGE_REGIONS; region++) begin
        region_end_r[region] <= region_start[region] + region_size[region];
        tree_gap_r[region]   <= region_start[region] - tree_start;
        tree_below_r[region] <= region_start[region] < tree_start;
      end
      tree_room_r <= ADDR_SPACE - tree_start;
    end
  end

  // No region past the top of the address space, and no two overlapping
  always_comb begin
    layout_ok = 1'b1;
    for (int region = 0; region < PAGE_REGIONS; region++) begin
      if (region_end_r[region] > ADDR_SPACE) layout_ok = 1'b0;
      for (int other = region + 1; other < PAGE_REGIONS; other++) begin
        if (region_size[region] != '0 && region_size[other] != '0
            && region_start[region] < region_end_r[other]
            && region_start[other] < region_end_r[region]) begin
          layout_ok = 1'b0;
        end
      end
      if (region_size[region] != '0 && tree_lines_r != '0 && tree_start < region_end_r[region]
          && (tree_below_r[region] || tree_gap_r[region] < END_W'(tree_lines_r))) begin
        layout_ok = 1'b0;
      end
    end
    if (END_W'(tree_lines_r) > tree_room_r) layout_ok = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layout_ok_r  <= 1'b0;
      pages_ok_r   <= 1'b0;
      level_base_r <= '0;
    end else begin
      layout_ok_r <= layout_ok;
      pages_ok_r  <= (i_data_pages != '0) && (i_data_pages <= PAGES_MAX);
      for (int level = 1; level <= LEVELS; level++) begin
        level_base_r[level] <= i_tree_base + LINE_ADDR_W'(offsets_r[level]);
      end
    end
  end

  assign o_nodes = nodes_r;
  assign o_tree_levels = tree_levels_r;
  assign o_tree_lines = tree_lines_r;
  assign o_level_base = level_base_r;
  assign o_layout_ok = layout_ok_r;
  assign o_pages_ok = pages_ok_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_top_level: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $stable(nodes_r) && tree_levels_r != '0 |-> nodes_r[tree_levels_r] <= ROOT_NODES)
    else $error("top level has more nodes than root counters");
  a_nodes_shrink: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nodes_r[1] <= i_data_pages || i_data_pages == '0)
    else $error("level 1 has more nodes than pages");
`endif
  // verilog_format: on

endmodule
