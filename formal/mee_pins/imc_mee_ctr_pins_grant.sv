// Counter cache pin grant harness at the pipeline

module imc_mee_ctr_pins_grant
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter int unsigned ENTRIES = 64,
  parameter int unsigned MSHRS = 2,
  localparam int unsigned SETS = ENTRIES / WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned ROW_W = SET_W + WAY_W,
  localparam int unsigned MSHR_W = $clog2(MSHRS),
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input level_t i_tree_levels,
  input logic i_init_clear,
  input logic i_walk_valid,
  input pipe_op_t i_walk_op,
  input logic i_install_valid,
  input pipe_op_t i_install_op,
  input logic i_flush_valid,
  input logic [ROW_W-1:0] i_flush_row,
  input logic i_replay_valid,
  input pipe_op_t i_replay_op,
  input logic i_leaf_req_valid,
  input ctr_leaf_req_t i_leaf_req,
  input logic i_req_valid,
  input ctr_req_t i_req,
  input logic i_room,
  input logic i_cam_hit,
  input logic [JOB_W-1:0] i_cam_job,
  input logic [JOB_W-1:0] i_free_job,
  input logic i_unpin_all,
  input logic i_walking,
  input logic [COUNT_W-1:0] i_mshr_free_count,
  input logic [MSHR_W-1:0] i_mshr_free_idx,
  input node_body_t i_mshr_install_body,
  input logic i_wb_space,
  input logic [WB_W-1:0] i_wb_slot,
  input logic [ENTRIES-1:0] i_flush_mark
);

  logic walk_grant;
  logic install_grant;
  logic flush_grant;
  logic replay_grant;
  logic leaf_req_ready;
  logic req_ready;
  page_t cam_page;
  logic park;
  logic park_new;
  logic [JOB_W-1:0] park_job;
  page_t park_page;
  client_t park_client;
  logic park_dirty;
  pipe_result_t res;
  logic pc_write;
  logic [JOB_W-1:0] pc_write_job;
  level_t pc_write_level;
  node_ctr_t pc_write_value;
  logic mshr_alloc;
  node_id_t mshr_alloc_node;
  logic [JOB_W-1:0] mshr_alloc_job;
  logic mshr_install;
  logic [MSHR_W-1:0] mshr_install_idx;
  logic wb_alloc;
  node_id_t wb_alloc_node;
  logic wb_alloc_flush;
  logic wb_push;
  logic [WB_W-1:0] wb_push_slot;
  node_body_t wb_push_body;
  node_ctr_t wb_push_nonce;
  logic mark_clear;
  logic [ROW_W-1:0] mark_clear_row;
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] dirty;
  logic rsp_valid;
  ctr_rsp_t rsp;
  logic leaf_rsp_valid;
  ctr_leaf_rsp_t leaf_rsp;
  logic evt_miss;
  logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] root;
  logic busy;

  imc_mee_ctr_pipe #(
    .ENTRIES(ENTRIES),
    .MSHRS(MSHRS)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tree_levels(i_tree_levels),
    .i_init_clear(i_init_clear),
    .i_walk_valid(i_walk_valid),
    .i_walk_op(i_walk_op),
    .i_install_valid(i_install_valid),
    .i_install_op(i_install_op),
    .i_flush_valid(i_flush_valid),
    .i_flush_row(i_flush_row),
    .i_replay_valid(i_replay_valid),
    .i_replay_op(i_replay_op),
    .i_leaf_req_valid(i_leaf_req_valid),
    .i_leaf_req(i_leaf_req),
    .i_req_valid(i_req_valid),
    .i_req(i_req),
    .i_room(i_room),
    .i_cam_hit(i_cam_hit),
    .i_cam_job(i_cam_job),
    .i_free_job(i_free_job),
    .i_unpin_all(i_unpin_all),
    .i_walking(i_walking),
    .i_mshr_free_count(i_mshr_free_count),
    .i_mshr_free_idx(i_mshr_free_idx),
    .i_mshr_install_body(i_mshr_install_body),
    .i_wb_space(i_wb_space),
    .i_wb_slot(i_wb_slot),
    .i_flush_mark(i_flush_mark),
    .o_walk_grant(walk_grant),
    .o_install_grant(install_grant),
    .o_flush_grant(flush_grant),
    .o_replay_grant(replay_grant),
    .o_leaf_req_ready(leaf_req_ready),
    .o_req_ready(req_ready),
    .o_cam_page(cam_page),
    .o_park(park),
    .o_park_new(park_new),
    .o_park_job(park_job),
    .o_park_page(park_page),
    .o_park_client(park_client),
    .o_park_dirty(park_dirty),
    .o_res(res),
    .o_pc_write(pc_write),
    .o_pc_write_job(pc_write_job),
    .o_pc_write_level(pc_write_level),
    .o_pc_write_value(pc_write_value),
    .o_mshr_alloc(mshr_alloc),
    .o_mshr_alloc_node(mshr_alloc_node),
    .o_mshr_alloc_job(mshr_alloc_job),
    .o_mshr_install(mshr_install),
    .o_mshr_install_idx(mshr_install_idx),
    .o_wb_alloc(wb_alloc),
    .o_wb_alloc_node(wb_alloc_node),
    .o_wb_alloc_flush(wb_alloc_flush),
    .o_wb_push(wb_push),
    .o_wb_push_slot(wb_push_slot),
    .o_wb_push_body(wb_push_body),
    .o_wb_push_nonce(wb_push_nonce),
    .o_mark_clear(mark_clear),
    .o_mark_clear_row(mark_clear_row),
    .o_valid(valid),
    .o_dirty(dirty),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .o_leaf_rsp_valid(leaf_rsp_valid),
    .o_leaf_rsp(leaf_rsp),
    .o_evt_miss(evt_miss),
    .o_root(root),
    .o_busy(busy)
  );

  // Pin requests at the tags, with the set state the decision stage read
  logic walk_pin;
  logic [ROW_W-1:0] walk_pin_row;
  logic tags_valid;
  logic [SET_W-1:0] tags_set;
  logic [WAYS-1:0] way_pinned;

  assign walk_pin = u_dut.u_tags.i_walk_pin;
  assign walk_pin_row = u_dut.u_tags.i_walk_pin_row;
  assign tags_valid = u_dut.u_tags.i_valid;
  assign tags_set = u_dut.u_tags.i_set;
  assign way_pinned = u_dut.u_tags.o_way_pinned;

  // Stage of the decision: the set read in the cycle before
  logic started_r = 1'b0;
  logic read_r;
  logic [SET_W-1:0] read_set_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= u_dut.u_tags.i_rd_valid;
    end
    if (u_dut.u_tags.i_rd_valid) read_set_r <= u_dut.u_tags.i_rd_set;
  end

  // Count the pinned ways of the decision stage's set
  int unsigned set_pins;

  always_comb begin
    set_pins = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_pinned[way]) set_pins++;
    end
  end

  // Pin grant contract that the tags task assumes
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && i_rst_n) begin
      assert (tags_valid == read_r);
      if (tags_valid) assert (tags_set == read_set_r);
      if (walk_pin) begin
        assert (tags_valid && walk_pin_row[ROW_W-1:WAY_W] == tags_set);
        assert (way_pinned[walk_pin_row[WAY_W-1:0]] || set_pins < WAYS - 1);
      end
    end
  end

endmodule
