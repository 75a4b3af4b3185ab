// Counter cache pin limit harness at the tags

module imc_mee_ctr_pins_tags
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter int unsigned ENTRIES = 64,
  localparam int unsigned SETS = ENTRIES / WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned ROW_W = SET_W + WAY_W
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_clear,
  input logic i_rd_valid,
  input logic [SET_W-1:0] i_rd_set,
  input logic i_valid,
  input logic [SET_W-1:0] i_set,
  input node_id_t i_node,
  input logic i_install,
  input logic [WAY_W-1:0] i_install_way,
  input logic i_set_dirty,
  input logic [ROW_W-1:0] i_set_dirty_row,
  input logic i_clear_dirty,
  input logic [ROW_W-1:0] i_clear_dirty_row,
  input logic i_walk_pin,
  input logic [ROW_W-1:0] i_walk_pin_row,
  input logic i_walk_unpin_all
);

  logic hit;
  logic [WAY_W-1:0] hit_way;
  logic hit_dirty;
  logic hit_pinned;
  node_id_t [WAYS-1:0] way_node;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_dirty;
  logic [WAYS-1:0] way_pinned;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic victim_valid;
  logic victim_dirty;
  node_id_t victim_node;
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] dirty;

  imc_mee_ctr_tags #(
    .ENTRIES(ENTRIES)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_clear(i_init_clear),
    .i_rd_valid(i_rd_valid),
    .i_rd_set(i_rd_set),
    .i_valid(i_valid),
    .i_set(i_set),
    .i_node(i_node),
    .o_hit(hit),
    .o_hit_way(hit_way),
    .o_hit_dirty(hit_dirty),
    .o_hit_pinned(hit_pinned),
    .o_way_node(way_node),
    .o_way_valid(way_valid),
    .o_way_dirty(way_dirty),
    .o_way_pinned(way_pinned),
    .o_victim_found(victim_found),
    .o_victim_way(victim_way),
    .o_victim_valid(victim_valid),
    .o_victim_dirty(victim_dirty),
    .o_victim_node(victim_node),
    .i_install(i_install),
    .i_install_way(i_install_way),
    .i_set_dirty(i_set_dirty),
    .i_set_dirty_row(i_set_dirty_row),
    .i_clear_dirty(i_clear_dirty),
    .i_clear_dirty_row(i_clear_dirty_row),
    .i_walk_pin(i_walk_pin),
    .i_walk_pin_row(i_walk_pin_row),
    .i_walk_unpin_all(i_walk_unpin_all),
    .o_valid(valid),
    .o_dirty(dirty)
  );

  // Stage of the decision: the set read in the cycle before
  logic started_r = 1'b0;
  logic read_r;
  logic [SET_W-1:0] read_set_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_rd_valid;
    end
    if (i_rd_valid) read_set_r <= i_rd_set;
  end

  // Count the pinned ways of the decision stage's set
  int unsigned set_pins;

  always_comb begin
    set_pins = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_pinned[way]) set_pins++;
    end
  end

  // Pin grant contract of the pipeline
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n) begin
      assume (i_valid == read_r);
      if (i_valid) assume (i_set == read_set_r);
      if (i_walk_pin) begin
        assume (i_valid && i_walk_pin_row[ROW_W-1:WAY_W] == i_set);
        assume (way_pinned[i_walk_pin_row[WAY_W-1:0]] || set_pins < WAYS - 1);
      end
    end
  end

  // Rows pinned by walks
  logic [ENTRIES-1:0] pinned;

  assign pinned = u_dut.walk_pin_r;

  // No set has all four ways pinned
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int set = 0; set < SETS; set++) assert (!(&pinned[set*WAYS+:WAYS]));
    end
  end

endmodule
