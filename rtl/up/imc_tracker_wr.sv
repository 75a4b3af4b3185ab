// Write line operation tracker

module imc_tracker_wr
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W,
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS),
  localparam int unsigned REF_W = $clog2(READ_TRACKERS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  output logic o_free_avail,
  output logic [WIDX_W-1:0] o_free_tag,
  input logic i_alloc,
  input logic [ID_W-1:0] i_alloc_id,
  input logic [LINE_ADDR_W-1:0] i_alloc_line_addr,
  input logic i_alloc_last,
  input logic [1:0] i_alloc_err,
  input logic i_alloc_partial,

  // Settle against older operations
  input logic [WRITE_TRACKERS-1:0] i_match_w,
  input logic [ READ_TRACKERS-1:0] i_match_r,
  input logic [ READ_TRACKERS-1:0] i_r_pending,

  // State seen by reads
  output logic [WRITE_TRACKERS-1:0] o_ltail,
  output logic [WRITE_TRACKERS-1:0] o_done,
  output logic [WRITE_TRACKERS-1:0] o_merged,
  output logic [WRITE_TRACKERS-1:0] o_fail,
  input logic i_attach,
  input logic [WIDX_W-1:0] i_attach_wtag,

  // Table for the hazard compare
  output logic [WRITE_TRACKERS-1:0] o_live,
  output logic [LINE_ADDR_W-1:0] o_line_addr[WRITE_TRACKERS],

  // Lookups of partial writes
  output logic o_lk_any,
  output logic o_lk_replay,
  output logic [WIDX_W-1:0] o_lk_tag,
  output logic [LINE_ADDR_W-1:0] o_lk_line_addr,
  input logic i_lk_grant,

  // Metadata answers and wake events
  input logic i_mrsp_valid,
  input meta_rsp_t i_mrsp,
  input logic i_wdone_valid,
  input meta_wdone_t i_wdone,
  input wake_t i_wake,
  input wake_t i_wake_prev,

  // Old lines of partial writes
  input logic [1:0] i_rmw_valid,
  input logic [1:0][WTAG_W-1:0] i_rmw_wtag,
  input logic [1:0] i_rmw_error,

  // Compressor requests
  output logic o_comp_any,
  output logic [WIDX_W-1:0] o_comp_tag,
  output logic [LINE_ADDR_W-1:0] o_comp_line_addr,
  input logic i_comp_grant,
  output logic [WRITE_TRACKERS-1:0] o_old_zero,
  output logic [WRITE_TRACKERS-1:0] o_old_bank,
  input logic i_fwd_release,
  input logic [WIDX_W-1:0] i_fwd_release_wtag,

  // Write response
  output logic [ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,
  output logic o_bvalid,
  input logic i_bready,
  output logic o_wr_line
);

  localparam int unsigned B_DEPTH = 2;

  typedef enum logic [3:0] {
    WR_SETTLE = 4'd0,
    WR_DEPS   = 4'd1,
    WR_LOOKUP = 4'd2,
    WR_SENT   = 4'd3,
    WR_RMW    = 4'd4,
    WR_COMP   = 4'd5,
    WR_CBUSY  = 4'd6,
    WR_WDONE  = 4'd7,
    WR_PARKED = 4'd8,
    WR_DONE   = 4'd9
  } wr_state_e;

  // Entry table
  logic [WRITE_TRACKERS-1:0] valid_r;
  logic [WRITE_TRACKERS-1:0] valid_nxt;
  wr_state_e state_r[WRITE_TRACKERS];
  wr_state_e state_nxt[WRITE_TRACKERS];
  logic [ID_W-1:0] id_r[WRITE_TRACKERS];
  logic [ID_W-1:0] id_nxt[WRITE_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_r[WRITE_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] last_r;
  logic [WRITE_TRACKERS-1:0] last_nxt;
  logic [WRITE_TRACKERS-1:0] err_r;
  logic [WRITE_TRACKERS-1:0] err_nxt;
  logic [WRITE_TRACKERS-1:0] partial_r;
  logic [WRITE_TRACKERS-1:0] partial_nxt;
  logic [1:0] resp_r[WRITE_TRACKERS];
  logic [1:0] resp_nxt[WRITE_TRACKERS];
  logic [1:0] acc_r[WRITE_TRACKERS];
  logic [1:0] acc_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] merged_r;
  logic [WRITE_TRACKERS-1:0] merged_nxt;
  logic [WRITE_TRACKERS-1:0] fail_r;
  logic [WRITE_TRACKERS-1:0] fail_nxt;
  logic [WRITE_TRACKERS-1:0] old_zero_r;
  logic [WRITE_TRACKERS-1:0] old_zero_nxt;
  logic [WRITE_TRACKERS-1:0] old_bank_r;
  logic [WRITE_TRACKERS-1:0] old_bank_nxt;
  logic [WRITE_TRACKERS-1:0] pred_valid_r;
  logic [WRITE_TRACKERS-1:0] pred_valid_nxt;
  logic [WIDX_W-1:0] pred_tag_r[WRITE_TRACKERS];
  logic [WIDX_W-1:0] pred_tag_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] tail_r;
  logic [WRITE_TRACKERS-1:0] tail_nxt;
  logic [WRITE_TRACKERS-1:0] ltail_r;
  logic [WRITE_TRACKERS-1:0] ltail_nxt;
  logic [WRITE_TRACKERS-1:0] prior_write_valid_r;
  logic [WRITE_TRACKERS-1:0] prior_write_valid_nxt;
  logic [WIDX_W-1:0] prior_write_tag_r[WRITE_TRACKERS];
  logic [WIDX_W-1:0] prior_write_tag_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] replay_r;
  logic [WRITE_TRACKERS-1:0] replay_nxt;
  logic [WRITE_TRACKERS-1:0] park_comp_r;
  logic [WRITE_TRACKERS-1:0] park_comp_nxt;
  logic [2:0] reason_r[WRITE_TRACKERS];
  logic [2:0] reason_nxt[WRITE_TRACKERS];
  logic [2:0] mshr_r[WRITE_TRACKERS];
  logic [2:0] mshr_nxt[WRITE_TRACKERS];
  logic [REF_W-1:0] refs_r[WRITE_TRACKERS];
  logic [REF_W-1:0] refs_nxt[WRITE_TRACKERS];

  // Reads each write waits for, one row per read tracker
  logic [WRITE_TRACKERS-1:0] read_wait_r[READ_TRACKERS];
  logic [WRITE_TRACKERS-1:0] read_wait_nxt[READ_TRACKERS];
  logic [WRITE_TRACKERS-1:0] blocked;

  // Settle stage
  logic settle_valid_r;
  logic [WIDX_W-1:0] settle_tag_r;

  logic [WRITE_TRACKERS-1:0] free_onehot;
  logic [WRITE_TRACKERS-1:0] unused_free_above;
  logic [WRITE_TRACKERS-1:0] lk_grant;
  logic [WRITE_TRACKERS-1:0] comp_grant;
  logic [WRITE_TRACKERS-1:0] retire_grant;
  logic [1:0] pred_resp[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] done;
  logic [WRITE_TRACKERS-1:0] wake_hit;
  logic [WRITE_TRACKERS-1:0] unlock_now;
  logic [WRITE_TRACKERS-1:0] unlock_prev_r;
  logic [WRITE_TRACKERS-1:0] wake_fail;
  logic [WRITE_TRACKERS-1:0] tail_hit;
  logic [WRITE_TRACKERS-1:0] prior_write_vec;
  logic [WRITE_TRACKERS-1:0] lk_req;
  logic [WRITE_TRACKERS-1:0] lk_replay_req;
  logic [WRITE_TRACKERS-1:0] comp_req;
  logic [WRITE_TRACKERS-1:0] comp_replay_req;
  logic [WRITE_TRACKERS-1:0] retire_req;
  logic comp_replay;
  logic comp_any;
  logic [WIDX_W-1:0] comp_idx;
  logic comp_load;
  logic comp_pick_valid_r;
  logic [WIDX_W-1:0] comp_pick_tag_r;
  logic [LINE_ADDR_W-1:0] comp_pick_line_addr_r;
  logic [WIDX_W-1:0] pred_hit_tag;
  logic pred_hit;
  logic mrsp_rmw;
  logic mrsp_wr;
  logic [WIDX_W-1:0] mrsp_tag;
  logic park_hit_now;
  logic park_fail_now;
  logic park_hit_prev;
  logic park_fail_prev;
  logic park_hit;
  logic park_fail;
  logic [1:0] rmw_ok;
  logic [1:0][WIDX_W-1:0] rmw_tag;
  logic wdone_ok;
  logic [WIDX_W-1:0] wdone_tag;
  logic retire;
  logic [WIDX_W-1:0] retire_tag;
  logic wr_line_r;
  logic retire_any;
  logic [WIDX_W-1:0] retire_idx;
  logic [WRITE_TRACKERS-1:0] retire_pick;
  logic retire_load;
  logic retire_valid_r;
  logic [WIDX_W-1:0] retire_tag_r;
  logic [WRITE_TRACKERS-1:0] retire_grant_r;
  logic [1:0] retire_resp;
  logic b_full;
  logic b_empty;
  logic [1:0] unused_b_count;

  // Encode a write vector with at most one bit set
  function automatic logic [WIDX_W-1:0] write_index(logic [WRITE_TRACKERS-1:0] vector);
    write_index = '0;
    for (int i = 0; i < WRITE_TRACKERS; i++) begin
      if (vector[i]) write_index = write_index | WIDX_W'(i);
    end
  endfunction

  // Combine responses, DECERR over SLVERR over OKAY
  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if ((a == RESP_DECERR) || (b == RESP_DECERR)) worst = RESP_DECERR;
    else if ((a == RESP_SLVERR) || (b == RESP_SLVERR)) worst = RESP_SLVERR;
    else worst = RESP_OKAY;
  endfunction

  // Pick a free entry
  imc_up_first #(
    .N(WRITE_TRACKERS)
  ) u_free (
    .i_vector(~valid_r),
    .o_any(o_free_avail),
    .o_onehot(free_onehot),
    .o_above(unused_free_above),
    .o_idx(o_free_tag)
  );

  // Export state to reads and the hazard compare
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      done[w] = valid_r[w] && (state_r[w] == WR_DONE);
      o_line_addr[w] = line_addr_r[w];
      o_live[w] = valid_r[w] && !err_r[w];
    end
  end

  assign o_done = done;
  assign o_ltail = valid_r & ltail_r;
  assign o_merged = valid_r & merged_r;
  assign o_fail = valid_r & fail_r;
  assign o_old_zero = old_zero_r;
  assign o_old_bank = old_bank_r;

  // Find the youngest older write to the line
  assign prior_write_vec = i_match_w & ltail_r & valid_r & ~done;

  // Collect the reads each write still waits for
  always_comb begin
    blocked = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (i_r_pending[r]) blocked = blocked | read_wait_r[r];
    end
  end

  // Ignore the code and slot size of an answer
  logic [5:0] unused_mrsp_code;

  assign unused_mrsp_code = {i_mrsp.code, i_mrsp.gran};

  // Match the unlocked page against every entry, and keep last cycle's match
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      unlock_now[w] = i_wake.unlock && (i_wake.unlock_page == PAGE_W'(line_addr_r[w][LINE_ADDR_W-1:LINE_W]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unlock_prev_r <= '0;
    else unlock_prev_r <= unlock_now;
  end

  // Decode metadata answers
  assign mrsp_rmw = i_mrsp_valid && (i_mrsp.kind == LK_RMW);
  assign mrsp_wr  = i_mrsp_valid && (i_mrsp.kind == LK_WRITE);
  assign mrsp_tag = i_mrsp.tag[WIDX_W-1:0];

  imc_up_wake u_park_now (
    .i_reason(i_mrsp.reason),
    .i_mshr(i_mrsp.mshr),
    .i_unlock_match(unlock_now[mrsp_tag]),
    .i_wake(i_wake),
    .o_hit(park_hit_now),
    .o_fail(park_fail_now)
  );

  imc_up_wake u_park_prev (
    .i_reason(i_mrsp.reason),
    .i_mshr(i_mrsp.mshr),
    .i_unlock_match(unlock_prev_r[mrsp_tag]),
    .i_wake(i_wake_prev),
    .o_hit(park_hit_prev),
    .o_fail(park_fail_prev)
  );

  assign park_hit  = park_hit_now || park_hit_prev;

  // Take the earlier of two matching events, since it is the one that woke the write
  assign park_fail = park_hit_prev ? park_fail_prev : park_fail_now;

  for (genvar w = 0; w < WRITE_TRACKERS; w++) begin : g_wake
    imc_up_wake u_wake (
      .i_reason(reason_r[w]),
      .i_mshr(mshr_r[w]),
      .i_unlock_match(unlock_now[w]),
      .i_wake(i_wake),
      .o_hit(wake_hit[w]),
      .o_fail(wake_fail[w])
    );
  end

  // Match old lines and completions
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rmw_tag[p] = i_rmw_wtag[p][WIDX_W-1:0];
      rmw_ok[p]  = i_rmw_valid[p] && valid_r[rmw_tag[p]] && (state_r[rmw_tag[p]] == WR_RMW);
    end
  end

  assign wdone_tag = i_wdone.wtag[WIDX_W-1:0];
  assign wdone_ok  = i_wdone_valid && valid_r[wdone_tag] && (state_r[wdone_tag] == WR_WDONE);

  // Arbitrate lookup requests, replays first
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      lk_req[w] = valid_r[w] && (state_r[w] == WR_LOOKUP);
      lk_replay_req[w] = lk_req[w] && replay_r[w];
      comp_req[w] = valid_r[w] && (state_r[w] == WR_COMP);
      comp_replay_req[w] = comp_req[w] && replay_r[w];
    end
  end

  assign o_lk_replay = |lk_replay_req;

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_lk_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(o_lk_replay ? lk_replay_req : lk_req),
    .i_advance(i_lk_grant),
    .o_any(o_lk_any),
    .o_idx(o_lk_tag),
    .o_grant(lk_grant)
  );

  // Select the line address with the one-hot grant, so it need not wait for the encoded tag
  always_comb begin
    o_lk_line_addr = '0;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      if (lk_grant[w]) o_lk_line_addr = o_lk_line_addr | line_addr_r[w];
    end
  end

  // Arbitrate compressor requests, replays first
  assign comp_replay = |comp_replay_req;

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_comp_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(comp_replay ? comp_replay_req : comp_req),
    .i_advance(comp_load),
    .o_any(comp_any),
    .o_idx(comp_idx),
    .o_grant(comp_grant)
  );

  // Hold the picked write, so the write buffer read starts from flops
  assign comp_load = comp_any && (!comp_pick_valid_r || i_comp_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_pick_valid_r <= 1'b0;
    end else if (comp_load) begin
      comp_pick_valid_r <= 1'b1;
    end else if (i_comp_grant) begin
      comp_pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp_load) begin
      comp_pick_tag_r <= comp_idx;
      comp_pick_line_addr_r <= line_addr_r[comp_idx];
    end
  end

  assign o_comp_any = comp_pick_valid_r;
  assign o_comp_tag = comp_pick_tag_r;
  assign o_comp_line_addr = comp_pick_line_addr_r;

  // Retire finished writes in ID order; a beat other than the last waits for the next beat,
  // which inherits the burst's response. The pick is registered and retires a cycle later,
  // so the next beat of the same ID may be picked while it waits.
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      retire_req[w] = done[w] && ((refs_r[w] == '0) || fail_r[w])
                      && (last_r[w] ? !b_full : !tail_r[w])
                      && !(retire_valid_r && retire_grant_r[w])
                      && (!pred_valid_r[w] || (retire_valid_r && (pred_tag_r[w] == retire_tag_r)));
    end
  end

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_retire_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(retire_req),
    .i_advance(retire_load),
    .o_any(retire_any),
    .o_idx(retire_idx),
    .o_grant(retire_pick)
  );

  // Retire the held pick; a last beat checks the B queue again, which may have filled since
  assign retire = retire_valid_r && (!last_r[retire_tag_r] || !b_full);
  assign retire_load = retire_any && (!retire_valid_r || retire);
  assign retire_tag = retire_tag_r;
  assign retire_grant = retire_grant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else if (retire_load) begin
      retire_valid_r <= 1'b1;
    end else if (retire) begin
      retire_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_load) begin
      retire_tag_r   <= retire_idx;
      retire_grant_r <= retire_pick;
    end
  end

  assign retire_resp = worst(acc_r[retire_tag], resp_r[retire_tag]);

  // Register the line count pulse, which the counters take a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_line_r <= 1'b0;
    else wr_line_r <= retire && !err_r[retire_tag];
  end

  assign o_wr_line = wr_line_r;

  // Take the predecessor's burst response ahead of the retire pick
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      pred_resp[w] = worst(acc_r[pred_tag_r[w]], resp_r[pred_tag_r[w]]);
    end
  end

  // Queue burst responses
  imc_fifo #(
    .WIDTH(ID_W + 2),
    .DEPTH(B_DEPTH)
  ) u_b_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (retire && last_r[retire_tag]),
    .i_data ({id_r[retire_tag], retire_resp}),
    .o_full (b_full),
    .i_pop  (o_bvalid && i_bready),
    .o_data ({o_bid, o_bresp}),
    .o_empty(b_empty),
    .o_count(unused_b_count)
  );

  assign o_bvalid = i_rst_n && !b_empty;

  // Find the tail of the new operation's ID
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      tail_hit[w] = valid_r[w] && tail_r[w] && (id_r[w] == i_alloc_id);
    end
    pred_hit_tag = write_index(tail_hit);
    pred_hit = (|tail_hit) && !(retire && (retire_tag == pred_hit_tag));
  end

  // Update the entries
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      read_wait_nxt[r] = i_r_pending[r] ? read_wait_r[r] : '0;
      if (settle_valid_r) read_wait_nxt[r][settle_tag_r] = i_match_r[r] && i_r_pending[r];
    end

    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      valid_nxt[w] = valid_r[w];
      state_nxt[w] = state_r[w];
      id_nxt[w] = id_r[w];
      line_addr_nxt[w] = line_addr_r[w];
      last_nxt[w] = last_r[w];
      err_nxt[w] = err_r[w];
      partial_nxt[w] = partial_r[w];
      resp_nxt[w] = resp_r[w];
      acc_nxt[w] = acc_r[w];
      merged_nxt[w] = merged_r[w];
      fail_nxt[w] = fail_r[w];
      old_zero_nxt[w] = old_zero_r[w];
      old_bank_nxt[w] = old_bank_r[w];
      pred_valid_nxt[w] = pred_valid_r[w];
      pred_tag_nxt[w] = pred_tag_r[w];
      tail_nxt[w] = tail_r[w];
      ltail_nxt[w] = ltail_r[w];
      prior_write_valid_nxt[w] = prior_write_valid_r[w];
      prior_write_tag_nxt[w] = prior_write_tag_r[w];
      replay_nxt[w] = replay_r[w];
      park_comp_nxt[w] = park_comp_r[w];
      reason_nxt[w] = reason_r[w];
      mshr_nxt[w] = mshr_r[w];
      refs_nxt[w] = refs_r[w];

      // Count forwarding references
      if (i_attach && (i_attach_wtag == WIDX_W'(w))) refs_nxt[w] = refs_nxt[w] + 1'b1;
      if (i_fwd_release && (i_fwd_release_wtag == WIDX_W'(w))) refs_nxt[w] = refs_nxt[w] - 1'b1;

      // Release the order link when the predecessor retires
      if (pred_valid_r[w] && retire && retire_grant[pred_tag_r[w]]) begin
        pred_valid_nxt[w] = 1'b0;
        if (!last_r[pred_tag_r[w]]) acc_nxt[w] = pred_resp[w];
      end

      // Drop the wait on an older write that finished
      if (prior_write_valid_r[w] && done[prior_write_tag_r[w]]) prior_write_valid_nxt[w] = 1'b0;

      // Hand the line tail to a newer write
      if (settle_valid_r && i_match_w[w]) ltail_nxt[w] = 1'b0;

      // Settle behind older operations
      if (settle_valid_r && (settle_tag_r == WIDX_W'(w))) begin
        state_nxt[w] = WR_DEPS;
        prior_write_valid_nxt[w] = |prior_write_vec;
        prior_write_tag_nxt[w] = write_index(prior_write_vec);
      end

      // Start once older reads have data and older writes finished
      if (valid_r[w] && (state_r[w] == WR_DEPS) && !blocked[w]
          && !(prior_write_valid_r[w] && !done[prior_write_tag_r[w]])) begin
        state_nxt[w] = partial_r[w] ? WR_LOOKUP : WR_COMP;
      end

      // Take grants
      if (i_lk_grant && lk_grant[w]) begin
        state_nxt[w]  = WR_SENT;
        replay_nxt[w] = 1'b0;
      end
      if (comp_load && comp_grant[w]) begin
        state_nxt[w]  = WR_CBUSY;
        replay_nxt[w] = 1'b0;
      end

      // Apply the answer to a partial write's read
      if (mrsp_rmw && (mrsp_tag == WIDX_W'(w))) begin
        unique case (i_mrsp.status)
          MRSP_ISSUED: state_nxt[w] = WR_RMW;
          MRSP_ZERO: begin
            state_nxt[w] = WR_COMP;
            merged_nxt[w] = 1'b1;
            old_zero_nxt[w] = 1'b1;
          end
          MRSP_PARK: begin
            reason_nxt[w] = i_mrsp.reason;
            mshr_nxt[w] = i_mrsp.mshr;
            park_comp_nxt[w] = 1'b0;
            if (park_fail) begin
              state_nxt[w] = WR_DONE;
              fail_nxt[w]  = 1'b1;
              resp_nxt[w]  = RESP_SLVERR;
            end else if (park_hit) begin
              state_nxt[w]  = WR_LOOKUP;
              replay_nxt[w] = 1'b1;
            end else begin
              state_nxt[w] = WR_PARKED;
            end
          end
          default: begin
            state_nxt[w] = WR_DONE;
            fail_nxt[w]  = 1'b1;
            resp_nxt[w]  = RESP_SLVERR;
          end
        endcase
      end

      // Apply the answer to a compressed write
      if (mrsp_wr && (mrsp_tag == WIDX_W'(w))) begin
        unique case (i_mrsp.status)
          MRSP_ISSUED: state_nxt[w] = WR_WDONE;
          MRSP_DONE: begin
            state_nxt[w] = WR_DONE;
            resp_nxt[w]  = RESP_OKAY;
          end
          MRSP_PARK: begin
            reason_nxt[w] = i_mrsp.reason;
            mshr_nxt[w] = i_mrsp.mshr;
            park_comp_nxt[w] = 1'b1;
            if (park_fail) begin
              state_nxt[w] = WR_DONE;
              resp_nxt[w]  = RESP_SLVERR;
            end else if (park_hit) begin
              state_nxt[w]  = WR_COMP;
              replay_nxt[w] = 1'b1;
            end else begin
              state_nxt[w] = WR_PARKED;
            end
          end
          default: begin
            state_nxt[w] = WR_DONE;
            resp_nxt[w]  = RESP_SLVERR;
          end
        endcase
      end

      // Wake a parked write
      if (valid_r[w] && (state_r[w] == WR_PARKED) && wake_hit[w]) begin
        if (wake_fail[w]) begin
          state_nxt[w] = WR_DONE;
          fail_nxt[w]  = !park_comp_r[w];
          resp_nxt[w]  = RESP_SLVERR;
        end else begin
          state_nxt[w]  = park_comp_r[w] ? WR_COMP : WR_LOOKUP;
          replay_nxt[w] = 1'b1;
        end
      end

      // Take the old line; a failed read ends the write
      for (int p = 0; p < 2; p++) begin
        if (rmw_ok[p] && (rmw_tag[p] == WIDX_W'(w))) begin
          if (i_rmw_error[p]) begin
            state_nxt[w] = WR_DONE;
            fail_nxt[w]  = 1'b1;
            resp_nxt[w]  = RESP_SLVERR;
          end else begin
            state_nxt[w] = WR_COMP;
            merged_nxt[w] = 1'b1;
            old_zero_nxt[w] = 1'b0;
            old_bank_nxt[w] = p[0];
          end
        end
      end

      // Finish on the downstream completion
      if (wdone_ok && (wdone_tag == WIDX_W'(w))) begin
        state_nxt[w] = WR_DONE;
        resp_nxt[w]  = i_wdone.error ? RESP_SLVERR : RESP_OKAY;
      end

      // Free a retiring entry
      if (retire && retire_grant[w]) begin
        valid_nxt[w] = 1'b0;
        tail_nxt[w]  = 1'b0;
        ltail_nxt[w] = 1'b0;
      end

      // Hand the ID tail to the new operation
      if (i_alloc && tail_hit[w]) tail_nxt[w] = 1'b0;

      // Allocate
      if (i_alloc && free_onehot[w]) begin
        valid_nxt[w] = 1'b1;
        state_nxt[w] = (i_alloc_err != RESP_OKAY) ? WR_DONE : WR_SETTLE;
        id_nxt[w] = i_alloc_id;
        line_addr_nxt[w] = i_alloc_line_addr;
        last_nxt[w] = i_alloc_last;
        err_nxt[w] = (i_alloc_err != RESP_OKAY);
        partial_nxt[w] = i_alloc_partial;
        resp_nxt[w] = i_alloc_err;
        acc_nxt[w] = RESP_OKAY;
        merged_nxt[w] = !i_alloc_partial;
        fail_nxt[w] = 1'b0;
        old_zero_nxt[w] = 1'b0;
        old_bank_nxt[w] = 1'b0;
        pred_valid_nxt[w] = pred_hit;
        pred_tag_nxt[w] = pred_hit_tag;
        tail_nxt[w] = 1'b1;
        ltail_nxt[w] = (i_alloc_err == RESP_OKAY);
        prior_write_valid_nxt[w] = 1'b0;
        replay_nxt[w] = 1'b0;
        refs_nxt[w] = '0;
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pred_valid_r <= '0;
      tail_r <= '0;
      ltail_r <= '0;
      prior_write_valid_r <= '0;
      replay_r <= '0;
      merged_r <= '0;
      fail_r <= '0;
      settle_valid_r <= 1'b0;
      for (int w = 0; w < WRITE_TRACKERS; w++) begin
        state_r[w] <= WR_DONE;
        refs_r[w]  <= '0;
      end
      for (int r = 0; r < READ_TRACKERS; r++) read_wait_r[r] <= '0;
    end else begin
      valid_r <= valid_nxt;
      pred_valid_r <= pred_valid_nxt;
      tail_r <= tail_nxt;
      ltail_r <= ltail_nxt;
      prior_write_valid_r <= prior_write_valid_nxt;
      replay_r <= replay_nxt;
      merged_r <= merged_nxt;
      fail_r <= fail_nxt;
      settle_valid_r <= i_alloc && (i_alloc_err == RESP_OKAY);
      for (int w = 0; w < WRITE_TRACKERS; w++) begin
        state_r[w] <= state_nxt[w];
        refs_r[w]  <= refs_nxt[w];
      end
      for (int r = 0; r < READ_TRACKERS; r++) read_wait_r[r] <= read_wait_nxt[r];
    end
  end

  // Register entry fields
  always_ff @(posedge i_clk) begin
    settle_tag_r <= o_free_tag;
    last_r <= last_nxt;
    err_r <= err_nxt;
    partial_r <= partial_nxt;
    old_zero_r <= old_zero_nxt;
    old_bank_r <= old_bank_nxt;
    park_comp_r <= park_comp_nxt;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      id_r[w] <= id_nxt[w];
      line_addr_r[w] <= line_addr_nxt[w];
      resp_r[w] <= resp_nxt[w];
      acc_r[w] <= acc_nxt[w];
      pred_tag_r[w] <= pred_tag_nxt[w];
      prior_write_tag_r[w] <= prior_write_tag_nxt[w];
      reason_r[w] <= reason_nxt[w];
      mshr_r[w] <= mshr_nxt[w];
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_free_avail && !valid_r[o_free_tag])
  else $error("write tracker allocated twice");
  a_mrsp_rmw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mrsp_rmw |-> valid_r[mrsp_tag] && (state_r[mrsp_tag] == WR_SENT))
  else $error("metadata answer for a partial write that sent no lookup");
  a_mrsp_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mrsp_wr |-> valid_r[mrsp_tag] && (state_r[mrsp_tag] == WR_CBUSY))
  else $error("metadata answer for a write that is not in the compressor");
  a_rmw_expected0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_valid[0] |-> rmw_ok[0])
  else $error("old line on port 0 for a write that waits for none");
  a_rmw_expected1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_valid[1] |-> rmw_ok[1])
  else $error("old line on port 1 for a write that waits for none");
  a_wdone_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wdone_valid |-> wdone_ok)
  else $error("completion for a write that waits for none");
  a_retire_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> (refs_r[retire_tag] == '0) || fail_r[retire_tag])
  else $error("write retired while reads still forward from it");
  a_release_refs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_release |-> refs_r[i_fwd_release_wtag] != '0)
  else $error("forward reference released twice");
  a_one_ltail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_valid_r |-> $countones(
      prior_write_vec
  ) <= 1)
  else $error("two youngest writes for one line");
  a_comp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_load |-> !prior_write_valid_r[comp_idx] || done[prior_write_tag_r[comp_idx]])
  else $error("write entered the compressor ahead of an older write to its line");
  a_retire_hands_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire && !last_r[retire_tag] |-> !tail_r[retire_tag])
  else $error("burst response dropped by a retiring beat");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ))
  else $error("B changed while stalled");
`endif

endmodule
