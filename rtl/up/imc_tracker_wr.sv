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
  logic [LINE_ADDR_W-1:0] line_addr_r[WRITE_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] err_r;
  logic [WRITE_TRACKERS-1:0] err_nxt;
  logic [WRITE_TRACKERS-1:0] partial_r;
  logic [WRITE_TRACKERS-1:0] partial_nxt;
  logic [1:0] resp_r[WRITE_TRACKERS];
  logic [1:0] resp_nxt[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] merged_r;
  logic [WRITE_TRACKERS-1:0] merged_nxt;
  logic [WRITE_TRACKERS-1:0] fail_r;
  logic [WRITE_TRACKERS-1:0] fail_nxt;
  logic [WRITE_TRACKERS-1:0] old_zero_r;
  logic [WRITE_TRACKERS-1:0] old_zero_nxt;
  logic [WRITE_TRACKERS-1:0] old_bank_r;
  logic [WRITE_TRACKERS-1:0] old_bank_nxt;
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
  logic [PAGE_BITS-1:0] page[WRITE_TRACKERS];

  // Settle stage
  logic settle_valid_r;
  logic [WIDX_W-1:0] settle_tag_r;

  logic [WRITE_TRACKERS-1:0] free_onehot;
  logic [WRITE_TRACKERS-1:0] blocked;
  logic [WRITE_TRACKERS-1:0] lk_grant;
  logic [WRITE_TRACKERS-1:0] comp_grant;
  logic [WRITE_TRACKERS-1:0] done;
  logic [WRITE_TRACKERS-1:0] finished;
  logic [WRITE_TRACKERS-1:0] wake_hit;
  logic [WRITE_TRACKERS-1:0] wake_fail;
  logic [WRITE_TRACKERS-1:0] prior_write_vec;
  logic [WRITE_TRACKERS-1:0] lk_req;
  logic [WRITE_TRACKERS-1:0] lk_req_r;
  logic [WRITE_TRACKERS-1:0] lk_req_nxt;
  logic [WRITE_TRACKERS-1:0] lk_replay_req;
  logic lk_replay;
  logic [WIDX_W-1:0] lk_replay_idx;
  logic [WRITE_TRACKERS-1:0] lk_replay_grant;
  logic [WIDX_W-1:0] lk_all_idx;
  logic [WRITE_TRACKERS-1:0] lk_all_grant;
  logic lk_any;
  logic [WIDX_W-1:0] lk_idx;
  logic lk_load;
  logic lk_pick_valid_r;
  logic [WRITE_TRACKERS-1:0] lk_pick_grant_r;
  logic [WIDX_W-1:0] lk_pick_tag_r;
  logic lk_pick_replay_r;
  logic [WRITE_TRACKERS-1:0] comp_req;
  logic [WRITE_TRACKERS-1:0] comp_req_r;
  logic [WRITE_TRACKERS-1:0] comp_req_nxt;
  logic [WRITE_TRACKERS-1:0] comp_replay_req;
  logic comp_replay;
  logic [WIDX_W-1:0] comp_replay_idx;
  logic [WRITE_TRACKERS-1:0] comp_replay_grant;
  logic [WIDX_W-1:0] comp_all_idx;
  logic [WRITE_TRACKERS-1:0] comp_all_grant;
  logic comp_any;
  logic [WIDX_W-1:0] comp_idx;
  logic comp_load;
  logic comp_pick_valid_r;
  logic [WRITE_TRACKERS-1:0] comp_pick_grant_r;
  logic [WIDX_W-1:0] comp_pick_tag_r;
  logic mrsp_rmw;
  logic mrsp_wr;
  logic [WIDX_W-1:0] mrsp_tag;
  logic [WRITE_TRACKERS-1:0] park_hit;
  logic park_fail;
  logic [1:0] rmw_ok;
  logic [1:0][WIDX_W-1:0] rmw_tag;
  logic wdone_ok;
  logic [WIDX_W-1:0] wdone_tag;
  logic retire;
  logic [WIDX_W-1:0] retire_tag;
  logic [WRITE_TRACKERS-1:0] retire_grant;

  // Encode a write vector with at most one bit set
  function automatic logic [WIDX_W-1:0] write_index(logic [WRITE_TRACKERS-1:0] vector);
    write_index = '0;
    for (int i = 0; i < WRITE_TRACKERS; i++) begin
      if (vector[i]) write_index = write_index | WIDX_W'(i);
    end
  endfunction

  // Pick a free entry
  imc_up_first #(
    .N(WRITE_TRACKERS)
  ) u_free (
    .i_vector(~valid_r),
    .o_any(o_free_avail),
    .o_onehot(free_onehot),
    .o_idx(o_free_tag)
  );

  // Export state to reads and the hazard compare
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      done[w] = valid_r[w] && (state_r[w] == WR_DONE);
      o_line_addr[w] = line_addr_r[w];
      o_live[w] = valid_r[w] && !err_r[w];
      page[w] = line_addr_r[w][LINE_ADDR_W-1:LINE_W];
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

  // Track the older reads each write waits for
  imc_up_read_wait #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_read_wait (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_settle_valid(settle_valid_r),
    .i_settle_tag(settle_tag_r),
    .i_match_r(i_match_r),
    .i_r_pending(i_r_pending),
    .o_blocked(blocked)
  );

  // Ignore the code and slot size of an answer
  logic [5:0] unused_mrsp_code;

  assign unused_mrsp_code = {i_mrsp.code, i_mrsp.gran};

  // Decode metadata answers
  assign mrsp_rmw = i_mrsp_valid && (i_mrsp.kind == LK_RMW);
  assign mrsp_wr = i_mrsp_valid && (i_mrsp.kind == LK_WRITE);
  assign mrsp_tag = i_mrsp.tag[WIDX_W-1:0];

  // Match parked writes and answers against wake events
  imc_up_park #(
    .N(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_park (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_page(page),
    .i_reason(reason_r),
    .i_mshr(mshr_r),
    .i_mrsp_reason(i_mrsp.reason),
    .i_mrsp_mshr(i_mrsp.mshr),
    .i_wake(i_wake),
    .i_wake_prev(i_wake_prev),
    .o_wake_hit(wake_hit),
    .o_wake_fail(wake_fail),
    .o_park_hit(park_hit),
    .o_park_fail(park_fail)
  );

  // Match old lines and completions
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rmw_tag[p] = i_rmw_wtag[p][WIDX_W-1:0];
      rmw_ok[p]  = i_rmw_valid[p] && valid_r[rmw_tag[p]] && (state_r[rmw_tag[p]] == WR_RMW);
    end
  end

  assign wdone_tag = i_wdone.wtag[WIDX_W-1:0];
  assign wdone_ok  = i_wdone_valid && valid_r[wdone_tag] && (state_r[wdone_tag] == WR_WDONE);

  // Arbitrate lookup and compressor requests, replays first, into held picks that the ports
  // take. The requests are flops written beside the state, and each pick runs a cycle ahead
  // of its port, so the state update sees only the held grant.
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      lk_req[w] = lk_req_r[w] && !lk_pick_grant_r[w];
      lk_replay_req[w] = lk_req[w] && replay_r[w];
      comp_req[w] = comp_req_r[w] && !comp_pick_grant_r[w];
      comp_replay_req[w] = comp_req[w] && replay_r[w];
    end
  end

  // Search the replays and all requests side by side, so the replay flag selects a grant
  // rather than the request vector
  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_lk_replay_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(lk_replay_req),
    .i_advance(lk_load && lk_replay),
    .o_any(lk_replay),
    .o_idx(lk_replay_idx),
    .o_grant(lk_replay_grant)
  );

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_lk_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(lk_req),
    .i_advance(lk_load && !lk_replay),
    .o_any(lk_any),
    .o_idx(lk_all_idx),
    .o_grant(lk_all_grant)
  );

  assign lk_idx   = lk_replay ? lk_replay_idx : lk_all_idx;
  assign lk_grant = lk_replay ? lk_replay_grant : lk_all_grant;

  // Reload the lookup pick whenever it frees, and replace a held new lookup when a replay
  // waits. An empty pick holds an all-zero grant, which the request mask above relies on.
  assign lk_load  = !lk_pick_valid_r || i_lk_grant || (!lk_pick_replay_r && lk_replay);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_pick_valid_r <= 1'b0;
      lk_pick_grant_r <= '0;
    end else if (lk_load) begin
      lk_pick_valid_r <= lk_any;
      lk_pick_grant_r <= lk_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_load) begin
      lk_pick_tag_r <= lk_idx;
      lk_pick_replay_r <= lk_replay;
    end
  end

  assign o_lk_any = lk_pick_valid_r;
  assign o_lk_replay = lk_pick_valid_r && lk_pick_replay_r;
  assign o_lk_tag = lk_pick_tag_r;

  // Select the line address with the held grant, so the select runs after the pick. The
  // picked entry is valid, so its address holds while the pick does.
  always_comb begin
    o_lk_line_addr = '0;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      if (lk_pick_grant_r[w]) o_lk_line_addr = o_lk_line_addr | line_addr_r[w];
    end
  end

  // Arbitrate compressor requests the same way
  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_comp_replay_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(comp_replay_req),
    .i_advance(comp_load && comp_replay),
    .o_any(comp_replay),
    .o_idx(comp_replay_idx),
    .o_grant(comp_replay_grant)
  );

  imc_up_arb #(
    .N(WRITE_TRACKERS)
  ) u_comp_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(comp_req),
    .i_advance(comp_load && !comp_replay),
    .o_any(comp_any),
    .o_idx(comp_all_idx),
    .o_grant(comp_all_grant)
  );

  assign comp_idx   = comp_replay ? comp_replay_idx : comp_all_idx;
  assign comp_grant = comp_replay ? comp_replay_grant : comp_all_grant;

  // Hold the picked write, so the write buffer read starts from flops; the slot reloads
  // whenever it frees, empty when nothing requests
  assign comp_load  = !comp_pick_valid_r || i_comp_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_pick_valid_r <= 1'b0;
      comp_pick_grant_r <= '0;
    end else if (comp_load) begin
      comp_pick_valid_r <= comp_any;
      comp_pick_grant_r <= comp_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp_load) begin
      comp_pick_tag_r <= comp_idx;
    end
  end

  assign o_comp_any = comp_pick_valid_r;
  assign o_comp_tag = comp_pick_tag_r;

  // Select the line address with the held grant, as for lookups
  always_comb begin
    o_comp_line_addr = '0;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      if (comp_pick_grant_r[w]) o_comp_line_addr = o_comp_line_addr | line_addr_r[w];
    end
  end

  // Retire finished writes in ID order and queue their burst responses
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      finished[w] = done[w] && ((refs_r[w] == '0) || fail_r[w]);
    end
  end

  imc_up_wr_order #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_alloc(i_alloc),
    .i_alloc_onehot(free_onehot),
    .i_alloc_id(i_alloc_id),
    .i_alloc_last(i_alloc_last),
    .i_finished(finished),
    .i_resp(resp_r),
    .i_count(~err_r),
    .o_retire(retire),
    .o_retire_tag(retire_tag),
    .o_retire_grant(retire_grant),
    .o_bid(o_bid),
    .o_bresp(o_bresp),
    .o_bvalid(o_bvalid),
    .i_bready(i_bready),
    .o_wr_line(o_wr_line)
  );

  // Update the entries
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      valid_nxt[w] = valid_r[w];
      state_nxt[w] = state_r[w];
      line_addr_nxt[w] = line_addr_r[w];
      err_nxt[w] = err_r[w];
      partial_nxt[w] = partial_r[w];
      resp_nxt[w] = resp_r[w];
      merged_nxt[w] = merged_r[w];
      fail_nxt[w] = fail_r[w];
      old_zero_nxt[w] = old_zero_r[w];
      old_bank_nxt[w] = old_bank_r[w];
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

      // Take grants of the held picks
      if (i_lk_grant && lk_pick_grant_r[w]) begin
        state_nxt[w]  = WR_SENT;
        replay_nxt[w] = 1'b0;
      end
      if (i_comp_grant && comp_pick_grant_r[w]) begin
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
            end else if (park_hit[w]) begin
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
            end else if (park_hit[w]) begin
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
        ltail_nxt[w] = 1'b0;
      end

      // Allocate
      if (i_alloc && free_onehot[w]) begin
        valid_nxt[w] = 1'b1;
        state_nxt[w] = (i_alloc_err != RESP_OKAY) ? WR_DONE : WR_SETTLE;
        line_addr_nxt[w] = i_alloc_line_addr;
        err_nxt[w] = (i_alloc_err != RESP_OKAY);
        partial_nxt[w] = i_alloc_partial;
        resp_nxt[w] = i_alloc_err;
        merged_nxt[w] = !i_alloc_partial;
        fail_nxt[w] = 1'b0;
        old_zero_nxt[w] = 1'b0;
        old_bank_nxt[w] = 1'b0;
        ltail_nxt[w] = (i_alloc_err == RESP_OKAY);
        prior_write_valid_nxt[w] = 1'b0;
        replay_nxt[w] = 1'b0;
        refs_nxt[w] = '0;
      end
    end
  end

  // Derive the request flags from the next state
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      lk_req_nxt[w]   = valid_nxt[w] && (state_nxt[w] == WR_LOOKUP);
      comp_req_nxt[w] = valid_nxt[w] && (state_nxt[w] == WR_COMP);
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      lk_req_r <= '0;
      comp_req_r <= '0;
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
    end else begin
      valid_r <= valid_nxt;
      lk_req_r <= lk_req_nxt;
      comp_req_r <= comp_req_nxt;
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
    end
  end

  // Register entry fields
  always_ff @(posedge i_clk) begin
    settle_tag_r <= o_free_tag;
    err_r <= err_nxt;
    partial_r <= partial_nxt;
    old_zero_r <= old_zero_nxt;
    old_bank_r <= old_bank_nxt;
    park_comp_r <= park_comp_nxt;
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      line_addr_r[w] <= line_addr_nxt[w];
      resp_r[w] <= resp_nxt[w];
      prior_write_tag_r[w] <= prior_write_tag_nxt[w];
      reason_r[w] <= reason_nxt[w];
      mshr_r[w] <= mshr_nxt[w];
    end
  end

`ifndef SYNTHESIS
  for (genvar w = 0; w < WRITE_TRACKERS; w++) begin : g_assert
    a_lk_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lk_req_r[w] == (valid_r[w] && (state_r[w] == WR_LOOKUP)))
    else $error("lookup request flag out of step with the state");
    a_comp_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comp_req_r[w] == (valid_r[w] && (state_r[w] == WR_COMP)))
    else $error("compressor request flag out of step with the state");
  end
  a_lk_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lk_pick_valid_r |-> lk_req_r[lk_pick_tag_r]
                        && (lk_pick_grant_r == (WRITE_TRACKERS'(1) << lk_pick_tag_r)))
  else $error("held lookup pick for a write that does not request one");
  a_lk_pick_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !lk_pick_valid_r |-> lk_pick_grant_r == '0)
  else $error("empty lookup pick holds a grant");
  a_comp_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_pick_valid_r |-> comp_req_r[comp_pick_tag_r]
                          && (comp_pick_grant_r == (WRITE_TRACKERS'(1) << comp_pick_tag_r)))
  else $error("held compressor pick for a write that does not request one");
  a_comp_pick_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !comp_pick_valid_r |-> comp_pick_grant_r == '0)
  else $error("empty compressor pick holds a grant");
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
    comp_load && comp_any |-> !prior_write_valid_r[comp_idx] || done[prior_write_tag_r[comp_idx]])
  else $error("write entered the compressor ahead of an older write to its line");
`endif

endmodule
