// Counter cache and tree walker

module imc_mee_ctr_cache
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter  int unsigned ENTRIES = 256,
  parameter  int unsigned MSHRS   = 16,
  localparam int unsigned ROW_W   = $clog2(ENTRIES),
  localparam int unsigned MSHR_W  = $clog2(MSHRS),
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,

  // Counter requests of the upstream unit
  input logic i_req_valid,
  input ctr_req_t i_req,
  output logic o_req_ready,
  output logic o_rsp_valid,
  output ctr_rsp_t o_rsp,

  // Leaf requests of the re-encryption engine
  input logic i_leaf_req_valid,
  input ctr_leaf_req_t i_leaf_req,
  output logic o_leaf_req_ready,
  output logic o_leaf_rsp_valid,
  output ctr_leaf_rsp_t o_leaf_rsp,

  // AES engine
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  input aes_rsp_t i_aes_rsp,

  // Downstream master
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,

  // Commands
  input  logic i_init_clear,
  input  logic i_flush_start,
  output logic o_flush_done,
  output logic o_flush_error,

  output logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] o_root,
  output err_rpt_t o_err_rd,
  output err_rpt_t o_err_wr,
  output logic o_evt_miss,
  output logic o_idle
);

  // Pipeline sources
  logic walk_valid;
  pipe_op_t walk_op;
  logic walk_grant;
  logic install_valid;
  pipe_op_t install_op;
  logic install_grant;
  logic flush_valid;
  logic [ROW_W-1:0] flush_row;
  logic flush_grant;
  logic replay_valid;
  pipe_op_t replay_op;
  logic replay_grant;
  logic room;

  // Walks
  page_t cam_page;
  logic cam_hit;
  logic [JOB_W-1:0] cam_job;
  logic [JOB_W-1:0] free_job;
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
  logic unpin_all;
  logic walking;
  logic walk_idle;

  // MSHRs
  logic [COUNT_W-1:0] mshr_free_count;
  logic [MSHR_W-1:0] mshr_free_idx;
  logic mshr_alloc;
  node_id_t mshr_alloc_node;
  logic [JOB_W-1:0] mshr_alloc_job;
  logic mshr_install;
  logic [MSHR_W-1:0] mshr_install_idx;
  node_body_t mshr_install_body;
  page_t path_page;
  logic path_busy;
  node_id_t wb_cam_node;
  logic wb_cam_hit;
  logic arrive;
  logic [JOB_W-1:0] arrive_job;
  level_t arrive_level;
  node_body_t arrive_body;
  logic [JOBS-1:0][PATH_NODES-1:0] pc_pick;
  node_ctr_t pc;
  logic pc_valid;
  logic [MSHRS-1:0] resolved;
  logic [MSHRS-1:0] read_error;
  logic [MSHRS-1:0] match;
  logic [MSHRS-1:0] release_mshr;
  logic [JOB_W-1:0] release_job;
  logic mshr_busy;
  logic fill_aes_valid;
  aes_req_t fill_aes_req;
  logic fill_aes_grant;

  // Write-back queue and FLUSH
  logic wb_space;
  logic [WB_W-1:0] wb_slot;
  logic wb_alloc;
  node_id_t wb_alloc_node;
  logic wb_alloc_flush;
  logic wb_push;
  logic [WB_W-1:0] wb_push_slot;
  node_body_t wb_push_body;
  node_ctr_t wb_push_nonce;
  logic wb_aes_valid;
  aes_req_t wb_aes_req;
  logic wb_aes_grant;
  logic wb_flush_busy;
  logic wb_flush_error;
  logic wb_empty;
  logic [ENTRIES-1:0] flush_mark;
  logic mark_clear;
  logic [ROW_W-1:0] mark_clear_row;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_dirty;
  logic flush_active;
  logic pipe_busy;

  // Lookup and update pipeline
  imc_mee_ctr_pipe #(
    .ENTRIES(ENTRIES),
    .MSHRS  (MSHRS)
  ) u_pipe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tree_levels(i_cfg.tree_levels),
    .i_init_done(i_cfg.init_done),
    .i_init_clear(i_init_clear),
    .i_walk_valid(walk_valid),
    .i_walk_op(walk_op),
    .o_walk_grant(walk_grant),
    .i_install_valid(install_valid),
    .i_install_op(install_op),
    .o_install_grant(install_grant),
    .i_flush_valid(flush_valid),
    .i_flush_row(flush_row),
    .o_flush_grant(flush_grant),
    .i_replay_valid(replay_valid),
    .i_replay_op(replay_op),
    .o_replay_grant(replay_grant),
    .i_leaf_req_valid(i_leaf_req_valid),
    .i_leaf_req(i_leaf_req),
    .o_leaf_req_ready(o_leaf_req_ready),
    .i_req_valid(i_req_valid),
    .i_req(i_req),
    .o_req_ready(o_req_ready),
    .i_room(room),
    .o_cam_page(cam_page),
    .i_cam_hit(cam_hit),
    .i_cam_job(cam_job),
    .i_free_job(free_job),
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
    .i_unpin_all(unpin_all),
    .i_walking(walking),
    .i_mshr_free_count(mshr_free_count),
    .i_mshr_free_idx(mshr_free_idx),
    .o_mshr_alloc(mshr_alloc),
    .o_mshr_alloc_node(mshr_alloc_node),
    .o_mshr_alloc_job(mshr_alloc_job),
    .o_mshr_install(mshr_install),
    .o_mshr_install_idx(mshr_install_idx),
    .i_mshr_install_body(mshr_install_body),
    .i_wb_space(wb_space),
    .i_wb_slot(wb_slot),
    .o_wb_alloc(wb_alloc),
    .o_wb_alloc_node(wb_alloc_node),
    .o_wb_alloc_flush(wb_alloc_flush),
    .o_wb_push(wb_push),
    .o_wb_push_slot(wb_push_slot),
    .o_wb_push_body(wb_push_body),
    .o_wb_push_nonce(wb_push_nonce),
    .i_flush_mark(flush_mark),
    .o_mark_clear(mark_clear),
    .o_mark_clear_row(mark_clear_row),
    .o_valid(entry_valid),
    .o_dirty(entry_dirty),
    .o_rsp_valid(o_rsp_valid),
    .o_rsp(o_rsp),
    .o_leaf_rsp_valid(o_leaf_rsp_valid),
    .o_leaf_rsp(o_leaf_rsp),
    .o_evt_miss(o_evt_miss),
    .o_root(o_root),
    .o_busy(pipe_busy)
  );

  // Walks and waiting requests
  imc_mee_ctr_walk #(
    .MSHRS(MSHRS)
  ) u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_cam_page(cam_page),
    .o_cam_hit(cam_hit),
    .o_cam_job(cam_job),
    .o_free_job(free_job),
    .o_room(room),
    .i_park(park),
    .i_park_new(park_new),
    .i_park_job(park_job),
    .i_park_page(park_page),
    .i_park_client(park_client),
    .i_park_dirty(park_dirty),
    .i_res(res),
    .i_pc_write(pc_write),
    .i_pc_write_job(pc_write_job),
    .i_pc_write_level(pc_write_level),
    .i_pc_write_value(pc_write_value),
    .i_arrive(arrive),
    .i_arrive_job(arrive_job),
    .i_arrive_level(arrive_level),
    .i_arrive_body(arrive_body),
    .i_pc_pick(pc_pick),
    .o_pc(pc),
    .o_pc_valid(pc_valid),
    .i_mshr_free_count(mshr_free_count),
    .o_path_page(path_page),
    .i_path_busy(path_busy),
    .i_resolved(resolved),
    .i_read_error(read_error),
    .i_match(match),
    .o_release(release_mshr),
    .o_release_job(release_job),
    .o_walk_valid(walk_valid),
    .o_walk_op(walk_op),
    .i_walk_grant(walk_grant),
    .o_install_valid(install_valid),
    .o_install_op(install_op),
    .i_install_grant(install_grant),
    .o_replay_valid(replay_valid),
    .o_replay_op(replay_op),
    .i_replay_grant(replay_grant),
    .o_unpin_all(unpin_all),
    .o_walking(walking),
    .o_err_rd(o_err_rd),
    .o_idle(walk_idle)
  );

  // Node fetches
  imc_mee_ctr_mshr #(
    .MSHRS(MSHRS)
  ) u_mshr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .o_free_count(mshr_free_count),
    .o_free_idx(mshr_free_idx),
    .i_alloc(mshr_alloc),
    .i_alloc_node(mshr_alloc_node),
    .i_alloc_job(mshr_alloc_job),
    .i_path_page(path_page),
    .o_path_busy(path_busy),
    .o_wb_cam_node(wb_cam_node),
    .i_wb_cam_hit(wb_cam_hit),
    .o_dn_rd_valid(o_dn_rd_valid),
    .o_dn_rd(o_dn_rd),
    .i_dn_rd_ready(i_dn_rd_ready),
    .i_dn_rsp_valid(i_dn_rsp_valid),
    .i_dn_rsp(i_dn_rsp),
    .o_arrive(arrive),
    .o_arrive_job(arrive_job),
    .o_arrive_level(arrive_level),
    .o_arrive_body(arrive_body),
    .o_pc_pick(pc_pick),
    .i_pc(pc),
    .i_pc_valid(pc_valid),
    .o_aes_valid(fill_aes_valid),
    .o_aes_req(fill_aes_req),
    .i_aes_grant(fill_aes_grant),
    .i_aes_rsp_valid(i_aes_rsp_valid),
    .i_aes_rsp_src(i_aes_rsp.src),
    .i_aes_rsp_tag(i_aes_rsp.tag),
    .i_aes_rsp_mask(i_aes_rsp.mask),
    .o_resolved(resolved),
    .o_read_error(read_error),
    .o_match(match),
    .i_install(mshr_install),
    .i_install_idx(mshr_install_idx),
    .o_install_body(mshr_install_body),
    .i_release(release_mshr),
    .i_release_job(release_job),
    .o_busy(mshr_busy)
  );

  // Write-back queue
  imc_mee_ctr_wbq u_wbq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_flush_start(i_flush_start),
    .o_space(wb_space),
    .o_alloc_slot(wb_slot),
    .i_alloc(wb_alloc),
    .i_alloc_node(wb_alloc_node),
    .i_alloc_flush(wb_alloc_flush),
    .i_push(wb_push),
    .i_push_slot(wb_push_slot),
    .i_push_body(wb_push_body),
    .i_push_nonce(wb_push_nonce),
    .i_cam_node(wb_cam_node),
    .o_cam_hit(wb_cam_hit),
    .o_aes_valid(wb_aes_valid),
    .o_aes_req(wb_aes_req),
    .i_aes_grant(wb_aes_grant),
    .i_aes_rsp_valid(i_aes_rsp_valid),
    .i_aes_rsp_src(i_aes_rsp.src),
    .i_aes_rsp_tag(i_aes_rsp.tag),
    .i_aes_rsp_mask(i_aes_rsp.mask),
    .o_dn_wr_valid(o_dn_wr_valid),
    .o_dn_wr(o_dn_wr),
    .i_dn_wr_ready(i_dn_wr_ready),
    .i_dn_b_valid(i_dn_b_valid),
    .i_dn_b(i_dn_b),
    .o_err_wr(o_err_wr),
    .o_flush_busy(wb_flush_busy),
    .o_flush_error(wb_flush_error),
    .o_empty(wb_empty)
  );

  // Mask requests: write-backs first, so the queue never waits on fills
  assign o_aes_req_valid = wb_aes_valid || fill_aes_valid;
  assign o_aes_req = wb_aes_valid ? wb_aes_req : fill_aes_req;
  assign wb_aes_grant = i_aes_req_ready;
  assign fill_aes_grant = i_aes_req_ready && !wb_aes_valid;

  // FLUSH
  imc_mee_ctr_flush #(
    .ENTRIES(ENTRIES)
  ) u_flush (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_clear(i_init_clear),
    .i_start(i_flush_start),
    .i_valid(entry_valid),
    .i_dirty(entry_dirty),
    .o_mark(flush_mark),
    .o_op_valid(flush_valid),
    .o_op_row(flush_row),
    .i_op_grant(flush_grant),
    .i_mark_clear(mark_clear),
    .i_mark_clear_row(mark_clear_row),
    .i_wb_busy(wb_flush_busy),
    .i_wb_error(wb_flush_error),
    .o_done(o_flush_done),
    .o_error(o_flush_error),
    .o_active(flush_active)
  );

  // Node masks carry no keystream
  logic unused_keystream;
  assign unused_keystream = ^i_aes_rsp.keystream;

  assign o_idle = walk_idle && !mshr_busy && wb_empty && !pipe_busy && !flush_active;

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ))
  else $error("counter request changed while stalled");
  a_leaf_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_leaf_req_valid && !o_leaf_req_ready |=> i_leaf_req_valid && $stable(
      i_leaf_req
  ))
  else $error("leaf request changed while stalled");
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid)
  else $error("mask request dropped while stalled");
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> o_rsp.status != CTR_MISS || o_rsp.ctr == '0)
  else $error("miss answer with a counter");
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_clear |-> o_idle)
  else $error("INIT clear while the cache is busy");
`endif

endmodule
