// Read line operation tracker

module imc_tracker_rd
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS),
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Allocation
  output logic o_free_avail,
  output logic [RIDX_W-1:0] o_free_tag,
  input logic i_alloc,
  input logic [ID_W-1:0] i_alloc_id,
  input logic [LINE_ADDR_W-1:0] i_alloc_line_addr,
  input logic i_alloc_last,
  input logic [1:0] i_alloc_err,

  // Settle against older writes
  input logic [WRITE_TRACKERS-1:0] i_match_w,
  input logic i_match_new,
  input logic [WIDX_W-1:0] i_new_wtag,
  input logic [WRITE_TRACKERS-1:0] i_w_ltail,
  input logic [WRITE_TRACKERS-1:0] i_w_done,
  input logic [WRITE_TRACKERS-1:0] i_w_merged,
  input logic [WRITE_TRACKERS-1:0] i_w_fail,
  output logic o_attach,
  output logic [WIDX_W-1:0] o_attach_wtag,

  // Table for the hazard compare
  output logic [READ_TRACKERS-1:0] o_live,
  output logic [  LINE_ADDR_W-1:0] o_line_addr[READ_TRACKERS],
  output logic [READ_TRACKERS-1:0] o_pending,

  // Lookup requests
  output logic o_lk_any,
  output logic o_lk_replay,
  output logic [RIDX_W-1:0] o_lk_tag,
  output logic [LINE_ADDR_W-1:0] o_lk_line_addr,
  input logic i_lk_grant,
  output logic o_direct_valid,
  output logic [RIDX_W-1:0] o_direct_tag,
  output logic [LINE_ADDR_W-1:0] o_direct_line_addr,
  input logic i_direct_taken,

  // Metadata answers and wake events
  input logic i_mrsp_valid,
  input meta_rsp_t i_mrsp,
  input wake_t i_wake,
  input wake_t i_wake_prev,

  // Returned lines
  input logic [1:0] i_rd_valid,
  input logic [1:0][RTAG_W-1:0] i_rd_tag,
  input logic [1:0] i_rd_error,

  // Forwarding from the write buffer
  output logic o_fwd_any,
  output logic [RIDX_W-1:0] o_fwd_rtag,
  output logic [WIDX_W-1:0] o_fwd_wtag,
  input logic i_fwd_grant,
  input logic i_fwd_done,
  input logic [RIDX_W-1:0] i_fwd_done_rtag,

  // R output stage
  input logic [2:0] i_out_count,
  input logic i_out_inflight,
  output logic [1:0] o_bypass,
  output logic [ID_W-1:0] o_bypass_id,
  output logic o_bypass_last,
  output logic o_sel,
  output logic [RIDX_W-1:0] o_sel_tag,
  output logic [ID_W-1:0] o_sel_id,
  output logic o_sel_last,
  output logic [1:0] o_sel_resp,
  output logic o_sel_zero,
  output logic o_sel_bank,
  output logic o_sel_count
);

  localparam int unsigned OUT_DEPTH = 4;

  typedef enum logic [2:0] {
    RD_SETTLE   = 3'd0,
    RD_LOOKUP   = 3'd1,
    RD_SENT     = 3'd2,
    RD_PARKED   = 3'd3,
    RD_DATA     = 3'd4,
    RD_FWD      = 3'd5,
    RD_FWD_BUSY = 3'd6,
    RD_READY    = 3'd7
  } rd_state_e;

  // Entry table
  logic [READ_TRACKERS-1:0] valid_r;
  logic [READ_TRACKERS-1:0] valid_nxt;
  rd_state_e state_r[READ_TRACKERS];
  rd_state_e state_nxt[READ_TRACKERS];
  logic [ID_W-1:0] id_r[READ_TRACKERS];
  logic [ID_W-1:0] id_nxt[READ_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_r[READ_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] last_r;
  logic [READ_TRACKERS-1:0] last_nxt;
  logic [READ_TRACKERS-1:0] err_r;
  logic [READ_TRACKERS-1:0] err_nxt;
  logic [1:0] resp_r[READ_TRACKERS];
  logic [1:0] resp_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] zero_r;
  logic [READ_TRACKERS-1:0] zero_nxt;
  logic [READ_TRACKERS-1:0] bank_r;
  logic [READ_TRACKERS-1:0] bank_nxt;
  logic [READ_TRACKERS-1:0] pred_valid_r;
  logic [READ_TRACKERS-1:0] pred_valid_nxt;
  logic [RIDX_W-1:0] pred_tag_r[READ_TRACKERS];
  logic [RIDX_W-1:0] pred_tag_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] tail_r;
  logic [READ_TRACKERS-1:0] tail_nxt;
  logic [WIDX_W-1:0] fwd_wtag_r[READ_TRACKERS];
  logic [WIDX_W-1:0] fwd_wtag_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] replay_r;
  logic [READ_TRACKERS-1:0] replay_nxt;
  logic [2:0] reason_r[READ_TRACKERS];
  logic [2:0] reason_nxt[READ_TRACKERS];
  logic [2:0] mshr_r[READ_TRACKERS];
  logic [2:0] mshr_nxt[READ_TRACKERS];

  // Settle stage
  logic settle_valid_r;
  logic [RIDX_W-1:0] settle_tag_r;
  logic [LINE_ADDR_W-1:0] settle_line_addr_r;

  logic [READ_TRACKERS-1:0] free_onehot;
  logic [READ_TRACKERS-1:0] unused_free_above;
  logic [READ_TRACKERS-1:0] sel_grant;
  logic [READ_TRACKERS-1:0] lk_grant;
  logic [READ_TRACKERS-1:0] fwd_grant;
  logic [ID_W-1:0] port_id[2];
  logic [1:0] port_last;
  logic [READ_TRACKERS-1:0] wake_hit;
  logic [READ_TRACKERS-1:0] unlock_now;
  logic [READ_TRACKERS-1:0] unlock_prev_r;
  logic [READ_TRACKERS-1:0] wake_fail;
  logic [READ_TRACKERS-1:0] tail_hit;
  logic [READ_TRACKERS-1:0] lk_req;
  logic [READ_TRACKERS-1:0] lk_replay_req;
  logic [READ_TRACKERS-1:0] fwd_req;
  logic [READ_TRACKERS-1:0] fwd_ready_r;
  logic [READ_TRACKERS-1:0] fwd_ready_nxt;
  logic fwd_any;
  logic [RIDX_W-1:0] fwd_idx;
  logic fwd_load;
  logic fwd_pick_valid_r;
  logic [RIDX_W-1:0] fwd_pick_rtag_r;
  logic [WIDX_W-1:0] fwd_pick_wtag_r;
  logic fwd_cand_load;
  logic fwd_cand_valid_r;
  logic [READ_TRACKERS-1:0] fwd_cand_grant_r;
  logic [RIDX_W-1:0] fwd_cand_idx_r;
  logic fwd_cand_live;
  logic [WIDX_W-1:0] fwd_cand_wtag;
  logic [READ_TRACKERS-1:0] sel_req;
  logic sel_load;
  logic pick_valid_r;
  logic [READ_TRACKERS-1:0] pick_grant_r;
  logic [RIDX_W-1:0] pick_idx_r;
  logic [WRITE_TRACKERS-1:0] src_vec;
  logic src_any;
  logic [WIDX_W-1:0] src_tag;
  logic [RIDX_W-1:0] pred_hit_tag;
  logic pred_hit;
  logic mrsp_rd;
  logic [RIDX_W-1:0] mrsp_tag;
  logic park_hit_now;
  logic park_fail_now;
  logic park_hit_prev;
  logic park_fail_prev;
  logic park_fail;
  logic [1:0] data_ok;
  logic [1:0][RIDX_W-1:0] data_tag;
  logic bypass_room;
  logic [1:0][READ_TRACKERS-1:0] port_hit;
  logic [1:0][READ_TRACKERS-1:0] bypass_hit;
  logic [READ_TRACKERS-1:0] bypass_vec;
  logic [READ_TRACKERS-1:0] leaving;
  logic sel_any;
  logic [RIDX_W-1:0] sel_idx;
  logic sel_room;
  logic [RIDX_W-1:0] lk_idx;
  logic lk_any;

  // Encode a read vector with at most one bit set
  function automatic logic [RIDX_W-1:0] read_index(logic [READ_TRACKERS-1:0] vector);
    read_index = '0;
    for (int i = 0; i < READ_TRACKERS; i++) begin
      if (vector[i]) read_index = read_index | RIDX_W'(i);
    end
  endfunction

  // Encode a write vector with at most one bit set
  function automatic logic [WIDX_W-1:0] write_index(logic [WRITE_TRACKERS-1:0] vector);
    write_index = '0;
    for (int i = 0; i < WRITE_TRACKERS; i++) begin
      if (vector[i]) write_index = write_index | WIDX_W'(i);
    end
  endfunction

  // Pick a free entry
  imc_up_first #(
    .N(READ_TRACKERS)
  ) u_free (
    .i_vector(~valid_r),
    .o_any(o_free_avail),
    .o_onehot(free_onehot),
    .o_above(unused_free_above),
    .o_idx(o_free_tag)
  );

  // Find the youngest older write to the line, a write created in the same cycle first
  assign src_vec = i_match_w & i_w_ltail & ~i_w_done;
  assign src_any = settle_valid_r && (i_match_new || (|src_vec));
  assign src_tag = i_match_new ? i_new_wtag : write_index(src_vec);
  assign o_attach = src_any;
  assign o_attach_wtag = src_tag;

  // Present a settled read to the lookup port at once, with its line address kept from the
  // allocation rather than read back from the table
  assign o_direct_valid = settle_valid_r && !src_any;
  assign o_direct_tag = settle_tag_r;
  assign o_direct_line_addr = settle_line_addr_r;

  // Ignore the code and slot size of an answer
  logic [5:0] unused_mrsp_code;

  assign unused_mrsp_code = {i_mrsp.code, i_mrsp.gran};

  // Match the unlocked page against every entry, and keep last cycle's match
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      unlock_now[r] = i_wake.unlock && (i_wake.unlock_page == PAGE_W'(line_addr_r[r][LINE_ADDR_W-1:LINE_W]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unlock_prev_r <= '0;
    else unlock_prev_r <= unlock_now;
  end

  // Decode a metadata answer for a read
  assign mrsp_rd  = i_mrsp_valid && (i_mrsp.kind == LK_READ);
  assign mrsp_tag = i_mrsp.tag[RIDX_W-1:0];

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

  // Take the earlier of two matching events, since it is the one that woke the read
  assign park_fail = park_hit_prev ? park_fail_prev : park_fail_now;

  // Match parked entries against this cycle's events
  for (genvar r = 0; r < READ_TRACKERS; r++) begin : g_wake
    imc_up_wake u_wake (
      .i_reason(reason_r[r]),
      .i_mshr(mshr_r[r]),
      .i_unlock_match(unlock_now[r]),
      .i_wake(i_wake),
      .o_hit(wake_hit[r]),
      .o_fail(wake_fail[r])
    );
  end

  // Bypass a returned line into the R output stage, decoding each port's tag per entry
  always_comb begin
    bypass_room = !i_out_inflight && (i_out_count < 3'(OUT_DEPTH));
    for (int p = 0; p < 2; p++) begin
      data_tag[p] = i_rd_tag[p][RIDX_W-1:0];
      for (int r = 0; r < READ_TRACKERS; r++) begin
        port_hit[p][r] = i_rd_valid[p] && (data_tag[p] == RIDX_W'(r)) && valid_r[r]
                         && (state_r[r] == RD_DATA);
      end
      data_ok[p] = |port_hit[p];
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      bypass_hit[0][r] = bypass_room && port_hit[0][r] && !pred_valid_r[r];
      bypass_hit[1][r] = bypass_room && !i_rd_valid[0] && port_hit[1][r] && !pred_valid_r[r];
    end
    o_bypass[0] = |bypass_hit[0];
    o_bypass[1] = |bypass_hit[1];
    bypass_vec = bypass_hit[0] | bypass_hit[1];
    port_id[0] = id_r[data_tag[0]];
    port_id[1] = id_r[data_tag[1]];
    port_last[0] = last_r[data_tag[0]];
    port_last[1] = last_r[data_tag[1]];
    o_bypass_id = i_rd_valid[0] ? port_id[0] : port_id[1];
    o_bypass_last = i_rd_valid[0] ? port_last[0] : port_last[1];
  end

  // Pick a buffered line that is next in its ID's order. The pick is registered and sent a
  // cycle later, so the line after it in the same ID may be picked while it waits.
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      sel_req[r] = valid_r[r] && (state_r[r] == RD_READY) && !(pick_valid_r && pick_grant_r[r])
                   && (!pred_valid_r[r] || (pick_valid_r && (pred_tag_r[r] == pick_idx_r)));
    end
  end

  // Leave room for a bypass next cycle, so the pick does not wait on this cycle's returns
  assign sel_room = (i_out_count + 3'(i_out_inflight)) <= 3'(OUT_DEPTH - 2);

  imc_up_arb #(
    .N(READ_TRACKERS)
  ) u_sel_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(sel_req),
    .i_advance(sel_load),
    .o_any(sel_any),
    .o_idx(sel_idx),
    .o_grant(sel_grant)
  );

  // Send the held pick, and load the next one as it leaves
  assign o_sel = i_rst_n && pick_valid_r && sel_room;
  assign sel_load = sel_any && (!pick_valid_r || o_sel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (sel_load) begin
      pick_valid_r <= 1'b1;
    end else if (o_sel) begin
      pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_load) begin
      pick_grant_r <= sel_grant;
      pick_idx_r   <= sel_idx;
    end
  end

  // A picked entry stays ready with the same fields until it is sent
  assign o_sel_tag = pick_idx_r;
  assign o_sel_id = id_r[pick_idx_r];
  assign o_sel_last = last_r[pick_idx_r];
  assign o_sel_resp = resp_r[pick_idx_r];
  assign o_sel_zero = zero_r[pick_idx_r];
  assign o_sel_bank = bank_r[pick_idx_r];
  assign o_sel_count = !err_r[pick_idx_r];

  // Arbitrate lookup requests, replays first
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      lk_req[r] = valid_r[r] && (state_r[r] == RD_LOOKUP);
      lk_replay_req[r] = lk_req[r] && replay_r[r];
    end
  end

  assign o_lk_replay = |lk_replay_req;

  imc_up_arb #(
    .N(READ_TRACKERS)
  ) u_lk_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(o_lk_replay ? lk_replay_req : lk_req),
    .i_advance(i_lk_grant),
    .o_any(lk_any),
    .o_idx(lk_idx),
    .o_grant(lk_grant)
  );

  assign o_lk_any = lk_any;
  assign o_lk_tag = lk_idx;

  // Select the line address with the one-hot grant, so it need not wait for the encoded tag
  always_comb begin
    o_lk_line_addr = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (lk_grant[r]) o_lk_line_addr = o_lk_line_addr | line_addr_r[r];
    end
  end

  // Register which sources are merged, to keep the source lookup off the pick path. An entry
  // counts only from its second cycle in RD_FWD, when its source tag is settled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fwd_ready_r <= '0;
    else fwd_ready_r <= fwd_ready_nxt;
  end

  // Arbitrate forwards whose source line is merged, leaving out the held candidate
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      fwd_ready_nxt[r] = (state_r[r] == RD_FWD) && i_w_merged[fwd_wtag_r[r]]
                         && !i_w_fail[fwd_wtag_r[r]];
      fwd_req[r] = valid_r[r] && (state_r[r] == RD_FWD) && fwd_ready_r[r]
                   && !(fwd_cand_valid_r && fwd_cand_grant_r[r]);
    end
  end

  imc_up_arb #(
    .N(READ_TRACKERS)
  ) u_fwd_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(fwd_req),
    .i_advance(fwd_cand_load),
    .o_any(fwd_any),
    .o_idx(fwd_idx),
    .o_grant(fwd_grant)
  );

  // Register the arbiter's winner as a candidate, and check next cycle that it still forwards
  always_comb begin
    fwd_cand_live = 1'b0;
    fwd_cand_wtag = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (fwd_cand_grant_r[r]) begin
        fwd_cand_live = fwd_cand_live | (valid_r[r] && (state_r[r] == RD_FWD) && fwd_ready_r[r]);
        fwd_cand_wtag = fwd_cand_wtag | fwd_wtag_r[r];
      end
    end
    fwd_cand_live = fwd_cand_live && fwd_cand_valid_r;
  end

  // Hold the picked forward, so the write buffer read starts from flops
  assign fwd_load = fwd_cand_live && (!fwd_pick_valid_r || i_fwd_grant);
  assign fwd_cand_load = fwd_any && (!fwd_cand_valid_r || fwd_load || !fwd_cand_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_cand_valid_r <= 1'b0;
    end else if (fwd_cand_load) begin
      fwd_cand_valid_r <= 1'b1;
    end else if (fwd_load || !fwd_cand_live) begin
      fwd_cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_cand_load) begin
      fwd_cand_grant_r <= fwd_grant;
      fwd_cand_idx_r   <= fwd_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_pick_valid_r <= 1'b0;
    end else if (fwd_load) begin
      fwd_pick_valid_r <= 1'b1;
    end else if (i_fwd_grant) begin
      fwd_pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_load) begin
      fwd_pick_rtag_r <= fwd_cand_idx_r;
      fwd_pick_wtag_r <= fwd_cand_wtag;
    end
  end

  assign o_fwd_any = fwd_pick_valid_r;
  assign o_fwd_rtag = fwd_pick_rtag_r;
  assign o_fwd_wtag = fwd_pick_wtag_r;

  // Mark the entries that move to the R output this cycle
  assign leaving = (o_sel ? pick_grant_r : '0) | bypass_vec;

  // Find the tail of the new operation's ID
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      tail_hit[r] = valid_r[r] && tail_r[r] && (id_r[r] == i_alloc_id);
    end
    pred_hit_tag = read_index(tail_hit);
    pred_hit = (|tail_hit) && !(|(tail_hit & leaving));
  end

  // Export the table
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      o_line_addr[r] = line_addr_r[r];
      o_live[r] = valid_r[r] && !err_r[r];
      o_pending[r] = valid_r[r] && (state_r[r] != RD_READY);
    end
  end

  // Update the entries
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      valid_nxt[r] = valid_r[r];
      state_nxt[r] = state_r[r];
      id_nxt[r] = id_r[r];
      line_addr_nxt[r] = line_addr_r[r];
      last_nxt[r] = last_r[r];
      err_nxt[r] = err_r[r];
      resp_nxt[r] = resp_r[r];
      zero_nxt[r] = zero_r[r];
      bank_nxt[r] = bank_r[r];
      pred_valid_nxt[r] = pred_valid_r[r];
      pred_tag_nxt[r] = pred_tag_r[r];
      tail_nxt[r] = tail_r[r];
      fwd_wtag_nxt[r] = fwd_wtag_r[r];
      replay_nxt[r] = replay_r[r];
      reason_nxt[r] = reason_r[r];
      mshr_nxt[r] = mshr_r[r];

      // Release the order link when the predecessor moves to the R output
      if ((o_sel && (pred_tag_r[r] == o_sel_tag)) || (o_bypass[0] && (pred_tag_r[r] == data_tag[0]))
          || (o_bypass[1] && (pred_tag_r[r] == data_tag[1]))) begin
        pred_valid_nxt[r] = 1'b0;
      end

      // Settle by forwarding or by a lookup
      if (settle_valid_r && (settle_tag_r == RIDX_W'(r))) begin
        if (src_any) begin
          state_nxt[r] = RD_FWD;
          fwd_wtag_nxt[r] = src_tag;
        end else if (i_direct_taken) begin
          state_nxt[r] = RD_SENT;
        end else begin
          state_nxt[r] = RD_LOOKUP;
        end
      end

      // Take a lookup grant
      if (i_lk_grant && lk_grant[r]) begin
        state_nxt[r]  = RD_SENT;
        replay_nxt[r] = 1'b0;
      end

      // Apply a metadata answer
      if (mrsp_rd && (mrsp_tag == RIDX_W'(r))) begin
        unique case (i_mrsp.status)
          MRSP_ISSUED: state_nxt[r] = RD_DATA;
          MRSP_ZERO: begin
            state_nxt[r] = RD_READY;
            zero_nxt[r]  = 1'b1;
            resp_nxt[r]  = RESP_OKAY;
          end
          MRSP_PARK: begin
            reason_nxt[r] = i_mrsp.reason;
            mshr_nxt[r]   = i_mrsp.mshr;
            if (park_fail) begin
              state_nxt[r] = RD_READY;
              zero_nxt[r]  = 1'b1;
              resp_nxt[r]  = RESP_SLVERR;
            end else if (park_hit_now || park_hit_prev) begin
              state_nxt[r]  = RD_LOOKUP;
              replay_nxt[r] = 1'b1;
            end else begin
              state_nxt[r] = RD_PARKED;
            end
          end
          default: begin
            state_nxt[r] = RD_READY;
            zero_nxt[r]  = 1'b1;
            resp_nxt[r]  = RESP_SLVERR;
          end
        endcase
      end

      // Wake a parked read
      if (valid_r[r] && (state_r[r] == RD_PARKED) && wake_hit[r]) begin
        if (wake_fail[r]) begin
          state_nxt[r] = RD_READY;
          zero_nxt[r]  = 1'b1;
          resp_nxt[r]  = RESP_SLVERR;
        end else begin
          state_nxt[r]  = RD_LOOKUP;
          replay_nxt[r] = 1'b1;
        end
      end

      // Store a returned line; an error beat carries zero data
      for (int p = 0; p < 2; p++) begin
        if (port_hit[p][r]) begin
          state_nxt[r] = RD_READY;
          bank_nxt[r]  = p[0];
          zero_nxt[r]  = i_rd_error[p];
          resp_nxt[r]  = i_rd_error[p] ? RESP_SLVERR : RESP_OKAY;
        end
      end

      // Look the line up when the forward source failed its read
      if (valid_r[r] && (state_r[r] == RD_FWD) && i_w_fail[fwd_wtag_r[r]]) begin
        state_nxt[r] = RD_LOOKUP;
      end
      if (fwd_load && fwd_cand_grant_r[r]) begin
        state_nxt[r] = RD_FWD_BUSY;
      end
      if (i_fwd_done && (i_fwd_done_rtag == RIDX_W'(r))) begin
        state_nxt[r] = RD_READY;
        bank_nxt[r]  = 1'b1;
        zero_nxt[r]  = 1'b0;
        resp_nxt[r]  = RESP_OKAY;
      end

      // Free the entry as it leaves for the R output
      if (leaving[r]) begin
        valid_nxt[r] = 1'b0;
        tail_nxt[r]  = 1'b0;
      end

      // Hand the ID tail to the new operation
      if (i_alloc && tail_hit[r]) tail_nxt[r] = 1'b0;

      // Allocate
      if (i_alloc && free_onehot[r]) begin
        valid_nxt[r] = 1'b1;
        state_nxt[r] = (i_alloc_err != RESP_OKAY) ? RD_READY : RD_SETTLE;
        id_nxt[r] = i_alloc_id;
        line_addr_nxt[r] = i_alloc_line_addr;
        last_nxt[r] = i_alloc_last;
        err_nxt[r] = (i_alloc_err != RESP_OKAY);
        resp_nxt[r] = i_alloc_err;
        zero_nxt[r] = 1'b1;
        bank_nxt[r] = 1'b0;
        pred_valid_nxt[r] = pred_hit;
        pred_tag_nxt[r] = pred_hit_tag;
        tail_nxt[r] = 1'b1;
        replay_nxt[r] = 1'b0;
      end
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pred_valid_r <= '0;
      tail_r <= '0;
      replay_r <= '0;
      settle_valid_r <= 1'b0;
      for (int r = 0; r < READ_TRACKERS; r++) state_r[r] <= RD_READY;
    end else begin
      valid_r <= valid_nxt;
      pred_valid_r <= pred_valid_nxt;
      tail_r <= tail_nxt;
      replay_r <= replay_nxt;
      settle_valid_r <= i_alloc && (i_alloc_err == RESP_OKAY);
      for (int r = 0; r < READ_TRACKERS; r++) state_r[r] <= state_nxt[r];
    end
  end

  // Register entry fields
  always_ff @(posedge i_clk) begin
    settle_tag_r <= o_free_tag;
    settle_line_addr_r <= i_alloc_line_addr;
    last_r <= last_nxt;
    err_r <= err_nxt;
    zero_r <= zero_nxt;
    bank_r <= bank_nxt;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      id_r[r] <= id_nxt[r];
      line_addr_r[r] <= line_addr_nxt[r];
      resp_r[r] <= resp_nxt[r];
      pred_tag_r[r] <= pred_tag_nxt[r];
      fwd_wtag_r[r] <= fwd_wtag_nxt[r];
      reason_r[r] <= reason_nxt[r];
      mshr_r[r] <= mshr_nxt[r];
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_free_avail && !valid_r[o_free_tag])
  else $error("read tracker allocated twice");
  a_mrsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mrsp_rd |-> valid_r[mrsp_tag] && (state_r[mrsp_tag] == RD_SENT))
  else $error("metadata answer for a read that sent no lookup");
  a_data_expected0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[0] |-> data_ok[0])
  else $error("line returned on port 0 for a read that waits for none");
  a_data_expected1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[1] |-> data_ok[1])
  else $error("line returned on port 1 for a read that waits for none");
  a_same_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid[0] && i_rd_valid[1] |-> data_tag[0] != data_tag[1])
  else $error("one read returned on both ports");
  a_sel_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sel |-> valid_r[o_sel_tag] && !pred_valid_r[o_sel_tag] && (state_r[o_sel_tag] == RD_READY))
  else $error("read line left out of ID order");
  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(bypass_vec & pred_valid_r)))
  else $error("bypassed read line left out of ID order");
  a_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> $countones(tail_hit) <= 1)
  else $error("two tails for one ID");
  a_settle_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settle_valid_r |-> settle_line_addr_r == line_addr_r[settle_tag_r])
  else $error("settled read presented with a stale line address");
  a_fwd_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_done |-> valid_r[i_fwd_done_rtag] && (state_r[i_fwd_done_rtag] == RD_FWD_BUSY))
  else $error("forwarded line for a read that asked for none");
`endif

endmodule
