// Counter cache tags and entry state

module imc_mee_ctr_tags
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter int unsigned ENTRIES = 256,
  localparam int unsigned SETS = ENTRIES / WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned ROW_W = SET_W + WAY_W,
  localparam int unsigned TAG_ROW_W = WAYS * $bits(node_id_t)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_clear,

  // Tag read of the first stage
  input logic i_rd_valid,
  input logic [SET_W-1:0] i_rd_set,

  // Set and node of the decision stage
  input logic i_valid,
  input logic [SET_W-1:0] i_set,
  input node_id_t i_node,
  output logic o_hit,
  output logic [WAY_W-1:0] o_hit_way,
  output logic o_hit_dirty,
  output logic o_hit_pinned,
  output node_id_t [WAYS-1:0] o_way_node,
  output logic [WAYS-1:0] o_way_valid,
  output logic [WAYS-1:0] o_way_dirty,
  output logic [WAYS-1:0] o_way_pinned,

  // Victim of the decision stage's set
  output logic o_victim_found,
  output logic [WAY_W-1:0] o_victim_way,
  output logic o_victim_valid,
  output logic o_victim_dirty,
  output node_id_t o_victim_node,

  // Updates of the decision stage
  input logic i_install,
  input logic [WAY_W-1:0] i_install_way,
  input logic i_set_dirty,
  input logic [ROW_W-1:0] i_set_dirty_row,
  input logic i_clear_dirty,
  input logic [ROW_W-1:0] i_clear_dirty_row,
  input logic i_walk_pin,
  input logic [ROW_W-1:0] i_walk_pin_row,
  input logic i_walk_unpin_all,

  // Whole-array views for FLUSH and the checks
  output logic [ENTRIES-1:0] o_valid,
  output logic [ENTRIES-1:0] o_dirty
);

  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] dirty_r;
  logic [ENTRIES-1:0] walk_pin_r;
  logic [SETS-1:0][WAY_W-1:0] next_way_r;

  logic [TAG_ROW_W-1:0] ram_row;
  logic tag_forward_r;
  logic [TAG_ROW_W-1:0] tag_wr_row_r;
  node_id_t [WAYS-1:0] row_nodes;
  node_id_t [WAYS-1:0] new_nodes;
  logic [WAYS-1:0] way_hit;
  logic [WAYS-1:0] candidate;
  logic [WAYS-1:0] free_way;
  logic [WAY_W-1:0] start_way;
  logic tag_we;
  logic [SETS-1:0] read_pick;
  logic [WAY_W-1:0] updated_start_way;
  logic same_set_r;
  logic [WAYS-1:0] stored_valid_r;
  logic [WAYS-1:0] stored_dirty_r;
  logic [WAYS-1:0] stored_walk_pin_r;
  logic [WAY_W-1:0] stored_start_way_r;
  logic [WAYS-1:0] updated_valid_r;
  logic [WAYS-1:0] updated_dirty_r;
  logic [WAYS-1:0] updated_walk_pin_r;
  logic [WAY_W-1:0] updated_start_way_r;
  logic [WAYS-1:0] set_valid;
  logic [WAYS-1:0] set_dirty;
  logic [WAYS-1:0] set_walk_pin;
  logic [WAY_W-1:0] set_start_way;
  logic [WAYS-1:0] stored_valid;
  logic [WAYS-1:0] stored_dirty;
  logic [WAYS-1:0] stored_walk_pin;
  logic [WAYS-1:0] updated_valid;
  logic [WAYS-1:0] updated_dirty;
  logic [WAYS-1:0] updated_walk_pin;

  assign o_valid = valid_r;
  assign o_dirty = dirty_r;

  // Tag rows
  imc_ram_1r1w #(
    .WIDTH(TAG_ROW_W),
    .DEPTH(SETS)
  ) u_tag_ram (
    .i_clk(i_clk),
    .i_re(i_rd_valid),
    .i_raddr(i_rd_set),
    .o_rdata(ram_row),
    .i_we(tag_we),
    .i_waddr(i_set),
    .i_wdata(new_nodes)
  );

  // Take the row written last cycle, which the read of that cycle missed; whether it applies
  // is known when the read goes
  assign row_nodes = tag_forward_r ? tag_wr_row_r : ram_row;

  // Decision stage's copy of its set, with its updates applied
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [ROW_W-1:0] row;
      row = {i_set, WAY_W'(way)};
      updated_valid[way] = set_valid[way];
      updated_dirty[way] = set_dirty[way];
      updated_walk_pin[way] = set_walk_pin[way];
      if (i_install && i_install_way == WAY_W'(way)) begin
        updated_valid[way] = 1'b1;
        updated_dirty[way] = 1'b0;
      end
      if (i_clear_dirty && i_clear_dirty_row == row) updated_dirty[way] = 1'b0;
      if (i_set_dirty && i_set_dirty_row == row) updated_dirty[way] = 1'b1;
      if (i_walk_pin && i_walk_pin_row == row) updated_walk_pin[way] = 1'b1;
      if (i_walk_unpin_all) updated_walk_pin[way] = 1'b0;
    end
    updated_start_way = i_install ? i_install_way + 1'b1 : next_way_r[i_set];
  end

  // Select the stored state through a decoded set, so that each bit of the late set drives a
  // few decoder gates rather than every multiplexer
  always_comb begin
    for (int set = 0; set < SETS; set++) read_pick[set] = (i_rd_set == SET_W'(set));
  end

  always_comb begin
    stored_valid = '0;
    stored_dirty = '0;
    stored_walk_pin = '0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        logic [ROW_W-1:0] row;
        row = {SET_W'(set), WAY_W'(way)};
        stored_valid[way] = stored_valid[way] || (read_pick[set] && valid_r[row]);
        stored_dirty[way] = stored_dirty[way] || (read_pick[set] && dirty_r[row]);
        stored_walk_pin[way] = stored_walk_pin[way] || (read_pick[set] && walk_pin_r[row]);
      end
    end
    if (i_walk_unpin_all) stored_walk_pin = '0;
  end

  // State of the set read in the first stage, so that the decision stage starts from registers.
  // Every update lies in the decision stage's set, so a read of that same set takes the updated
  // copy. Both copies are kept, and the decision stage picks one, which leaves the late read set
  // only the stored state to select.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      same_set_r <= 1'b0;
      stored_valid_r <= '0;
      stored_dirty_r <= '0;
      stored_walk_pin_r <= '0;
      stored_start_way_r <= '0;
      updated_valid_r <= '0;
      updated_dirty_r <= '0;
      updated_walk_pin_r <= '0;
      updated_start_way_r <= '0;
    end else begin
      same_set_r <= i_valid && i_set == i_rd_set;
      stored_valid_r <= stored_valid;
      stored_dirty_r <= stored_dirty;
      stored_walk_pin_r <= stored_walk_pin;
      stored_start_way_r <= next_way_r[i_rd_set];
      updated_valid_r <= updated_valid;
      updated_dirty_r <= updated_dirty;
      updated_walk_pin_r <= updated_walk_pin;
      updated_start_way_r <= updated_start_way;
    end
  end

  assign set_valid = same_set_r ? updated_valid_r : stored_valid_r;
  assign set_dirty = same_set_r ? updated_dirty_r : stored_dirty_r;
  assign set_walk_pin = same_set_r ? updated_walk_pin_r : stored_walk_pin_r;
  assign set_start_way = same_set_r ? updated_start_way_r : stored_start_way_r;

  // Ways of the set
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      o_way_node[way] = row_nodes[way];
      o_way_valid[way] = set_valid[way];
      o_way_dirty[way] = set_dirty[way];
      o_way_pinned[way] = set_walk_pin[way];
      way_hit[way] = set_valid[way] && row_nodes[way] == i_node;
    end
  end

  // Hit
  always_comb begin
    o_hit = |way_hit;
    o_hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_hit[way]) o_hit_way = WAY_W'(way);
    end
    o_hit_dirty  = o_way_dirty[o_hit_way];
    o_hit_pinned = o_way_pinned[o_hit_way];
  end

  // Pick a victim: a free way first, else the next unpinned way in turn
  assign candidate = ~o_way_pinned;
  assign free_way  = candidate & ~o_way_valid;
  assign start_way = set_start_way;

  always_comb begin
    o_victim_found = |candidate;
    o_victim_way   = '0;
    for (int step = WAYS - 1; step >= 0; step--) begin
      logic [WAY_W-1:0] way;
      way = start_way + WAY_W'(step);
      if (candidate[way]) o_victim_way = way;
    end
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (free_way[way]) o_victim_way = WAY_W'(way);
    end
    o_victim_valid = o_way_valid[o_victim_way];
    o_victim_dirty = o_way_dirty[o_victim_way];
    o_victim_node  = row_nodes[o_victim_way];
  end

  // New tag row on an install
  always_comb begin
    new_nodes = row_nodes;
    new_nodes[i_install_way] = i_node;
  end

  assign tag_we = i_install;

  // Remember the row written, for the forward
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_forward_r <= 1'b0;
    end else begin
      tag_forward_r <= tag_we && i_set == i_rd_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_we) tag_wr_row_r <= new_nodes;
  end

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      valid_r <= '0;
      dirty_r <= '0;
      walk_pin_r <= '0;
      next_way_r <= '0;
    end else begin
      if (i_install) begin
        valid_r[{i_set, i_install_way}] <= 1'b1;
        dirty_r[{i_set, i_install_way}] <= 1'b0;
        next_way_r[i_set] <= i_install_way + 1'b1;
      end
      if (i_clear_dirty) dirty_r[i_clear_dirty_row] <= 1'b0;
      if (i_set_dirty) dirty_r[i_set_dirty_row] <= 1'b1;
      if (i_walk_unpin_all) begin
        walk_pin_r <= '0;
      end else if (i_walk_pin) begin
        walk_pin_r[i_walk_pin_row] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [WAYS-1:0] live_valid;
  logic [WAYS-1:0] live_dirty;
  logic [WAYS-1:0] live_walk_pin;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      live_valid[way] = valid_r[{i_set, WAY_W'(way)}];
      live_dirty[way] = dirty_r[{i_set, WAY_W'(way)}];
      live_walk_pin[way] = walk_pin_r[{i_set, WAY_W'(way)}];
    end
  end

  a_state_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> set_valid == live_valid && set_dirty == live_dirty
                && set_walk_pin == live_walk_pin && set_start_way == next_way_r[i_set])
  else $error("registered set state differs from the entries");

  // Pins per set, counted over every set
  logic [SETS-1:0] set_over_pinned;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      int unsigned pinned;
      pinned = 0;
      for (int way = 0; way < WAYS; way++) begin
        logic [ROW_W-1:0] row;
        row = {SET_W'(set), WAY_W'(way)};
        if (walk_pin_r[row]) pinned++;
      end
      set_over_pinned[set] = (pinned > WAYS - 1);
    end
  end

  a_pin_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_over_pinned == '0)
  else $error("more than three ways of a set pinned");

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_install |-> !o_way_pinned[i_install_way])
  else $error("install over a pinned way");

  a_install_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_install |-> o_victim_found)
  else $error("install without a victim");

  a_install_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_install |-> !o_hit)
  else $error("install of a node already cached");

  a_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(way_hit))
  else $error("two ways hold one node");

  a_pinned_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_pin_r & ~valid_r) == '0)
  else $error("pin on an empty entry");
`endif

endmodule
