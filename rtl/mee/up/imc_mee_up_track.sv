// Read and write line trackers

module imc_mee_up_track
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS),
  localparam int unsigned B_POS_W = 7
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_lockdown,

  // Creation and settle
  input logic i_rd_new,
  input logic [SLOT_W-1:0] i_rd_slot,
  input rline_t i_rd_rline,
  input logic i_wr_new,
  input logic [SLOT_W-1:0] i_wr_slot,
  input rline_t i_wr_rline,
  input logic [B_POS_W-1:0] i_wr_bpos,
  input logic i_rd_settle,
  input logic [SLOT_W-1:0] i_rd_settle_slot,
  input logic [1:0] i_rd_settle_class,
  input logic i_rd_pred_valid,
  input logic [SLOT_W-1:0] i_rd_pred,
  input logic i_rd_src_valid,
  input logic [SLOT_W-1:0] i_rd_src,
  input logic i_wr_settle,
  input logic [SLOT_W-1:0] i_wr_settle_slot,
  input logic [1:0] i_wr_settle_class,
  input logic i_wr_pred_valid,
  input logic [SLOT_W-1:0] i_wr_pred,
  input logic i_wr_src_valid,
  input logic [SLOT_W-1:0] i_wr_src,

  // Write data in place
  input logic i_wdata_valid,
  input logic [SLOT_W-1:0] i_wdata_slot,
  input logic i_wdata_full,

  // Grants
  input logic [OPS-1:0] i_ctr_take,
  input logic i_tag_take,
  input logic [SLOT_W-1:0] i_tag_slot,
  input logic i_dnr_take,
  input logic [SLOT_W-1:0] i_dnr_slot,
  input logic i_aes_take,
  input logic [SLOT_W-1:0] i_aes_slot,
  input logic i_move_take,
  input logic [SLOT_W-1:0] i_move_slot,
  input logic i_dnw_take,
  input logic [SLOT_W-1:0] i_dnw_slot,
  input logic i_rk_take,
  input logic [SLOT_W-1:0] i_rk_slot,

  // Counter request accepted from the output register
  input logic i_ctr_acc,
  input logic [SLOT_W-1:0] i_ctr_acc_slot,

  // Requests offered and not yet taken, at the grant slots
  input logic i_dnr_wait,
  input logic i_rk_wait,

  // Answers
  input logic i_ctr_rsp_valid,
  input logic [SLOT_W-1:0] i_ctr_rsp_slot,
  input ctr_status_e i_ctr_rsp_status,
  input logic i_ctr_rsp_zero,
  input logic i_tag_rsp_valid,
  input logic [SLOT_W-1:0] i_tag_rsp_slot,
  input logic i_tag_rsp_fail,
  input logic i_aes_rsp_valid,
  input logic [SLOT_W-1:0] i_aes_rsp_slot,
  input logic i_event_valid,
  input logic [SLOT_W-1:0] i_event_slot,
  input logic [2:0] i_event,
  input logic i_event_move,
  input logic i_dnw_acc,
  input logic [SLOT_W-1:0] i_dnw_acc_slot,
  input logic i_dnw_drop,
  input logic i_sig_valid,
  input logic [SLOT_W-1:0] i_sig_slot,
  input logic i_tw_take,
  input logic [SLOT_W-1:0] i_tw_slot,
  input logic i_b_valid,
  input logic [SLOT_W-1:0] i_b_slot,
  input logic i_b_error,
  input logic i_rd_answer,
  input logic [SLOT_W-1:0] i_rd_answer_slot,
  input logic i_wr_answer,
  input logic [SLOT_W-1:0] i_wr_answer_slot,

  // Re-encryption
  input rekey_lock_t [REKEY_SLOTS-1:0] i_rekey_lock,
  input logic i_rekey_done_valid,
  input rekey_done_t i_rekey_done,

  // State for the pickers and the data path
  output logic [OPS-1:0] o_live,
  output logic [OPS-1:0] o_free,
  output logic [OPS-1:0] o_bypass,
  output logic [OPS-1:0] o_slverr,
  output logic [OPS-1:0] o_decerr,
  output rline_t o_rline[OPS],
  output logic [SLOT_W-1:0] o_src[OPS],
  output logic [OPS-1:0] o_need_ctr,
  output logic [OPS-1:0] o_ctr_start,
  output logic [OPS-1:0] o_ctr_inc,
  output logic [OPS-1:0] o_need_tag,
  output logic [OPS-1:0] o_need_dnr,
  output logic [OPS-1:0] o_need_aes,
  output logic [OPS-1:0] o_need_move,
  output logic [1:0] o_move_kind[OPS],
  output logic [OPS-1:0] o_move_rdata,
  output logic [1:0] o_early_mode[OPS],
  output logic [WRITE_TRACKERS-1:0] o_need_dnw,
  output logic [OPS-1:0] o_need_rk,
  output logic [OPS-1:0] o_done,
  output logic [OPS-1:0] o_encrypting,
  output logic [WRITE_TRACKERS-1:0] o_retire,
  output logic [B_POS_W-1:0] o_bpos[WRITE_TRACKERS],
  output logic [OPS-1:0] o_fail,
  output logic [OPS-1:0] o_error,
  output logic [OPS-1:0] o_zero,
  output logic [OPS-1:0] o_busy,
  output logic [OPS-1:0] o_work,
  output logic [OPS-1:0] o_ctr_passed
);

  // Phases of a line operation
  localparam logic [2:0] PH_DATA = 3'd0;
  localparam logic [2:0] PH_ORDER = 3'd1;
  localparam logic [2:0] PH_READ = 3'd2;
  localparam logic [2:0] PH_FWD = 3'd3;
  localparam logic [2:0] PH_INC = 3'd4;
  localparam logic [2:0] PH_ENC = 3'd5;
  localparam logic [2:0] PH_END = 3'd6;

  // Data path events
  localparam logic [2:0] EV_OK = 3'd0;
  localparam logic [2:0] EV_BAD = 3'd1;
  localparam logic [2:0] EV_ERROR = 3'd2;
  localparam logic [2:0] EV_STORED = 3'd3;

  // Region classes
  localparam logic [1:0] CLASS_PROT = 2'd0;
  localparam logic [1:0] CLASS_BYPASS = 2'd1;
  localparam logic [1:0] CLASS_SLVERR = 2'd2;
  localparam logic [1:0] CLASS_DECERR = 2'd3;

  // Moves and early modes
  localparam logic [1:0] MOVE_LATE = 2'd0;
  localparam logic [1:0] MOVE_ZERO = 2'd1;
  localparam logic [1:0] MOVE_FWD = 2'd2;
  localparam logic [1:0] MODE_DROP = 2'd0;
  localparam logic [1:0] MODE_PLAIN = 2'd1;
  localparam logic [1:0] MODE_CHECK = 2'd2;
  localparam logic [1:0] MODE_STORE = 2'd3;

  // Chains: every operation up to this one of its line has passed the step
  logic [OPS-1:0] chain_ctr_r;
  logic [OPS-1:0] chain_data_r;
  logic [OPS-1:0] chain_issue_r;
  logic [OPS-1:0] chain_end_r;
  logic [OPS-1:0] own_ctr;
  logic [OPS-1:0] own_data;
  logic [OPS-1:0] own_issue;
  logic [OPS-1:0] own_end;
  logic [OPS-1:0] settled;
  logic [OPS-1:0] pred_valid;
  logic [SLOT_W-1:0] pred[OPS];
  logic [OPS-1:0] merged;
  logic [OPS-1:0] live;
  logic [OPS-1:0] fail;
  logic [OPS-1:0] free;

  // Vectors padded to a power of two for indexing by slot
  localparam int unsigned SLOTS = 1 << SLOT_W;
  logic [SLOTS-1:0] chain_ctr_pad;
  logic [SLOTS-1:0] chain_data_pad;
  logic [SLOTS-1:0] chain_issue_pad;
  logic [SLOTS-1:0] chain_end_pad;
  logic [SLOTS-1:0] free_pad;
  logic [SLOTS-1:0] fail_pad;
  logic [SLOTS-1:0] merged_pad;

`ifndef SYNTHESIS
  // Writes that may be forwarded from, by the checks
  logic [  OPS-1:0] fwd_ok;
  logic [SLOTS-1:0] fwd_ok_pad;

  assign fwd_ok_pad = SLOTS'(fwd_ok);
`endif

  assign chain_ctr_pad = SLOTS'(chain_ctr_r);
  assign chain_data_pad = SLOTS'(chain_data_r);
  assign chain_issue_pad = SLOTS'(chain_issue_r);
  assign chain_end_pad = SLOTS'(chain_end_r);
  assign free_pad = SLOTS'(free);
  assign fail_pad = SLOTS'(fail);
  assign merged_pad = SLOTS'(merged);

  // The done names its page; the slot that sent it does not matter here
  logic unused_done_slot;
  assign unused_done_slot = i_rekey_done.slot;

  assign o_live = live;
  assign o_free = free;
  assign o_fail = fail;

  for (genvar j = 0; j < OPS; j++) begin : g_op
    localparam bit IS_WRITE = (j >= READ_TRACKERS);

    logic live_r;
    logic bypass_r;
    logic settled_r;
    logic [2:0] phase_r;
    logic pred_valid_r;
    logic [SLOT_W-1:0] pred_r;
    logic src_valid_r;
    logic [SLOT_W-1:0] src_r;
    rline_t rline_r;
    logic lookup_done_r;
    logic tag_done_r;
    logic ctr_miss_r;
    logic ctr_known_r;
    logic ctr_zero_r;
    logic tag_have_r;
    logic dnr_done_r;
    logic stored_r;
    logic aes_done_r;
    logic aes_have_r;
    logic move_out_r;
    logic inc_done_r;
    logic overflow_r;
    logic rk_sent_r;
    logic dnw_pick_r;
    logic dnw_acc_r;
    logic dnw_drop_r;
    logic sig_r;
    logic tag_written_r;
    logic b_have_r;
    logic b_error_r;
    logic fail_r;
    logic answered_r;
    logic accessed_r;
    logic zero_r;
    logic out_ctr_r;
    logic out_tag_r;
    logic out_aes_r;
    logic out_dnr_r;
    logic lookup_acc_r;
    logic wait_dnr_r;
    logic wait_rk_r;
    logic ctr_inc;

    logic new_op;
    logic [1:0] settle_class;
    logic [1:0] class_r;
    logic data_in_r;
    rline_t new_rline;
    logic settle;
    logic settle_pred_valid;
    logic [SLOT_W-1:0] settle_pred;
    logic settle_src_valid;
    logic [SLOT_W-1:0] settle_src;
    logic start_now;
    logic pred_ctr;
    logic pred_data;
    logic pred_issue;
    logic pred_end;
    logic held;
    logic outstanding;
    logic take_ctr;
    logic take_tag;
    logic take_dnr;
    logic take_aes;
    logic take_move;
    logic take_dnw;
    logic take_rk;
    logic ctr_rsp;
    logic event_hit;
    logic finished;
    logic src_lost;

    // Creation inputs of this tracker
    if (IS_WRITE) begin : g_new_wr
      assign new_op = i_wr_new && (i_wr_slot == SLOT_W'(j));
      assign settle_class = i_wr_settle_class;
      assign new_rline = i_wr_rline;
      assign settle = i_wr_settle && (i_wr_settle_slot == SLOT_W'(j));
      assign settle_pred_valid = i_wr_pred_valid;
      assign settle_pred = i_wr_pred;
      assign settle_src_valid = i_wr_src_valid;
      assign settle_src = i_wr_src;
    end else begin : g_new_rd
      assign new_op = i_rd_new && (i_rd_slot == SLOT_W'(j));
      assign settle_class = i_rd_settle_class;
      assign new_rline = i_rd_rline;
      assign settle = i_rd_settle && (i_rd_settle_slot == SLOT_W'(j));
      assign settle_pred_valid = i_rd_pred_valid;
      assign settle_pred = i_rd_pred;
      assign settle_src_valid = i_rd_src_valid;
      assign settle_src = i_rd_src;
    end

    // Order inputs from the predecessor and the forwarding source
    // Take the predecessor's chains through a register, off the request paths. A new
    // operation with a predecessor starts from all clear.
    always_ff @(posedge i_clk) begin
      if (settle) begin
        pred_ctr   <= !settle_pred_valid;
        pred_data  <= !settle_pred_valid;
        pred_issue <= !settle_pred_valid;
        pred_end   <= !settle_pred_valid;
      end else begin
        pred_ctr   <= !pred_valid_r || chain_ctr_pad[pred_r];
        pred_data  <= !pred_valid_r || chain_data_pad[pred_r];
        pred_issue <= !pred_valid_r || chain_issue_pad[pred_r];
        pred_end   <= !pred_valid_r || chain_end_pad[pred_r];
      end
    end
    assign src_lost = src_valid_r && (free_pad[src_r] || fail_pad[src_r]);

    // Hold a page under re-encryption before its counter request. The compare uses the
    // stored line, which is valid from the settle cycle, to keep the address channel off it.
    always_comb begin
      held = 1'b0;
      for (int s = 0; s < REKEY_SLOTS; s++) begin
        if (i_rekey_lock[s].valid && (i_rekey_lock[s].page == rline_r[RLINE_W-1:LINE_W])) begin
          held = 1'b1;
        end
      end
    end

    // A read with no older operation of its line starts in its settle cycle
    assign start_now = !IS_WRITE && settle && !settle_pred_valid
                       && ((settle_class == CLASS_BYPASS)
                           || ((settle_class == CLASS_PROT) && !settle_src_valid));

    assign take_ctr = i_ctr_take[j];
    assign take_tag = i_tag_take && (i_tag_slot == SLOT_W'(j));
    assign take_dnr = i_dnr_take && (i_dnr_slot == SLOT_W'(j));
    assign take_aes = i_aes_take && (i_aes_slot == SLOT_W'(j));
    assign take_move = i_move_take && (i_move_slot == SLOT_W'(j));
    assign take_dnw = i_dnw_take && (i_dnw_slot == SLOT_W'(j));
    assign take_rk = i_rk_take && (i_rk_slot == SLOT_W'(j));
    assign ctr_rsp = i_ctr_rsp_valid && (i_ctr_rsp_slot == SLOT_W'(j));
    assign event_hit = i_event_valid && (i_event_slot == SLOT_W'(j));

    // Keep a request that was offered on its channel until it is taken, even when the
    // operation no longer needs it; its answer is then taken and ignored. Counter and tag
    // requests leave through output registers and need no such hold.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || new_op) begin
        wait_dnr_r <= 1'b0;
        wait_rk_r  <= 1'b0;
      end else begin
        wait_dnr_r <= i_dnr_wait && (i_dnr_slot == SLOT_W'(j));
        wait_rk_r  <= i_rk_wait && (i_rk_slot == SLOT_W'(j));
      end
    end

    // Requests. The lookup of a read that may start in its settle cycle is offered apart,
    // without the late test for an older operation of its line.
    assign o_need_ctr[j] = live_r && !held && (
        (phase_r == PH_READ && !bypass_r && !lookup_done_r)
        || (phase_r == PH_INC && settled_r && !inc_done_r && !out_ctr_r && !overflow_r
            && pred_ctr));
    assign o_ctr_start[j] = !IS_WRITE && live_r && !held && settle && (settle_class == CLASS_PROT);
    assign ctr_inc = IS_WRITE && (phase_r == PH_INC);
    assign o_ctr_inc[j] = ctr_inc;
    // The tag read follows the counter lookup, so that both see the same side of a
    // re-encryption of the page
    logic need_tag_r;
    logic need_aes_r;
    logic need_rk_r;

    // Requests off the latency path are kept in registers and masked by their own flags,
    // so a grant is never repeated
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || new_op || free[j]) begin
        need_tag_r <= 1'b0;
        need_aes_r <= 1'b0;
        need_rk_r  <= 1'b0;
      end else begin
        need_tag_r <= live_r && !bypass_r && !tag_done_r && !take_tag && (phase_r == PH_READ)
                      && lookup_acc_r;
        need_aes_r <= live_r && !bypass_r && !aes_done_r && !take_aes
                      && (((phase_r == PH_READ) && ctr_known_r && !ctr_zero_r)
                          || (phase_r == PH_ENC));
        need_rk_r <= IS_WRITE && live_r && overflow_r && !rk_sent_r && !take_rk;
      end
    end

    assign o_need_tag[j] = need_tag_r && !tag_done_r;
    assign o_need_dnr[j] = wait_dnr_r || (live_r && (phase_r == PH_READ) && !dnr_done_r
                           && (bypass_r || ctr_miss_r || (ctr_known_r && !ctr_zero_r)));
    assign o_need_aes[j] = need_aes_r && !aes_done_r;
    // Moves are requested from a register, a cycle after their conditions hold
    logic need_move_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        need_move_r <= 1'b0;
      end else begin
        need_move_r <= live_r && !new_op && !free[j] && !take_move && !move_out_r && (
            ((phase_r == PH_READ) && stored_r && aes_have_r && tag_have_r && ctr_known_r
             && !ctr_zero_r)
            || ((phase_r == PH_READ) && IS_WRITE && ctr_known_r && ctr_zero_r)
            || ((phase_r == PH_FWD) && src_valid_r && !src_lost && merged_pad[src_r]));
      end
    end

    // A failure can land after the move request was registered. Drop the request then,
    // because a forwarding read that has failed would run a late check on a line it never
    // stored and report a tag mismatch.
    assign o_need_move[j] = need_move_r && live_r && !move_out_r && !fail_r;
    assign o_move_rdata[j] = !IS_WRITE && (phase_r != PH_FWD);
    assign o_move_kind[j] = (phase_r == PH_FWD) ? MOVE_FWD
                            : ((ctr_known_r && ctr_zero_r) ? MOVE_ZERO : MOVE_LATE);
    // A finished write hands its answer to the B table
    if (IS_WRITE) begin : g_retire
      logic [B_POS_W-1:0] bpos_r;

      always_ff @(posedge i_clk) begin
        if (new_op) bpos_r <= i_wr_bpos;
      end

      assign o_retire[j-READ_TRACKERS] = live_r && (phase_r == PH_END) && data_in_r && !answered_r;
      assign o_bpos[j-READ_TRACKERS]   = bpos_r;
    end

    if (IS_WRITE) begin : g_need_dnw
      logic need_dnw_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || new_op || free[j]) begin
          need_dnw_r <= 1'b0;
        end else begin
          need_dnw_r <= live_r && (phase_r == PH_ENC) && !dnw_pick_r && !take_dnw
                        && (bypass_r || aes_have_r) && !out_tag_r && !out_dnr_r && pred_issue
                        && pred_data;
        end
      end

      assign o_need_dnw[j-READ_TRACKERS] = need_dnw_r && !dnw_pick_r && (phase_r == PH_ENC);
    end
    assign o_need_rk[j] = wait_rk_r || (need_rk_r && overflow_r && !rk_sent_r);

    // Mode of a downstream answer, decided where its RAM reads start
    always_comb begin
      if (fail_r || phase_r != PH_READ || (ctr_known_r && ctr_zero_r)) begin
        o_early_mode[j] = MODE_DROP;
      end else if (bypass_r) begin
        o_early_mode[j] = MODE_PLAIN;
      end else if (aes_have_r && tag_have_r && ctr_known_r) begin
        o_early_mode[j] = MODE_CHECK;
      end else begin
        o_early_mode[j] = MODE_STORE;
      end
    end

    assign o_bypass[j] = bypass_r;
    assign o_rline[j] = rline_r;
    assign o_src[j] = src_r;
    assign o_done[j] = live_r && (phase_r == PH_END) && (!IS_WRITE || data_in_r);
    assign o_slverr[j] = live_r && (class_r == CLASS_SLVERR);
    assign o_decerr[j] = live_r && (class_r == CLASS_DECERR);
    assign o_zero[j] = zero_r;
    assign o_encrypting[j] = IS_WRITE && (phase_r == PH_ENC);
    assign o_error[j] = live_r && (fail_r || b_error_r);
    assign live[j] = live_r;
    assign fail[j] = live_r && fail_r;
    assign settled[j] = settled_r;
    assign pred_valid[j] = pred_valid_r;
    assign pred[j] = pred_r;
    // Forward only from a protected write whose increment is done. A write refused at split
    // also ends in PH_END without a failure, and a write refused by re-encryption stays short
    // of PH_ENC.
    assign merged[j] = IS_WRITE && live_r && (class_r == CLASS_PROT) && !fail_r
                       && ((phase_r == PH_ENC) || (phase_r == PH_END));

    // Own steps for the chains
    assign own_ctr[j] = (phase_r == PH_END)
                        || (IS_WRITE ? (phase_r == PH_ENC)
                                     : ((phase_r == PH_READ) && (lookup_done_r || bypass_r)));
    assign own_data[j] = !out_dnr_r && !out_tag_r
                         && ((phase_r == PH_END)
                             || (IS_WRITE && ((phase_r == PH_INC) || (phase_r == PH_ENC))));
    assign own_issue[j] = !IS_WRITE || (phase_r == PH_END) || ((phase_r == PH_ENC) && dnw_pick_r);
    assign own_end[j] = !IS_WRITE || (phase_r == PH_END);

    // Past the counter request and still lacking data, tag answer, B or tag write. A write
    // waiting on an overflow has no counter request out and does not count.
    assign o_busy[j] = live_r && !bypass_r && (wait_dnr_r
        || ((phase_r == PH_READ) && lookup_done_r) || ((phase_r == PH_INC) && inc_done_r)
        || (phase_r == PH_ENC)
        || ((phase_r == PH_END) && (out_dnr_r || out_tag_r || (dnw_acc_r && !b_have_r)
                                    || (sig_r && !tag_written_r))));
    assign o_ctr_passed[j] = live_r && accessed_r;

    // Wait for every answer before the tracker is reused. A line write that was picked
    // before a lockdown is still accepted when it was already offered, so it is owed until
    // it is accepted or dropped.
    assign outstanding = out_ctr_r || out_tag_r || out_aes_r || out_dnr_r || move_out_r
                         || wait_dnr_r || wait_rk_r || (dnw_pick_r && !dnw_acc_r && !dnw_drop_r)
                         || (dnw_acc_r && !b_have_r) || (sig_r && !tag_written_r);
    assign finished = live_r && (phase_r == PH_END) && answered_r && !outstanding
                      && (!IS_WRITE || data_in_r);
    assign free[j] = finished && chain_ctr_r[j] && chain_data_r[j] && chain_issue_r[j]
                     && chain_end_r[j];

    // Work left for the caches, the AES engine, DRAM or re-encryption. A line that gets an
    // error at split has none, and its class comes from the settle input in its first cycle.
    // Nor has an operation that only waits for its answer to leave, or for its W beats after
    // a failure. The request flags lag the phase by a cycle, so they are checked too.
    logic error_op;
    logic resting;

    assign error_op = settled_r ? class_r[1] : (settle && settle_class[1]);
    assign resting = (phase_r == PH_END) && !outstanding && !need_tag_r && !need_aes_r
                     && !need_move_r && !(IS_WRITE && overflow_r && !rk_sent_r);
    assign o_work[j] = live_r && !error_op && !resting;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r <= 1'b0;
        settled_r <= 1'b0;
        pred_valid_r <= 1'b0;
        src_valid_r <= 1'b0;
        phase_r <= PH_END;
        fail_r <= 1'b0;
        answered_r <= 1'b0;
        accessed_r <= 1'b0;
        out_ctr_r <= 1'b0;
        out_tag_r <= 1'b0;
        out_aes_r <= 1'b0;
        out_dnr_r <= 1'b0;
        move_out_r <= 1'b0;
        dnw_pick_r <= 1'b0;
        dnw_acc_r <= 1'b0;
        dnw_drop_r <= 1'b0;
        sig_r <= 1'b0;
        tag_written_r <= 1'b0;
        b_have_r <= 1'b0;
        data_in_r <= 1'b0;
      end else if (new_op) begin
        live_r <= 1'b1;
        bypass_r <= 1'b0;
        class_r <= CLASS_PROT;
        data_in_r <= 1'b0;
        rline_r <= new_rline;
        settled_r <= 1'b0;
        pred_valid_r <= 1'b0;
        src_valid_r <= 1'b0;
        phase_r <= IS_WRITE ? PH_DATA : PH_ORDER;
        lookup_done_r <= 1'b0;
        lookup_acc_r <= 1'b0;
        tag_done_r <= 1'b0;
        ctr_miss_r <= 1'b0;
        ctr_known_r <= 1'b0;
        ctr_zero_r <= 1'b0;
        tag_have_r <= 1'b0;
        dnr_done_r <= 1'b0;
        stored_r <= 1'b0;
        aes_done_r <= 1'b0;
        aes_have_r <= 1'b0;
        move_out_r <= 1'b0;
        inc_done_r <= 1'b0;
        overflow_r <= 1'b0;
        rk_sent_r <= 1'b0;
        dnw_pick_r <= 1'b0;
        dnw_acc_r <= 1'b0;
        dnw_drop_r <= 1'b0;
        sig_r <= 1'b0;
        tag_written_r <= 1'b0;
        b_have_r <= 1'b0;
        b_error_r <= 1'b0;
        fail_r <= 1'b0;
        answered_r <= 1'b0;
        accessed_r <= 1'b0;
        zero_r <= 1'b0;
        out_ctr_r <= 1'b0;
        out_tag_r <= 1'b0;
        out_aes_r <= 1'b0;
        out_dnr_r <= 1'b0;
      end else if (live_r) begin

        // Settle behind the line's tail, with the region class of the line. A read that
        // gets an error is answered at once, a write once its W beats are in.
        if (settle) begin
          settled_r <= 1'b1;
          class_r <= settle_class;
          bypass_r <= (settle_class == CLASS_BYPASS);
          pred_valid_r <= settle_pred_valid;
          pred_r <= settle_pred;
          src_valid_r <= settle_src_valid && (settle_class == CLASS_PROT);
          src_r <= settle_src;
          if (start_now) phase_r <= PH_READ;
          if (!IS_WRITE && (settle_class[1] == 1'b1)) phase_r <= PH_END;
        end
        if (pred_valid_r && free_pad[pred_r]) pred_valid_r <= 1'b0;
        if (src_lost && !move_out_r && !take_move) src_valid_r <= 1'b0;

        // Write data in place
        if (i_wdata_valid && (i_wdata_slot == SLOT_W'(j))) data_in_r <= 1'b1;
        if (i_wdata_valid && (i_wdata_slot == SLOT_W'(j)) && (phase_r == PH_DATA)) begin
          if (class_r[1]) phase_r <= PH_END;
          else if (bypass_r) phase_r <= PH_ENC;
          else if (i_wdata_full) phase_r <= PH_INC;
          else phase_r <= PH_ORDER;
        end

        // Choose between forwarding and reading the line
        if ((phase_r == PH_ORDER) && settled_r) begin
          if (src_valid_r && !src_lost) phase_r <= PH_FWD;
          else if (pred_ctr && pred_end) phase_r <= PH_READ;
        end
        if ((phase_r == PH_FWD) && src_lost && !move_out_r && !take_move) phase_r <= PH_ORDER;

        // Counter and tag requests; a counter grant is applied last, below
        if (i_ctr_acc && (i_ctr_acc_slot == SLOT_W'(j)) && lookup_done_r) lookup_acc_r <= 1'b1;
        if (take_tag) begin
          out_tag_r  <= 1'b1;
          tag_done_r <= 1'b1;
        end
        if (ctr_rsp) begin
          if (i_ctr_rsp_status == CTR_MISS) begin
            ctr_miss_r <= 1'b1;
          end else begin
            out_ctr_r <= 1'b0;
          end
          // An answer to the increment, told apart from a lookup's answer by its flag
          if (inc_done_r) begin
            inc_done_r <= 1'b0;
            if ((i_ctr_rsp_status == CTR_OK) && !fail_r) begin
              phase_r <= PH_ENC;
              accessed_r <= 1'b1;
              aes_done_r <= 1'b0;
              aes_have_r <= 1'b0;
            end else if ((i_ctr_rsp_status == CTR_OVERFLOW) && !fail_r) begin
              overflow_r <= 1'b1;
              rk_sent_r  <= 1'b0;
            end
          end else if (i_ctr_rsp_status == CTR_OK) begin
            ctr_known_r <= 1'b1;
            ctr_zero_r  <= i_ctr_rsp_zero;
          end
        end
        if (i_tag_rsp_valid && (i_tag_rsp_slot == SLOT_W'(j))) begin
          out_tag_r  <= 1'b0;
          tag_have_r <= 1'b1;
        end

        // Downstream read and keystream
        if (take_dnr) begin
          dnr_done_r <= 1'b1;
          out_dnr_r  <= 1'b1;
        end
        if (take_aes) begin
          aes_done_r <= 1'b1;
          out_aes_r  <= 1'b1;
        end
        if (i_aes_rsp_valid && (i_aes_rsp_slot == SLOT_W'(j))) begin
          out_aes_r  <= 1'b0;
          aes_have_r <= 1'b1;
        end
        if (take_move) move_out_r <= 1'b1;

        // Results of the data path
        if (event_hit) begin
          if (i_event_move) move_out_r <= 1'b0;
          else out_dnr_r <= 1'b0;
          if (i_event == EV_STORED) stored_r <= 1'b1;
          if ((i_event == EV_OK) && ((phase_r == PH_READ) || (phase_r == PH_FWD)) && !fail_r) begin
            phase_r <= IS_WRITE ? PH_INC : PH_END;
          end
        end

        // A read of a never-written line answers zeros
        if (!IS_WRITE && (phase_r == PH_READ) && ctr_known_r && ctr_zero_r) begin
          phase_r <= PH_END;
          zero_r  <= 1'b1;
        end

        // Re-encryption on overflow
        if (take_rk) rk_sent_r <= 1'b1;
        if (i_rekey_done_valid && overflow_r
            && (i_rekey_done.page == rline_r[RLINE_W-1:LINE_W])) begin
          overflow_r <= 1'b0;
        end

        // Downstream write and its answers
        if (take_dnw) dnw_pick_r <= 1'b1;
        if (i_dnw_acc && (i_dnw_acc_slot == SLOT_W'(j))) dnw_acc_r <= 1'b1;
        if (i_dnw_drop && (i_dnw_acc_slot == SLOT_W'(j))) dnw_drop_r <= 1'b1;
        if (i_sig_valid && (i_sig_slot == SLOT_W'(j))) sig_r <= 1'b1;
        if (i_tw_take && (i_tw_slot == SLOT_W'(j))) tag_written_r <= 1'b1;
        if (i_b_valid && (i_b_slot == SLOT_W'(j))) begin
          b_have_r  <= 1'b1;
          b_error_r <= i_b_error;
        end
        if ((phase_r == PH_ENC) && b_have_r && (bypass_r || b_error_r || tag_written_r)) begin
          phase_r <= PH_END;
        end

        // Failures end the operation; answers still owed are taken later
        if ((ctr_rsp && ((i_ctr_rsp_status == CTR_FAIL_TAG)
                         || (i_ctr_rsp_status == CTR_FAIL_READ)))
            || (i_tag_rsp_valid && (i_tag_rsp_slot == SLOT_W'(j)) && i_tag_rsp_fail)
            || (event_hit && ((i_event == EV_BAD) || (i_event == EV_ERROR)))
            || (i_rekey_done_valid && overflow_r && !i_rekey_done.ok
                && (i_rekey_done.page == rline_r[RLINE_W-1:LINE_W]))
            || (i_lockdown && !answered_r)) begin
          fail_r  <= 1'b1;
          phase_r <= PH_END;
        end

        // Take a counter grant last, because it comes late. An answer in the same cycle
        // belongs to an earlier request and keeps its own effect.
        if (take_ctr) begin
          if (!(ctr_rsp && (i_ctr_rsp_status != CTR_MISS))) out_ctr_r <= 1'b1;
          if (ctr_inc) begin
            if (!(ctr_rsp && inc_done_r)) inc_done_r <= 1'b1;
          end else begin
            lookup_done_r <= 1'b1;
            accessed_r <= 1'b1;
          end
        end

        if ((i_rd_answer && !IS_WRITE && (i_rd_answer_slot == SLOT_W'(j)))
            || (i_wr_answer && IS_WRITE && (i_wr_answer_slot == SLOT_W'(j)))) begin
          answered_r <= 1'b1;
        end
        if (free[j]) begin
          live_r <= 1'b0;
          settled_r <= 1'b0;
          pred_valid_r <= 1'b0;
          src_valid_r <= 1'b0;
        end
      end
    end

`ifndef SYNTHESIS
    a_ctr_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_ctr |-> (start_now || (settled_r && pred_ctr) || (phase_r == PH_READ && pred_ctr)))
    else $error("counter access ahead of an older operation of the line");
    a_dnw_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_dnw |-> settled_r && pred_issue && pred_data)
    else $error("line write ahead of an older operation of the line");
    a_free_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free[j] |-> answered_r && !outstanding)
    else $error("tracker freed with an answer owed");
    a_event_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ctr_rsp || event_hit || (i_b_valid && i_b_slot == SLOT_W'(j))) |-> live_r)
    else $error("answer for a free tracker");
    a_one_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_b_valid && i_b_slot == SLOT_W'(j)) |-> dnw_acc_r && !b_have_r)
    else $error("downstream B without an outstanding write");
    a_settle_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r && !settled_r |-> settle)
    else $error("operation live for a cycle without its region class");
    a_rest_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && !error_op && resting |=> !live_r || resting)
    else $error("operation took up work again after it had none left");
    a_dnw_picked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dnw_acc || i_dnw_drop) && (i_dnw_acc_slot == SLOT_W'(j))
      |-> live_r && dnw_pick_r && !dnw_acc_r && !dnw_drop_r)
    else $error("line write accepted or dropped without one picked");
    a_move_unfailed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take_move |-> live_r && !fail_r)
    else $error("line move for a failed operation");

    // Record a successful increment apart from the phases, for the forwarding check
    logic inc_ok_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || new_op) begin
        inc_ok_r <= 1'b0;
      end else if (ctr_rsp && inc_done_r && (i_ctr_rsp_status == CTR_OK) && !fail_r) begin
        inc_ok_r <= 1'b1;
      end
    end

    assign fwd_ok[j] = IS_WRITE && live_r && (class_r == CLASS_PROT) && inc_ok_r && !fail_r;

    a_fwd_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_move && (phase_r == PH_FWD) |-> src_valid_r && fwd_ok_pad[src_r])
    else $error("forwarding from a write that is not protected or has no successful increment");
`endif
  end

  // Chains advance one link a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_ctr_r   <= '0;
      chain_data_r  <= '0;
      chain_issue_r <= '0;
      chain_end_r   <= '0;
    end else begin
      for (int j = 0; j < OPS; j++) begin
        logic link;
        link = live[j] && settled[j];
        chain_ctr_r[j]   <= link && own_ctr[j] && (!pred_valid[j] || chain_ctr_pad[pred[j]]);
        chain_data_r[j]  <= link && own_data[j] && (!pred_valid[j] || chain_data_pad[pred[j]]);
        chain_issue_r[j] <= link && own_issue[j] && (!pred_valid[j] || chain_issue_pad[pred[j]]);
        chain_end_r[j]   <= link && own_end[j] && (!pred_valid[j] || chain_end_pad[pred[j]]);
      end
    end
  end

`ifndef SYNTHESIS
  // Same-line order: an operation past its counter access has every older one of its
  // line past it too, so counter accesses of one line follow creation order
  for (genvar j = 0; j < OPS; j++) begin : g_order_check
    a_line_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live[j] && pred_valid[j] && o_ctr_passed[j]
      |-> o_ctr_passed[pred[j]] || o_done[pred[j]])
    else $error("operation past its counter access ahead of an older one of its line");
    a_pred_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live[j] && pred_valid[j] |-> live[pred[j]])
    else $error("predecessor freed ahead of its successor");
  end
`endif

endmodule
