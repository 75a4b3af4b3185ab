// Counter cache lookup and update pipeline

module imc_mee_ctr_pipe
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter int unsigned ENTRIES = 256,
  parameter int unsigned MSHRS = 16,
  localparam int unsigned SETS = ENTRIES / WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned ROW_W = SET_W + WAY_W,
  localparam int unsigned MSHR_W = $clog2(MSHRS),
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1),
  localparam int unsigned FORWARD_COPIES = 8,
  localparam int unsigned FORWARD_SLICE = (ENTRY_W + FORWARD_COPIES - 1) / FORWARD_COPIES
) (
  input logic   i_clk,
  input logic   i_rst_n,
  input level_t i_tree_levels,
  // Only the assertions read INIT_DONE
  input logic   i_init_done,
  input logic   i_init_clear,

  // Sources, highest priority first
  input logic i_walk_valid,
  input pipe_op_t i_walk_op,
  output logic o_walk_grant,
  input logic i_install_valid,
  input pipe_op_t i_install_op,
  output logic o_install_grant,
  input logic i_flush_valid,
  input logic [ROW_W-1:0] i_flush_row,
  output logic o_flush_grant,
  input logic i_replay_valid,
  input pipe_op_t i_replay_op,
  output logic o_replay_grant,
  input logic i_leaf_req_valid,
  input ctr_leaf_req_t i_leaf_req,
  output logic o_leaf_req_ready,
  input logic i_req_valid,
  input ctr_req_t i_req,
  output logic o_req_ready,
  input logic i_room,

  // Walks
  output page_t o_cam_page,
  input logic i_cam_hit,
  input logic [JOB_W-1:0] i_cam_job,
  input logic [JOB_W-1:0] i_free_job,
  output logic o_park,
  output logic o_park_new,
  output logic [JOB_W-1:0] o_park_job,
  output page_t o_park_page,
  output client_t o_park_client,
  output logic o_park_dirty,
  output pipe_result_t o_res,
  output logic o_pc_write,
  output logic [JOB_W-1:0] o_pc_write_job,
  output level_t o_pc_write_level,
  output node_ctr_t o_pc_write_value,
  input logic i_unpin_all,
  input logic i_walking,

  // MSHRs
  input logic [COUNT_W-1:0] i_mshr_free_count,
  input logic [MSHR_W-1:0] i_mshr_free_idx,
  output logic o_mshr_alloc,
  output node_id_t o_mshr_alloc_node,
  output logic [JOB_W-1:0] o_mshr_alloc_job,
  output logic o_mshr_install,
  output logic [MSHR_W-1:0] o_mshr_install_idx,
  input node_body_t i_mshr_install_body,

  // Write-back queue
  input logic i_wb_space,
  input logic [WB_W-1:0] i_wb_slot,
  output logic o_wb_alloc,
  output node_id_t o_wb_alloc_node,
  output logic o_wb_alloc_flush,
  output logic o_wb_push,
  output logic [WB_W-1:0] o_wb_push_slot,
  output node_body_t o_wb_push_body,
  output node_ctr_t o_wb_push_nonce,

  // FLUSH marks
  input logic [ENTRIES-1:0] i_flush_mark,
  output logic o_mark_clear,
  output logic [ROW_W-1:0] o_mark_clear_row,
  output logic [ENTRIES-1:0] o_valid,
  output logic [ENTRIES-1:0] o_dirty,

  // Answers
  output logic o_rsp_valid,
  output ctr_rsp_t o_rsp,
  output logic o_leaf_rsp_valid,
  output ctr_leaf_rsp_t o_leaf_rsp,
  output logic o_evt_miss,
  output logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] o_root,
  output logic o_busy
);

  // What the last stage does with an operation
  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_SERVE   = 3'd1,
    ACT_MISS    = 3'd2,
    ACT_FAIL    = 3'd3,
    ACT_PC      = 3'd4,
    ACT_STEP    = 3'd5,
    ACT_INSTALL = 3'd6,
    ACT_FLUSH   = 3'd7
  } action_e;

  // First stage
  pipe_op_t a_op;
  logic a_valid;
  logic [SET_W-1:0] a_set;
  logic higher_leaf;
  logic higher_req;

  // Decision stage
  logic b_valid_r;
  pipe_op_t b_op_r;
  logic [SET_W-1:0] b_set_r;
  logic b_hit;
  logic [WAY_W-1:0] b_hit_way;
  logic b_hit_dirty;
  logic b_hit_pinned;
  node_id_t [WAYS-1:0] b_way_node;
  logic [WAYS-1:0] b_way_valid;
  logic [WAYS-1:0] b_way_dirty;
  logic [WAYS-1:0] b_way_pinned;
  logic b_victim_found;
  logic [WAY_W-1:0] b_victim_way;
  logic b_victim_valid;
  logic b_victim_dirty;
  node_id_t b_victim_node;
  logic b_pin_room;
  logic b_is_root;
  logic [ROW_W-1:0] b_row;
  action_e b_action;
  logic b_write;
  logic b_read;
  logic b_wb;
  logic b_install;
  logic b_set_dirty;
  logic b_clear_dirty;
  logic b_walk_pin;
  logic [WAY_W-1:0] b_flush_way;

  // Last stage
  logic c_valid_r;
  client_t c_client_r;
  logic [ROOT_IDX_W-1:0] c_child_r;
  level_t c_level_r;
  logic [JOB_W-1:0] c_job_r;
  logic c_top_r;
  node_ctr_t c_nonce_r;
  ctr_status_e c_fail_status_r;
  action_e c_action_r;
  logic [ROW_W-1:0] c_row_r;
  logic c_write_r;
  logic c_wb_r;
  logic [WB_W-1:0] c_wb_slot_r;
  logic c_root_r;
  logic [FORWARD_COPIES-1:0] c_forward_r;
  logic [ENTRY_W-1:0] ram_rdata;
  logic [ENTRY_W-1:0] c_entry;
  node_body_t c_body;
  leaf_body_t c_leaf;
  node_ctr_t c_nonce;
  logic [ENTRY_W-1:0] c_wdata;
  logic c_we;
  minor_t c_minor;
  logic c_overflow;
  leaf_body_t c_new_leaf;
  node_body_t c_new_node;
  node_ctr_t c_step_value;
  node_ctr_t step_value_r;
  logic wr_valid_r;
  logic [ENTRY_W-1:0] wr_data_r;
  node_ctr_t root_value;
  node_ctr_t root_inc_value;
  logic root_inc;

  // Pick the operation of this cycle
  assign higher_leaf = i_walk_valid || i_install_valid || i_flush_valid || i_replay_valid;
  assign higher_req = higher_leaf || i_leaf_req_valid;
  assign o_walk_grant = i_walk_valid;
  assign o_install_grant = i_install_valid && !i_walk_valid;
  assign o_flush_grant = i_flush_valid && !i_walk_valid && !i_install_valid;
  assign o_replay_grant = i_replay_valid && !i_walk_valid && !i_install_valid && !i_flush_valid;
  assign o_leaf_req_ready = !higher_leaf && i_room;
  assign o_req_ready = !higher_req && i_room;

  always_comb begin
    a_op = '0;
    a_valid = 1'b1;
    if (i_walk_valid) begin
      a_op = i_walk_op;
    end else if (i_install_valid) begin
      a_op = i_install_op;
    end else if (i_flush_valid) begin
      a_op.kind = PK_FLUSH;
      a_op.row  = MAX_ROW_W'(i_flush_row);
    end else if (i_replay_valid) begin
      a_op = i_replay_op;
    end else if (i_leaf_req_valid && o_leaf_req_ready) begin
      a_op.kind = PK_CLIENT;
      a_op.client.leaf_port = 1'b1;
      a_op.client.slot = i_leaf_req.slot;
      a_op.client.leaf_kind = i_leaf_req.kind;
      a_op.node.index = i_leaf_req.page;
    end else if (i_req_valid && o_req_ready) begin
      a_op.kind = PK_CLIENT;
      a_op.client.op = i_req.op;
      a_op.client.inc = (i_req.kind == CTR_INC);
      a_op.client.line = i_req.line;
      a_op.node.index = i_req.page;
    end else begin
      a_valid = 1'b0;
    end
  end

  // Pick the set straight from the sources, so the late walk valids only steer the last
  // choices. The walks give the sets of their own operations, which they have before the nodes.
  always_comb begin
    node_id_t leaf;
    leaf = '0;
    leaf.index = (i_leaf_req_valid && i_room) ? i_leaf_req.page : i_req.page;
    if (i_walk_valid) a_set = SET_W'(i_walk_op.set);
    else if (i_install_valid) a_set = SET_W'(i_install_op.set);
    else if (i_flush_valid) a_set = SET_W'(i_flush_row >> WAY_W);
    else if (i_replay_valid) a_set = SET_W'(node_set(i_replay_op.node, SET_W));
    else if ((i_leaf_req_valid || i_req_valid) && i_room) a_set = SET_W'(node_set(leaf, SET_W));
    else a_set = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid) begin
      b_op_r  <= a_op;
      b_set_r <= a_set;
    end
  end

  // Tags and entry state
  imc_mee_ctr_tags #(
    .ENTRIES(ENTRIES)
  ) u_tags (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_clear(i_init_clear),
    .i_rd_valid(a_valid),
    .i_rd_set(a_set),
    .i_valid(b_valid_r),
    .i_set(b_set_r),
    .i_node(b_op_r.node),
    .o_hit(b_hit),
    .o_hit_way(b_hit_way),
    .o_hit_dirty(b_hit_dirty),
    .o_hit_pinned(b_hit_pinned),
    .o_way_node(b_way_node),
    .o_way_valid(b_way_valid),
    .o_way_dirty(b_way_dirty),
    .o_way_pinned(b_way_pinned),
    .o_victim_found(b_victim_found),
    .o_victim_way(b_victim_way),
    .o_victim_valid(b_victim_valid),
    .o_victim_dirty(b_victim_dirty),
    .o_victim_node(b_victim_node),
    .i_install(b_install),
    .i_install_way(b_victim_way),
    .i_set_dirty(b_set_dirty),
    .i_set_dirty_row(b_row),
    .i_clear_dirty(b_clear_dirty),
    .i_clear_dirty_row(b_row),
    .i_walk_pin(b_walk_pin),
    .i_walk_pin_row(b_row),
    .i_walk_unpin_all(i_unpin_all),
    .o_valid(o_valid),
    .o_dirty(o_dirty)
  );

  // A new pin needs a set with at most two pinned ways
  always_comb begin
    int unsigned pinned;
    pinned = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (b_way_pinned[way]) pinned++;
    end
    b_pin_room = b_hit_pinned || pinned < WAYS - 1;
  end

  assign b_is_root   = (b_op_r.node.level == i_tree_levels + 1'b1);
  assign b_flush_way = WAY_W'(b_op_r.row);
  assign o_cam_page  = b_op_r.node.index;

  // Decide
  always_comb begin
    logic leaf_port;
    logic inc;
    logic leaf_bump;
    logic leaf_drop;
    logic needs_dirty;
    logic serve;
    leaf_port = b_op_r.client.leaf_port;
    inc = !leaf_port && b_op_r.client.inc;
    leaf_bump = leaf_port && b_op_r.client.leaf_kind == CTR_LEAF_BUMP;
    leaf_drop = leaf_port && b_op_r.client.leaf_kind == CTR_LEAF_DROP;
    needs_dirty = leaf_bump || inc;

    b_action = ACT_NONE;
    b_row = {b_set_r, b_hit_way};
    b_read = 1'b0;
    b_write = 1'b0;
    b_wb = 1'b0;
    b_install = 1'b0;
    b_set_dirty = 1'b0;
    b_clear_dirty = 1'b0;
    b_walk_pin = 1'b0;
    o_park = 1'b0;
    o_park_dirty = needs_dirty;
    o_mshr_alloc = 1'b0;
    o_mshr_install = 1'b0;
    o_wb_alloc = 1'b0;
    o_wb_alloc_node = b_victim_node;
    o_wb_alloc_flush = i_flush_mark[{b_set_r, b_victim_way}];
    o_mark_clear = 1'b0;
    o_mark_clear_row = {b_set_r, b_victim_way};
    o_res = '0;
    o_res.kind = b_op_r.kind;
    o_res.job = b_op_r.job;
    o_res.dirty = b_hit_dirty;
    o_res.mshr = MAX_MSHR_W'(i_mshr_free_idx);
    o_res.want_dirty = needs_dirty;
    serve = 1'b0;

    if (b_valid_r) begin
      case (b_op_r.kind)
        PK_CLIENT, PK_REPLAY: begin
          o_res.valid = (b_op_r.kind == PK_REPLAY);
          o_res.res   = RES_DONE;
          // Answer a drop at once, even while a walk holds its page, since it changes nothing
          if (b_op_r.kind == PK_REPLAY && b_op_r.fail) begin
            b_action = ACT_FAIL;
          end else if (leaf_drop) begin
            b_action = ACT_SERVE;
          end else if (b_op_r.kind == PK_CLIENT && i_cam_hit) begin
            o_park   = 1'b1;
            b_action = leaf_port || inc ? ACT_NONE : ACT_MISS;
          end else begin
            serve = b_hit && (!needs_dirty || b_hit_dirty);
            if (serve) begin
              b_action = ACT_SERVE;
              b_read   = 1'b1;
              b_write  = needs_dirty;
            end else if (b_op_r.kind == PK_REPLAY) begin
              o_res.res = RES_REJECT;
            end else begin
              o_park   = 1'b1;
              b_action = leaf_port || inc ? ACT_NONE : ACT_MISS;
            end
          end
        end

        PK_PROBE: begin
          o_res.valid = 1'b1;
          if (b_is_root) begin
            o_res.res = RES_ROOT;
            b_action  = ACT_PC;
          end else if (b_hit) begin
            b_read   = 1'b1;
            b_action = (b_op_r.node.level != '0) ? ACT_PC : ACT_NONE;
            if (b_op_r.pin && !b_pin_room) begin
              o_res.res = RES_PIN_OUT;
            end else begin
              o_res.res  = RES_HIT;
              b_walk_pin = b_op_r.pin;
            end
          end else if (b_op_r.alloc) begin
            o_res.res = RES_FETCH;
            o_mshr_alloc = 1'b1;
          end else begin
            o_res.res = RES_MISS;
          end
        end

        PK_STEP: begin
          o_res.valid = 1'b1;
          o_res.res = RES_DONE;
          b_action = ACT_STEP;
          if (!b_is_root) begin
            b_read = 1'b1;
            b_write = 1'b1;
            b_set_dirty = 1'b1;
          end
        end

        PK_INSTALL: begin
          o_res.valid = 1'b1;
          b_row = {b_set_r, b_victim_way};
          if (!b_victim_found || (b_victim_valid && b_victim_dirty && !i_wb_space)) begin
            o_res.res = RES_RETRY;
          end else begin
            o_res.res = RES_DONE;
            b_action = ACT_INSTALL;
            b_install = 1'b1;
            b_write = 1'b1;
            o_mshr_install = 1'b1;
            if (b_victim_valid && b_victim_dirty) begin
              b_read = 1'b1;
              b_wb = 1'b1;
              o_wb_alloc = 1'b1;
              o_mark_clear = 1'b1;
            end
          end
        end

        PK_FLUSH: begin
          b_row = ROW_W'(b_op_r.row);
          o_mark_clear_row = ROW_W'(b_op_r.row);
          o_wb_alloc_node = b_way_node[b_flush_way];
          o_wb_alloc_flush = 1'b1;
          if (b_way_valid[b_flush_way] && b_way_dirty[b_flush_way]
              && i_flush_mark[ROW_W'(b_op_r.row)]) begin
            // A node pinned by a walk may be about to change under its nonce; it waits
            if (i_wb_space && !b_way_pinned[b_flush_way]) begin
              b_action = ACT_FLUSH;
              b_read = 1'b1;
              b_wb = 1'b1;
              b_clear_dirty = 1'b1;
              o_wb_alloc = 1'b1;
              o_mark_clear = 1'b1;
            end
          end else begin
            o_mark_clear = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // The walk a request would park on is known before the tag compare, so only the park
  // enable waits for the hit
  assign o_park_new = !i_cam_hit;
  assign o_park_job = i_cam_hit ? i_cam_job : i_free_job;
  assign o_park_page = b_op_r.node.index;
  assign o_park_client = b_op_r.client;
  assign o_mshr_alloc_node = b_op_r.node;
  assign o_mshr_alloc_job = b_op_r.job;
  assign o_mshr_install_idx = MSHR_W'(b_op_r.mshr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_action_r <= ACT_NONE;
      c_write_r <= 1'b0;
      c_wb_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
      c_action_r <= b_valid_r ? b_action : ACT_NONE;
      c_write_r <= b_valid_r && b_write;
      c_wb_r <= b_valid_r && b_wb;
    end
  end


  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_client_r <= b_op_r.client;
      c_child_r <= b_op_r.child;
      c_level_r <= b_op_r.node.level;
      c_job_r <= b_op_r.job;
      c_top_r <= b_op_r.top;
      c_nonce_r <= b_op_r.nonce;
      c_fail_status_r <= b_op_r.fail_status;
      c_row_r <= b_row;
      c_wb_slot_r <= i_wb_slot;
      c_root_r <= b_is_root;
    end
  end

  // Entry bodies with their nonces
  imc_ram_1r1w #(
    .WIDTH(ENTRY_W),
    .DEPTH(ENTRIES)
  ) u_entry_ram (
    .i_clk(i_clk),
    .i_re(b_valid_r && b_read),
    .i_raddr(b_row),
    .o_rdata(ram_rdata),
    .i_we(c_we),
    .i_waddr(c_row_r),
    .i_wdata(c_wdata)
  );

  // Take the row written last cycle, which the read of that cycle missed. The choice is made a
  // cycle early, as the last stage keeps its row while the decision stage is empty, and is held
  // in copies that each steer a slice of the entry, to keep the select's load small.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_forward_r <= '0;
    end else begin
      c_forward_r <= {FORWARD_COPIES{c_we && (!b_valid_r || b_row == c_row_r)}};
    end
  end

  always_comb begin
    for (int position = 0; position < ENTRY_W; position++) begin
      c_entry[position] = c_forward_r[position/FORWARD_SLICE] ? wr_data_r[position]
                                                              : ram_rdata[position];
    end
  end
  assign c_body = c_entry[BODY_W-1:0];
  assign c_leaf = c_entry[BODY_W-1:0];
  assign c_nonce = c_entry[ENTRY_W-1:BODY_W];
  assign c_minor = c_leaf.minors[c_client_r.line];
  assign c_overflow = (c_minor == minor_t'(MINOR_MAX));

  // Root counters
  imc_mee_ctr_root u_root (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_clear(i_init_clear),
    .i_idx(c_child_r),
    .o_value(root_value),
    .i_inc(root_inc),
    .o_inc_value(root_inc_value),
    .o_root(o_root)
  );

  assign root_inc = c_action_r == ACT_STEP && c_root_r;

  // New leaf after an increment or a bump
  always_comb begin
    c_new_leaf = c_leaf;
    if (c_client_r.leaf_port) begin
      c_new_leaf.major  = MAJOR_W'(count_up(COUNTER_W'(c_leaf.major)));
      c_new_leaf.minors = '0;
    end else begin
      c_new_leaf.minors[c_client_r.line] = c_minor + 1'b1;
    end
  end

  // Node after a step: the dirty ancestor counts its child up, and the child takes that count
  // as its nonce with its body unchanged
  always_comb begin
    c_new_node = c_body;
    if (c_top_r) begin
      c_new_node[c_child_r[2:0]] = NODE_CTR_W'(count_up(COUNTER_W'(c_body[c_child_r[2:0]])));
    end
  end

  assign c_step_value = c_root_r ? root_inc_value : c_new_node[c_child_r[2:0]];

  // Writes of the last stage
  always_comb begin
    c_we = 1'b0;
    c_wdata = c_entry;
    case (c_action_r)
      ACT_SERVE: begin
        c_we = c_write_r && !(c_client_r.inc && c_overflow);
        c_wdata = {c_nonce, BODY_W'(c_new_leaf)};
      end
      ACT_STEP: begin
        c_we = c_write_r;
        c_wdata = {c_top_r ? c_nonce : step_value_r, BODY_W'(c_new_node)};
      end
      ACT_INSTALL: begin
        c_we = 1'b1;
        c_wdata = {c_nonce_r, BODY_W'(i_mshr_install_body)};
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= c_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_we) wr_data_r <= c_wdata;
    if (c_action_r == ACT_STEP && c_top_r) step_value_r <= c_step_value;
  end

  // Victim and FLUSH copies to the write-back queue
  assign o_wb_push = c_wb_r;
  assign o_wb_push_slot = c_wb_slot_r;
  assign o_wb_push_body = c_body;
  assign o_wb_push_nonce = c_nonce;

  // Parent counters for the walks
  assign o_pc_write = c_action_r == ACT_PC;
  assign o_pc_write_job = c_job_r;
  assign o_pc_write_level = c_level_r - 1'b1;
  assign o_pc_write_value = c_root_r ? root_value : c_body[c_child_r[2:0]];

  // Answers
  always_comb begin
    o_rsp_valid = 1'b0;
    o_rsp = '0;
    o_rsp.op = c_client_r.op;
    o_leaf_rsp_valid = 1'b0;
    o_leaf_rsp = '0;
    o_leaf_rsp.slot = c_client_r.slot;
    o_leaf_rsp.leaf = c_leaf;
    o_evt_miss = 1'b0;
    case (c_action_r)
      ACT_SERVE: begin
        if (c_client_r.leaf_port) begin
          o_leaf_rsp_valid  = 1'b1;
          o_leaf_rsp.status = CTR_OK;
          if (c_client_r.leaf_kind == CTR_LEAF_BUMP) o_leaf_rsp.leaf = c_new_leaf;
          if (c_client_r.leaf_kind == CTR_LEAF_DROP) o_leaf_rsp.leaf = '0;
        end else begin
          o_rsp_valid = 1'b1;
          o_rsp.ctr.major = c_leaf.major;
          if (c_client_r.inc && c_overflow) begin
            o_rsp.status = CTR_OVERFLOW;
            o_rsp.ctr.minor = c_minor;
          end else begin
            o_rsp.status = CTR_OK;
            o_rsp.ctr.minor = c_client_r.inc ? c_minor + 1'b1 : c_minor;
          end
        end
      end
      ACT_MISS: begin
        o_rsp_valid  = 1'b1;
        o_rsp.status = CTR_MISS;
        o_evt_miss   = 1'b1;
      end
      ACT_FAIL: begin
        o_rsp_valid = !c_client_r.leaf_port;
        o_leaf_rsp_valid = c_client_r.leaf_port;
        o_rsp.status = c_fail_status_r;
        o_leaf_rsp.status = c_fail_status_r;
        o_leaf_rsp.leaf = '0;
      end
      default: ;
    endcase
  end

  assign o_busy = b_valid_r || c_valid_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_walk_grant,
        o_install_grant,
        o_flush_grant,
        o_replay_grant,
        i_leaf_req_valid && o_leaf_req_ready,
        i_req_valid && o_req_ready
      }
  ))
  else $error("two operations granted in one cycle");
  a_walk_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r && b_op_r.kind inside {PK_PROBE, PK_STEP, PK_INSTALL}
    |-> b_op_r.set == MAX_SET_W'(node_set(
      b_op_r.node, MAX_SET_W
  )))
  else $error("set of a walk operation differs from its node's");
  a_row_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> b_row[ROW_W-1:WAY_W] == b_set_r)
  else $error("decision stage row outside its set");
  a_step_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r && b_op_r.kind == PK_STEP && !b_is_root |-> b_hit && b_way_pinned[b_hit_way])
  else $error("walk step on a node that is not cached and pinned");
  a_step_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r && b_op_r.kind == PK_STEP |-> i_walking)
  else $error("walk step without the token");
  a_probe_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mshr_alloc |-> i_mshr_free_count != '0)
  else $error("probe found no free MSHR");
  a_park_existing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_park && !o_park_new |-> b_op_r.kind == PK_CLIENT)
  else $error("replay parked on its own walk again");
  a_wb_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_alloc |-> i_wb_space)
  else $error("write-back without a free slot");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_set_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> b_valid_r == $past(
      a_valid
  ) && (!b_valid_r || b_set_r == $past(
      a_set
  )))
  else $error("decision stage holds a set that was not read");
  a_pin_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_walk_pin |-> b_valid_r && b_row[ROW_W-1:WAY_W] == b_set_r
                   && (b_way_pinned[b_row[WAY_W-1:0]] || $countones(
      b_way_pinned
  ) < WAYS - 1))
  else $error("pin granted in a set with three pinned ways");

  // Shadow of the entries as the last stage leaves them. Outside a dirtying walk, every
  // cached node's nonce equals the counter that its cached parent, or the root, holds for it.
  // The rule holds only while INIT_DONE is set, because a new DATA_PAGES written while the
  // engine is disabled can change TREE_LEVELS under nodes of the old tree, which stay cached
  // and unused until KEY_LOAD drops them.
  node_id_t c_node_r;
  node_id_t shadow_node[ENTRIES];
  logic [ENTRIES-1:0] shadow_valid;
  logic [ENTRY_W-1:0] shadow_entry[ENTRIES];
  logic [ROW_W-1:0] check_row;
  logic walking_q;
  logic check_known;
  node_ctr_t check_nonce;
  node_ctr_t check_expected;

  always_ff @(posedge i_clk) begin
    if (b_valid_r) c_node_r <= b_op_r.node;
    if (c_action_r == ACT_INSTALL) shadow_node[c_row_r] <= c_node_r;
    if (c_we) shadow_entry[c_row_r] <= c_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      shadow_valid <= '0;
      check_row <= '0;
      walking_q <= 1'b0;
    end else begin
      if (c_action_r == ACT_INSTALL) shadow_valid[c_row_r] <= 1'b1;
      check_row <= check_row + 1'b1;
      walking_q <= i_walking;
    end
  end

  // Counter for the checked entry, from its cached parent or the root
  always_comb begin
    node_id_t node;
    node_id_t parent;
    logic [SET_W-1:0] parent_set;
    node = shadow_node[check_row];
    parent.level = node.level + 1'b1;
    parent.index = node.index >> 3;
    parent_set = SET_W'(node_set(parent, SET_W));
    check_nonce = shadow_entry[check_row][ENTRY_W-1:BODY_W];
    check_known = 1'b0;
    check_expected = '0;
    if (node.level == i_tree_levels) begin
      check_known = 1'b1;
      check_expected = o_root[ROOT_IDX_W'(node.index)];
    end else begin
      for (int way = 0; way < WAYS; way++) begin
        if (shadow_valid[{parent_set, WAY_W'(way)}]
            && shadow_node[{parent_set, WAY_W'(way)}] == parent) begin
          check_known = 1'b1;
          check_expected = shadow_entry[{
            parent_set, WAY_W'(way)
          }][NODE_CTR_W*node.index[2:0]+:NODE_CTR_W];
        end
      end
    end
  end

  // Row of the last write, for the forward check
  logic [ROW_W-1:0] wr_row_r;

  always_ff @(posedge i_clk) begin
    if (c_we) wr_row_r <= c_row_r;
  end

  a_same_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_forward_r == {FORWARD_COPIES{wr_valid_r && wr_row_r == c_row_r}})
  else $error("registered forward compare differs from the rows");

  // Every copy for the write-back queue is the entry's newest image, and a served change
  // never lands on a clean entry, so a FLUSH that cleared dirty cannot miss an increment
  a_wb_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_push |-> {o_wb_push_nonce, o_wb_push_body} == shadow_entry[c_row_r])
  else $error("write-back copy differs from the entry's newest image");
  a_serve_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_we && c_action_r == ACT_SERVE |-> o_dirty[c_row_r])
  else $error("change written to a clean entry");

  a_nonce_parent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_done && !i_walking && !walking_q && shadow_valid[check_row] && check_known
    |-> check_nonce == check_expected)
  else $error("nonce of a cached node differs from its parent's counter");
`endif

endmodule
