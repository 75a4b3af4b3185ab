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
  output logic o_lk_busy,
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
  logic [LINE_ADDR_W-1:0] line_addr_r[READ_TRACKERS];
  logic [LINE_ADDR_W-1:0] line_addr_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] err_r;
  logic [READ_TRACKERS-1:0] err_nxt;
  logic [1:0] resp_r[READ_TRACKERS];
  logic [1:0] resp_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] zero_r;
  logic [READ_TRACKERS-1:0] zero_nxt;
  logic [READ_TRACKERS-1:0] bank_r;
  logic [READ_TRACKERS-1:0] bank_nxt;
  logic [WIDX_W-1:0] fwd_wtag_r[READ_TRACKERS];
  logic [WIDX_W-1:0] fwd_wtag_nxt[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] replay_r;
  logic [READ_TRACKERS-1:0] replay_nxt;
  logic [2:0] reason_r[READ_TRACKERS];
  logic [2:0] reason_nxt[READ_TRACKERS];
  logic [2:0] mshr_r[READ_TRACKERS];
  logic [2:0] mshr_nxt[READ_TRACKERS];
  logic [PAGE_BITS-1:0] page[READ_TRACKERS];

  // Settle stage
  logic settle_valid_r;
  logic [RIDX_W-1:0] settle_tag_r;
  logic [LINE_ADDR_W-1:0] settle_line_addr_r;

  logic [READ_TRACKERS-1:0] free_onehot;
  logic [READ_TRACKERS-1:0] lk_grant;
  logic lk_any;
  logic lk_replay;
  logic [RIDX_W-1:0] lk_idx;
  logic lk_load;
  logic lk_pick_valid_r;
  logic [READ_TRACKERS-1:0] lk_pick_grant_r;
  logic [RIDX_W-1:0] lk_pick_tag_r;
  logic lk_pick_replay_r;
  logic [READ_TRACKERS-1:0] wake_hit;
  logic [READ_TRACKERS-1:0] wake_fail;
  logic [READ_TRACKERS-1:0] lk_req;
  logic [READ_TRACKERS-1:0] lk_req_r;
  logic [READ_TRACKERS-1:0] lk_req_nxt;
  logic [READ_TRACKERS-1:0] lk_replay_req;
  logic [RIDX_W-1:0] lk_replay_idx;
  logic [READ_TRACKERS-1:0] lk_replay_grant;
  logic [RIDX_W-1:0] lk_all_idx;
  logic [READ_TRACKERS-1:0] lk_all_grant;
  logic [READ_TRACKERS-1:0] ready;
  logic [READ_TRACKERS-1:0] fwd_waiting;
  logic [READ_TRACKERS-1:0] fwd_taken;
  logic [READ_TRACKERS-1:0] leaving;
  logic [WRITE_TRACKERS-1:0] src_vec;
  logic src_any;
  logic [WIDX_W-1:0] src_tag;
  logic mrsp_rd;
  logic [RIDX_W-1:0] mrsp_tag;
  logic [READ_TRACKERS-1:0] park_hit;
  logic park_fail;
  logic [1:0][RIDX_W-1:0] data_tag;
  logic [1:0][READ_TRACKERS-1:0] port_hit;
  logic [1:0] data_ok;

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

  // Decode a metadata answer for a read
  assign mrsp_rd = i_mrsp_valid && (i_mrsp.kind == LK_READ);
  assign mrsp_tag = i_mrsp.tag[RIDX_W-1:0];

  // Match parked reads and answers against wake events
  imc_up_park #(
    .N(READ_TRACKERS),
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

  // Decode each port's returned tag per entry
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      data_tag[p] = i_rd_tag[p][RIDX_W-1:0];
      for (int r = 0; r < READ_TRACKERS; r++) begin
        port_hit[p][r] = i_rd_valid[p] && (data_tag[p] == RIDX_W'(r)) && valid_r[r]
                         && (state_r[r] == RD_DATA);
      end
      data_ok[p] = |port_hit[p];
    end
  end

  // Send lines to the R output in ID order
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      ready[r] = valid_r[r] && (state_r[r] == RD_READY);
    end
  end

  imc_up_rd_order #(
    .READ_TRACKERS(READ_TRACKERS)
  ) u_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_alloc(i_alloc),
    .i_alloc_onehot(free_onehot),
    .i_alloc_tag(o_free_tag),
    .i_alloc_id(i_alloc_id),
    .i_alloc_last(i_alloc_last),
    .i_ready(ready),
    .i_rd_valid0(i_rd_valid[0]),
    .i_data_tag(data_tag),
    .i_port_hit(port_hit),
    .i_out_count(i_out_count),
    .i_out_inflight(i_out_inflight),
    .o_bypass(o_bypass),
    .o_bypass_id(o_bypass_id),
    .o_bypass_last(o_bypass_last),
    .o_sel(o_sel),
    .o_sel_tag(o_sel_tag),
    .o_sel_id(o_sel_id),
    .o_sel_last(o_sel_last),
    .o_leaving(leaving)
  );

  // A picked entry stays ready with the same fields until it is sent
  assign o_sel_resp  = resp_r[o_sel_tag];
  assign o_sel_zero  = zero_r[o_sel_tag];
  assign o_sel_bank  = bank_r[o_sel_tag];
  assign o_sel_count = !err_r[o_sel_tag];

  // Arbitrate lookup requests, replays first, into a held pick that the lookup port takes.
  // The request is a flop written beside the state, and the pick runs a cycle ahead of the
  // port, so neither the arbiter nor the line address select waits on the grant.
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      lk_req[r] = lk_req_r[r] && !lk_pick_grant_r[r];
      lk_replay_req[r] = lk_req[r] && replay_r[r];
    end
  end

  // Search the replays and all requests side by side, so the replay flag selects a grant
  // rather than the request vector
  imc_up_arb #(
    .N(READ_TRACKERS)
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
    .N(READ_TRACKERS)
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

  // Reload the pick whenever it frees, and replace a held new lookup when a replay waits,
  // since replays go first. An empty pick holds an all-zero grant, which the request mask
  // above relies on instead of the wide fan-out of the valid flag.
  assign lk_load  = !lk_pick_valid_r || i_lk_grant || (!lk_pick_replay_r && lk_replay);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_pick_valid_r <= 1'b0;
    end else if (lk_load) begin
      lk_pick_valid_r <= lk_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_load) begin
      lk_pick_grant_r <= lk_grant;
      lk_pick_tag_r <= lk_idx;
      lk_pick_replay_r <= lk_replay;
    end
  end

  assign o_lk_any = lk_pick_valid_r;
  assign o_lk_busy = |lk_req_r;
  assign o_lk_replay = lk_pick_valid_r && lk_pick_replay_r;
  assign o_lk_tag = lk_pick_tag_r;

  // Select the line address with the held grant, so the select runs after the pick. The
  // picked entry is valid, so its address holds while the pick does.
  always_comb begin
    o_lk_line_addr = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (lk_pick_grant_r[r]) o_lk_line_addr = o_lk_line_addr | line_addr_r[r];
    end
  end

  // Pick reads whose forward source is merged
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      fwd_waiting[r] = valid_r[r] && (state_r[r] == RD_FWD);
    end
  end

  imc_up_rd_fwd #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_fwd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_waiting(fwd_waiting),
    .i_wtag(fwd_wtag_r),
    .i_w_merged(i_w_merged),
    .i_w_fail(i_w_fail),
    .o_fwd_any(o_fwd_any),
    .o_fwd_rtag(o_fwd_rtag),
    .o_fwd_wtag(o_fwd_wtag),
    .i_fwd_grant(i_fwd_grant),
    .o_taken(fwd_taken)
  );

  // Export the table
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      o_line_addr[r] = line_addr_r[r];
      o_live[r] = valid_r[r] && !err_r[r];
      o_pending[r] = valid_r[r] && (state_r[r] != RD_READY);
      page[r] = line_addr_r[r][LINE_ADDR_W-1:LINE_W];
    end
  end

  // Update the entries
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      valid_nxt[r] = valid_r[r];
      state_nxt[r] = state_r[r];
      line_addr_nxt[r] = line_addr_r[r];
      err_nxt[r] = err_r[r];
      resp_nxt[r] = resp_r[r];
      zero_nxt[r] = zero_r[r];
      bank_nxt[r] = bank_r[r];
      fwd_wtag_nxt[r] = fwd_wtag_r[r];
      replay_nxt[r] = replay_r[r];
      reason_nxt[r] = reason_r[r];
      mshr_nxt[r] = mshr_r[r];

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
      if (i_lk_grant && lk_pick_grant_r[r]) begin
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
            end else if (park_hit[r]) begin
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
      if (fwd_waiting[r] && i_w_fail[fwd_wtag_r[r]]) begin
        state_nxt[r] = RD_LOOKUP;
      end
      if (fwd_taken[r]) begin
        state_nxt[r] = RD_FWD_BUSY;
      end
      if (i_fwd_done && (i_fwd_done_rtag == RIDX_W'(r))) begin
        state_nxt[r] = RD_READY;
        bank_nxt[r]  = 1'b1;
        zero_nxt[r]  = 1'b0;
        resp_nxt[r]  = RESP_OKAY;
      end

      // Free the entry as it leaves for the R output
      if (leaving[r]) valid_nxt[r] = 1'b0;

      // Allocate
      if (i_alloc && free_onehot[r]) begin
        valid_nxt[r] = 1'b1;
        state_nxt[r] = (i_alloc_err != RESP_OKAY) ? RD_READY : RD_SETTLE;
        line_addr_nxt[r] = i_alloc_line_addr;
        err_nxt[r] = (i_alloc_err != RESP_OKAY);
        resp_nxt[r] = i_alloc_err;
        zero_nxt[r] = 1'b1;
        bank_nxt[r] = 1'b0;
        replay_nxt[r] = 1'b0;
      end
    end
  end

  // Derive the request flags from the next state
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      lk_req_nxt[r] = valid_nxt[r] && (state_nxt[r] == RD_LOOKUP);
    end
  end

  // Register control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      lk_req_r <= '0;
      replay_r <= '0;
      settle_valid_r <= 1'b0;
      for (int r = 0; r < READ_TRACKERS; r++) state_r[r] <= RD_READY;
    end else begin
      valid_r <= valid_nxt;
      lk_req_r <= lk_req_nxt;
      replay_r <= replay_nxt;
      settle_valid_r <= i_alloc && (i_alloc_err == RESP_OKAY);
      for (int r = 0; r < READ_TRACKERS; r++) state_r[r] <= state_nxt[r];
    end
  end

  // Register entry fields
  always_ff @(posedge i_clk) begin
    settle_tag_r <= o_free_tag;
    settle_line_addr_r <= i_alloc_line_addr;
    err_r <= err_nxt;
    zero_r <= zero_nxt;
    bank_r <= bank_nxt;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      line_addr_r[r] <= line_addr_nxt[r];
      resp_r[r] <= resp_nxt[r];
      fwd_wtag_r[r] <= fwd_wtag_nxt[r];
      reason_r[r] <= reason_nxt[r];
      mshr_r[r] <= mshr_nxt[r];
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < READ_TRACKERS; r++) begin : g_assert
    a_lk_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lk_req_r[r] == (valid_r[r] && (state_r[r] == RD_LOOKUP)))
    else $error("lookup request flag out of step with the state");
  end
  a_lk_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lk_pick_valid_r |-> lk_req_r[lk_pick_tag_r] && lk_pick_grant_r[lk_pick_tag_r])
  else $error("held lookup pick for a read that does not request one");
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
