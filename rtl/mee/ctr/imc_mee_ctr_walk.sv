// Counter cache walks and their waiting requests

module imc_mee_ctr_walk
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter  int unsigned MSHRS   = 16,
  localparam int unsigned MSHR_W  = $clog2(MSHRS),
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,

  // Walk of a leaf, and room for new requests
  input page_t i_cam_page,
  output logic o_cam_hit,
  output logic [JOB_W-1:0] o_cam_job,
  output logic [JOB_W-1:0] o_free_job,
  output logic o_room,

  // Requests parked in the decision stage
  input logic i_park,
  input logic i_park_new,
  input logic [JOB_W-1:0] i_park_job,
  input page_t i_park_page,
  input client_t i_park_client,
  input logic i_park_dirty,

  // Outcome of the walks' own operations in the decision stage
  input pipe_result_t i_res,

  // Parent counters read in the last stage and from fetched parents
  input logic i_pc_write,
  input logic [JOB_W-1:0] i_pc_write_job,
  input level_t i_pc_write_level,
  input node_ctr_t i_pc_write_value,
  input logic i_arrive,
  input logic [JOB_W-1:0] i_arrive_job,
  input level_t i_arrive_level,
  input node_body_t i_arrive_body,
  input logic [JOBS-1:0][PATH_NODES-1:0] i_pc_pick,
  output node_ctr_t o_pc,
  output logic o_pc_valid,

  // MSHRs
  input logic [COUNT_W-1:0] i_mshr_free_count,
  output page_t o_path_page,
  input logic i_path_busy,
  input logic [MSHRS-1:0] i_resolved,
  input logic [MSHRS-1:0] i_read_error,
  input logic [MSHRS-1:0] i_match,
  output logic [MSHRS-1:0] o_release,
  output logic [JOB_W-1:0] o_release_job,

  // Operations for the pipeline
  output logic o_walk_valid,
  output pipe_op_t o_walk_op,
  input logic i_walk_grant,
  output logic o_install_valid,
  output pipe_op_t o_install_op,
  input logic i_install_grant,
  output logic o_replay_valid,
  output pipe_op_t o_replay_op,
  input logic i_replay_grant,

  output logic o_unpin_all,
  output logic o_walking,
  output err_rpt_t o_err_rd,
  output logic o_idle
);

  typedef enum logic [3:0] {
    J_IDLE       = 4'd0,
    J_TOKEN      = 4'd1,
    J_PROBE      = 4'd2,
    J_GET        = 4'd3,
    J_PIN_TOP    = 4'd4,
    J_PIN_CHILD  = 4'd5,
    J_STEP       = 4'd6,
    J_STEP_CHILD = 4'd7,
    J_FETCH      = 4'd8,
    J_REPLAY     = 4'd9,
    J_FAIL       = 4'd10
  } job_state_e;

  // Walks
  job_state_e [JOBS-1:0] state_r;
  page_t [JOBS-1:0] page_r;
  logic [JOBS-1:0] want_dirty_r;
  logic [JOBS-1:0] pass_dirty_r;
  logic [JOBS-1:0] inflight_r;
  level_t [JOBS-1:0] level_r;
  level_t [JOBS-1:0] top_r;
  logic [JOBS-1:0][PATH_NODES-1:0] fetch_r;
  logic [JOBS-1:0][PATH_NODES-1:0][MSHR_W-1:0] mshr_r;
  node_ctr_t [JOBS-1:0][PATH_NODES-1:0] pc_r;
  logic [JOBS-1:0][PATH_NODES-1:0] pc_valid_r;
  ctr_status_e [JOBS-1:0] fail_status_r;
  logic [JOBS-1:0][WAITER_W-1:0] head_r;
  logic [JOBS-1:0][WAITER_W-1:0] tail_r;
  logic [JOBS-1:0][WAITER_W:0] count_r;

  // Waiting requests, one list per walk
  logic [WAITERS-1:0] waiter_valid_r;
  client_t [WAITERS-1:0] waiter_r;
  logic [WAITERS-1:0][WAITER_W-1:0] next_r;

  // Walk token: probing and dirtying run one walk at a time
  logic token_r;
  logic [JOB_W-1:0] token_job_r;
  logic [JOB_W-1:0] token_next_r;
  page_t token_page_r;
  logic [JOBS-1:0] token_onehot_r;
  job_state_e holder_state;
  level_t holder_level;
  level_t holder_top;
  logic holder_inflight;
  logic holder_pass_dirty;
  logic [PATH_NODES-1:0] cached_r;
  logic holder_busy;
  logic step_done;

  level_t tree_top;
  logic [WAITER_W-1:0] free_waiter;
  logic [WAITER_W:0] free_waiters;
  logic [JOB_W:0] free_jobs;
  logic token_candidate;
  logic [JOB_W-1:0] token_pick;
  logic pick_valid_r;
  logic [JOB_W-1:0] pick_job_r;
  logic token_grant;
  logic token_release;
  logic [JOBS-1:0][PATH_NODES-1:0] node_ok;
  logic [JOBS-1:0][PATH_NODES-1:0] node_bad;
  logic [JOBS-1:0][PATH_NODES-1:0] node_read_error;
  logic [JOBS-1:0] job_read_error;
  addr_t [JOBS-1:0] job_addr;
  logic [JOBS-1:0] accept_bad;
  logic [JOBS-1:0] accept_ok;
  logic [JOBS-1:0] accept_skip;
  logic fail_found;
  logic [JOB_W-1:0] fail_job;
  logic install_found;
  logic [JOBS-1:0][MAX_SET_W-1:0] job_set;
  page_t [JOBS-1:0] job_index;
  logic [JOBS-1:0][MSHR_W-1:0] job_mshr;
  node_ctr_t [JOBS-1:0] job_nonce;
  logic [JOB_W-1:0] install_job;
  logic [JOBS-1:0] replay_ready;
  logic replay_found;
  logic [JOB_W-1:0] replay_job;
  logic [JOB_W-1:0] replay_next_r;
  logic replay_valid_r;
  logic [JOB_W-1:0] replay_job_r;
  logic res_mine;
  pipe_result_t res_r;
  logic pop;

  assign tree_top  = i_cfg.tree_levels;
  assign o_walking = token_r;

  // Walk of a page
  always_comb begin
    o_cam_hit = 1'b0;
    o_cam_job = '0;
    for (int job = 0; job < JOBS; job++) begin
      if (state_r[job] != J_IDLE && page_r[job] == i_cam_page) begin
        o_cam_hit = 1'b1;
        o_cam_job = JOB_W'(job);
      end
    end
  end

  // Free walks and waiters
  always_comb begin
    free_jobs  = '0;
    o_free_job = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (state_r[job] == J_IDLE) begin
        free_jobs  = free_jobs + 1'b1;
        o_free_job = JOB_W'(job);
      end
    end
    free_waiters = (WAITER_W + 1)'($countones(~waiter_valid_r));
    free_waiter  = '0;
    for (int waiter = WAITERS - 1; waiter >= 0; waiter--) begin
      if (!waiter_valid_r[waiter]) free_waiter = WAITER_W'(waiter);
    end
  end

  // The room is registered, so the three requests that may be on their way to the decision
  // stage each find a walk and a waiter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_room <= 1'b0;
    end else begin
      o_room <= free_jobs >= 3 && free_waiters >= 3;
    end
  end

  // Parent counter for a mask request
  always_comb begin
    o_pc = '0;
    o_pc_valid = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      for (int level = 0; level < PATH_NODES; level++) begin
        if (i_pc_pick[job][level]) begin
          o_pc = o_pc | pc_r[job][level];
          o_pc_valid = o_pc_valid || pc_valid_r[job][level];
        end
      end
    end
  end

  // Next walk to take the token, checked against the fetches in flight
  always_comb begin
    token_candidate = 1'b0;
    token_pick = '0;
    for (int step = JOBS - 1; step >= 0; step--) begin
      logic [JOB_W-1:0] job;
      job = token_next_r + JOB_W'(step);
      if (state_r[job] == J_TOKEN) begin
        token_candidate = 1'b1;
        token_pick = job;
      end
    end
  end

  // The pick is registered, and checked against the fetches in flight a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= token_candidate && !token_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_job_r <= token_pick;
  end

  assign o_path_page = page_r[pick_job_r];
  assign token_grant = !token_r && pick_valid_r && state_r[pick_job_r] == J_TOKEN && !i_path_busy
                       && i_mshr_free_count > COUNT_W'(tree_top);

  // Registers of the token holder, picked through a one-hot copy of its number
  always_comb begin
    logic [$bits(job_state_e)-1:0] state_bits;
    state_bits = '0;
    holder_level = '0;
    holder_top = '0;
    holder_inflight = 1'b0;
    holder_pass_dirty = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      if (token_onehot_r[job]) begin
        state_bits = state_bits | state_r[job];
        holder_level = holder_level | level_r[job];
        holder_top = holder_top | top_r[job];
        holder_inflight = holder_inflight || inflight_r[job];
        holder_pass_dirty = holder_pass_dirty || pass_dirty_r[job];
      end
    end
    holder_state = job_state_e'(state_bits);
  end

  // Probe and step operations of the token holder
  always_comb begin
    job_state_e state;
    level_t level;
    state = holder_state;
    level = (state == J_PIN_TOP || state == J_STEP) ? holder_top : holder_level;
    holder_busy = state == J_PROBE || state == J_GET || state == J_PIN_TOP || state == J_PIN_CHILD
                  || state == J_STEP || state == J_STEP_CHILD;
    o_walk_valid = token_r && !holder_inflight && holder_busy;
    o_walk_op = '0;
    o_walk_op.kind = (state == J_STEP || state == J_STEP_CHILD) ? PK_STEP : PK_PROBE;
    o_walk_op.job = token_job_r;
    o_walk_op.node.level = level;
    o_walk_op.node.index = path_index(token_page_r, level);
    o_walk_op.child = ROOT_IDX_W'(path_index(token_page_r, level - 1'b1));
    o_walk_op.pin = (state == J_PIN_TOP || state == J_PIN_CHILD);
    o_walk_op.alloc = (state == J_PROBE && (!holder_pass_dirty || level == '0))
                      || state == J_GET || state == J_PIN_CHILD;
    o_walk_op.top = (state == J_STEP);
    o_walk_op.set = path_set(token_page_r, level);
  end

  // Verdicts of every node of every walk, ready before the level picks one
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      for (int node = 0; node < PATH_NODES; node++) begin
        logic [MSHR_W-1:0] mshr;
        mshr = mshr_r[job][node];
        node_read_error[job][node] = i_read_error[mshr];
        node_ok[job][node] = fetch_r[job][node] && i_resolved[mshr] && !i_read_error[mshr]
                             && i_match[mshr];
        node_bad[job][node] = fetch_r[job][node] && i_resolved[mshr]
                              && (i_read_error[mshr] || !i_match[mshr]);
      end
    end
  end

  // Verdicts of the next node down each fetching walk
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      level_t level;
      level = level_r[job];
      accept_skip[job] = state_r[job] == J_FETCH && !fetch_r[job][level];
      accept_bad[job] = state_r[job] == J_FETCH && node_bad[job][level];
      accept_ok[job] = state_r[job] == J_FETCH && node_ok[job][level] && !inflight_r[job];
    end
  end

  // One failure reported per cycle
  always_comb begin
    fail_found = 1'b0;
    fail_job   = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (accept_bad[job]) begin
        fail_found = 1'b1;
        fail_job   = JOB_W'(job);
      end
    end
  end

  // Address and read error of every walk's next node, ready before the failure pick
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      level_t level;
      level = level_r[job];
      job_addr[job] = node_addr(i_cfg, {level, path_index(page_r[job], level)});
      job_read_error[job] = node_read_error[job][level];
    end
  end

  always_comb begin
    level_t level;
    level = level_r[fail_job];
    o_err_rd = '0;
    o_err_rd.valid = fail_found;
    o_err_rd.kind = job_read_error[fail_job] ? ERR_READ : ERR_NODE_TAG;
    o_err_rd.addr = job_addr[fail_job];
    o_release_job = fail_job;
    // Nodes above the failed one are installed already and their MSHRs may serve other walks
    o_release = '0;
    for (int node = 0; node < PATH_NODES; node++) begin
      if (fail_found && fetch_r[fail_job][node] && level_t'(node) <= level) begin
        o_release[mshr_r[fail_job][node]] = 1'b1;
      end
    end
  end

  // Installs, top down
  always_comb begin
    install_found = 1'b0;
    install_job   = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (accept_ok[job]) begin
        install_found = 1'b1;
        install_job   = JOB_W'(job);
      end
    end
  end

  always_comb begin
    level_t level;
    level = level_r[install_job];
    o_install_valid = install_found;
    o_install_op = '0;
    o_install_op.kind = PK_INSTALL;
    o_install_op.job = install_job;
    o_install_op.node.level = level;
    o_install_op.node.index = job_index[install_job];
    o_install_op.mshr = MAX_MSHR_W'(job_mshr[install_job]);
    o_install_op.nonce = job_nonce[install_job];
    o_install_op.set = job_set[install_job];
  end

  // Node, set, MSHR and nonce of every walk's next node, ready before the pick
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      job_index[job] = path_index(page_r[job], level_r[job]);
      job_set[job]   = path_set(page_r[job], level_r[job]);
      job_mshr[job]  = mshr_r[job][level_r[job]];
      job_nonce[job] = pc_r[job][level_r[job]];
    end
  end

  // Replays of waiting requests, one walk after another. The next replay is picked a cycle
  // ahead into a register, and offered while its walk still waits to replay.
  // Leave the registered pick out whenever there is one. The next pick is taken only while
  // none is offered, and then the registered walk cannot replay anyway, or when the offered one
  // goes; so the pick comes from registers, and the late grant just enables them.
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      replay_ready[job] = (state_r[job] == J_REPLAY || state_r[job] == J_FAIL) && count_r[job] != '0
                          && !inflight_r[job] && !(replay_valid_r && replay_job_r == JOB_W'(job));
    end
  end

  always_comb begin
    replay_found = 1'b0;
    replay_job   = '0;
    for (int step = JOBS - 1; step >= 0; step--) begin
      logic [JOB_W-1:0] job;
      job = replay_next_r + JOB_W'(step);
      if (replay_ready[job]) begin
        replay_found = 1'b1;
        replay_job   = job;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_valid_r <= 1'b0;
    end else if (!o_replay_valid || i_replay_grant) begin
      replay_valid_r <= replay_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_replay_valid || i_replay_grant) begin
      replay_job_r <= replay_job;
      o_replay_op <= '0;
      o_replay_op.kind <= PK_REPLAY;
      o_replay_op.job <= replay_job;
      o_replay_op.client <= waiter_r[head_r[replay_job]];
      o_replay_op.node.index <= page_r[replay_job];
      o_replay_op.fail <= (state_r[replay_job] == J_FAIL);
      o_replay_op.fail_status <= fail_status_r[replay_job];
    end
  end

  assign o_replay_valid = replay_valid_r && count_r[replay_job_r] != '0 && !inflight_r[replay_job_r]
                          && (state_r[replay_job_r] == J_REPLAY || state_r[replay_job_r] == J_FAIL);

  // Outcomes are taken a cycle after the decision stage. Every walk operation but a step waits
  // for its own outcome before the next one goes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r <= '0;
    end else begin
      res_r <= i_res;
    end
  end

  assign res_mine = res_r.valid && res_r.kind != PK_CLIENT && res_r.kind != PK_FLUSH;
  assign pop = res_mine && res_r.kind == PK_REPLAY && res_r.res == RES_DONE;

  // The token goes back a cycle after its holder leaves the probe and step states. The walk's
  // two pins go after each step, so a dirtying walk never holds more than two.
  assign step_done = res_mine && res_r.kind == PK_STEP && state_r[res_r.job] == J_STEP_CHILD
                     && inflight_r[res_r.job];
  assign token_release = token_r && !holder_busy;
  assign o_unpin_all = token_release || step_done;

  // Walk states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: J_IDLE};
      inflight_r <= '0;
      token_r <= 1'b0;
      token_next_r <= '0;
      replay_next_r <= '0;
    end else begin
      // Token
      if (token_grant) begin
        token_r <= 1'b1;
        token_job_r <= pick_job_r;
        token_onehot_r <= JOBS'(1) << pick_job_r;
        token_page_r <= page_r[pick_job_r];
        token_next_r <= pick_job_r + 1'b1;
        state_r[pick_job_r] <= J_PROBE;
        level_r[pick_job_r] <= '0;
        pass_dirty_r[pick_job_r] <= want_dirty_r[pick_job_r];
        fetch_r[pick_job_r] <= '0;
      end else if (pick_valid_r && !token_r) begin
        token_next_r <= pick_job_r + 1'b1;
      end
      if (token_release) token_r <= 1'b0;

      // Probes and steps of the token holder; the two steps of a level go back to back
      if (o_walk_valid && i_walk_grant) begin
        if (state_r[token_job_r] == J_STEP) state_r[token_job_r] <= J_STEP_CHILD;
        else inflight_r[token_job_r] <= 1'b1;
      end
      if (step_done) begin
        inflight_r[res_r.job] <= 1'b0;
        if (level_r[res_r.job] == '0) begin
          state_r[res_r.job] <= J_REPLAY;
        end else begin
          top_r[res_r.job]   <= level_r[res_r.job];
          level_r[res_r.job] <= level_r[res_r.job] - 1'b1;
          state_r[res_r.job] <= J_PIN_TOP;
        end
      end
      if (res_mine && res_r.kind == PK_PROBE) begin
        logic [JOB_W-1:0] job;
        level_t level;
        logic top_is_root;
        job = res_r.job;
        level = level_r[job];
        top_is_root = (top_r[job] == tree_top + 1'b1);
        inflight_r[job] <= 1'b0;
        case (state_r[job])
          // Fetching pass: up to the lowest cached ancestor. A dirtying pass fetches a missing
          // leaf this way first, then finds the lowest dirty ancestor.
          J_PROBE: begin
            if (res_r.res == RES_FETCH) begin
              fetch_r[job][level] <= 1'b1;
              mshr_r[job][level] <= MSHR_W'(res_r.mshr);
              level_r[job] <= level + 1'b1;
              if (level == '0) pass_dirty_r[job] <= 1'b0;
            end else if (!pass_dirty_r[job]) begin
              top_r[job] <= level;
              if (fetch_r[job] != '0) begin
                state_r[job] <= J_FETCH;
                level_r[job] <= level - 1'b1;
              end else begin
                state_r[job] <= J_REPLAY;
              end
            end else if (res_r.res == RES_ROOT || (res_r.res == RES_HIT && res_r.dirty)) begin
              top_r[job]   <= level;
              level_r[job] <= level - 1'b1;
              if (level == '0) state_r[job] <= J_REPLAY;
              else if (!cached_r[level-1'b1]) state_r[job] <= J_GET;
              else if (res_r.res == RES_ROOT) state_r[job] <= J_PIN_CHILD;
              else state_r[job] <= J_PIN_TOP;
            end else begin
              cached_r[level] <= (res_r.res == RES_HIT);
              level_r[job] <= level + 1'b1;
            end
          end

          // Fetch of the dirty ancestor's missing child
          J_GET: begin
            if (res_r.res == RES_FETCH) begin
              fetch_r[job][level] <= 1'b1;
              mshr_r[job][level] <= MSHR_W'(res_r.mshr);
              state_r[job] <= J_FETCH;
            end else begin
              state_r[job] <= top_is_root ? J_PIN_CHILD : J_PIN_TOP;
            end
          end

          // Pin the dirty ancestor, then its child; start again when either cannot be had
          J_PIN_TOP: begin
            if (res_r.res == RES_HIT && res_r.dirty) state_r[job] <= J_PIN_CHILD;
            else state_r[job] <= J_TOKEN;
          end
          J_PIN_CHILD: begin
            if (res_r.res == RES_HIT) begin
              state_r[job] <= J_STEP;
            end else if (res_r.res == RES_FETCH) begin
              fetch_r[job][level] <= 1'b1;
              mshr_r[job][level] <= MSHR_W'(res_r.mshr);
              state_r[job] <= J_FETCH;
            end else begin
              state_r[job] <= J_TOKEN;
            end
          end
          default: ;
        endcase
      end

      // Accept fetched nodes top down
      for (int job = 0; job < JOBS; job++) begin
        if (accept_skip[job]) begin
          if (level_r[job] == '0) state_r[job] <= want_dirty_r[job] ? J_TOKEN : J_REPLAY;
          else level_r[job] <= level_r[job] - 1'b1;
        end
      end
      if (o_install_valid && i_install_grant) inflight_r[install_job] <= 1'b1;
      if (res_mine && res_r.kind == PK_INSTALL) begin
        inflight_r[res_r.job] <= 1'b0;
        if (res_r.res == RES_DONE) begin
          if (level_r[res_r.job] == '0) begin
            state_r[res_r.job] <= want_dirty_r[res_r.job] ? J_TOKEN : J_REPLAY;
          end else begin
            level_r[res_r.job] <= level_r[res_r.job] - 1'b1;
          end
        end
      end
      if (fail_found) begin
        state_r[fail_job] <= J_FAIL;
        fail_status_r[fail_job] <= job_read_error[fail_job] ? CTR_FAIL_READ : CTR_FAIL_TAG;
      end

      // Replays
      if (o_replay_valid && i_replay_grant) begin
        inflight_r[replay_job_r] <= 1'b1;
        replay_next_r <= replay_job_r + 1'b1;
      end
      if (res_mine && res_r.kind == PK_REPLAY) begin
        inflight_r[res_r.job] <= 1'b0;
        if (res_r.res == RES_REJECT) begin
          state_r[res_r.job] <= J_TOKEN;
          if (res_r.want_dirty) want_dirty_r[res_r.job] <= 1'b1;
        end
      end

      // New walks and parked requests
      if (i_park && i_park_new) begin
        state_r[i_park_job] <= J_TOKEN;
        page_r[i_park_job] <= i_park_page;
        want_dirty_r[i_park_job] <= i_park_dirty;
      end else if (i_park && i_park_dirty) begin
        want_dirty_r[i_park_job] <= 1'b1;
      end

      // A walk ends when its last request has gone
      for (int job = 0; job < JOBS; job++) begin
        if ((state_r[job] == J_REPLAY || state_r[job] == J_FAIL) && count_r[job] == '0
            && !(i_park && i_park_job == JOB_W'(job))) begin
          state_r[job] <= J_IDLE;
        end
      end
    end
  end

  // Parent counters, forgotten when a pass starts
  always_ff @(posedge i_clk) begin
    if (token_grant) pc_valid_r[pick_job_r] <= '0;
    if (i_pc_write) begin
      pc_r[i_pc_write_job][i_pc_write_level] <= i_pc_write_value;
      pc_valid_r[i_pc_write_job][i_pc_write_level] <= 1'b1;
    end
    if (i_arrive && i_arrive_level != '0) begin
      level_t child_level;
      logic [2:0] slot;
      node_body_t body;
      child_level = i_arrive_level - 1'b1;
      slot = 3'(path_index(page_r[i_arrive_job], child_level));
      body = i_arrive_body;
      pc_r[i_arrive_job][child_level] <= body[slot];
      pc_valid_r[i_arrive_job][child_level] <= 1'b1;
    end
  end

  // Waiter lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiter_valid_r <= '0;
      count_r <= '0;
    end else begin
      // A park and a pop can meet on one walk, the pop a cycle behind its decision
      if (i_park) begin
        waiter_valid_r[free_waiter] <= 1'b1;
        waiter_r[free_waiter] <= i_park_client;
        if (i_park_new || count_r[i_park_job] == '0
            || (pop && res_r.job == i_park_job && count_r[i_park_job] == 1)) begin
          head_r[i_park_job] <= free_waiter;
        end else begin
          next_r[tail_r[i_park_job]] <= free_waiter;
        end
        tail_r[i_park_job] <= free_waiter;
      end
      if (pop) begin
        waiter_valid_r[head_r[res_r.job]] <= 1'b0;
        if (!(i_park && i_park_job == res_r.job && count_r[res_r.job] == 1)) begin
          head_r[res_r.job] <= next_r[head_r[res_r.job]];
        end
      end
      for (int job = 0; job < JOBS; job++) begin
        logic parked;
        logic popped;
        parked = i_park && i_park_job == JOB_W'(job);
        popped = pop && res_r.job == JOB_W'(job);
        if (parked && i_park_new) count_r[job] <= 1;
        else if (parked && !popped) count_r[job] <= count_r[job] + 1'b1;
        else if (popped && !parked) count_r[job] <= count_r[job] - 1'b1;
      end
    end
  end

  // Idle when no walk is open
  always_comb begin
    o_idle = !token_r;
    for (int job = 0; job < JOBS; job++) begin
      if (state_r[job] != J_IDLE) o_idle = 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park |-> !waiter_valid_r[free_waiter])
  else $error("request parked without a free waiter");
  a_park_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park && i_park_new |-> state_r[i_park_job] == J_IDLE)
  else $error("new walk over a busy one");
  a_park_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park && !i_park_new |-> state_r[i_park_job] != J_IDLE)
  else $error("request parked on an idle walk");
  a_one_walk_per_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park && i_park_new |-> !o_cam_hit || i_cam_page != i_park_page)
  else $error("two walks for one leaf");
  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_mine && res_r.kind == PK_REPLAY && res_r.res == RES_DONE |-> count_r[res_r.job] != '0)
  else $error("replay from an empty list");
  a_probe_in_tree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> o_walk_op.node.level <= tree_top + 1'b1)
  else $error("walk above the root");
  a_token_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_r |-> token_onehot_r == JOBS'(1) << token_job_r)
  else $error("one-hot copy of the token holder differs from its number");
  a_token_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> token_page_r == page_r[token_job_r])
  else $error("page copy of the token holder differs from its walk");
  a_token_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_mine && (res_r.kind == PK_PROBE || res_r.kind == PK_STEP) |-> token_r
    && res_r.job == token_job_r)
  else $error("probe or step without the token");
`endif

endmodule
