// Metadata cache answers, events and reports

module imc_meta_answer
  import imc_pkg::*;
  import imc_meta_pkg::*;
#(
  localparam int unsigned ACCESS_W = 16,
  localparam int unsigned MSHR_W   = 3
) (
  input logic i_clk,
  input logic i_rst_n,

  // Lookup in stage 1
  input logic i_l1_fire,
  input lookup_src_e i_l1_src,
  input logic i_l1_hit,
  input logic i_l1_locked,
  input logic i_l1_held,
  input logic [1:0] i_l1_kind,
  input tag_t i_l1_tag,
  input page_t i_l1_page,
  input logic [3:0] i_l1_code,
  input field_t i_l1_field,
  input logic i_l1_packed,
  input logic [ACCESS_W-1:0] i_l1_access,
  input logic i_served,
  input logic i_rd_zero,
  input logic i_rd_error,
  input logic i_rd_bad_code,
  input place_e i_place,
  input logic i_place_write,
  input logic [1:0] i_place_gran,
  input logic [15:0] i_hot_threshold,

  // Miss of the lookup
  input logic i_mshr_hit,
  input logic [MSHR_W-1:0] i_mshr_hit_idx,
  input logic i_mshr_free_found,
  input logic [MSHR_W-1:0] i_mshr_free_idx,
  input logic i_victim_found,
  input logic i_alloc,
  input logic i_alloc_fail,
  input logic i_victim_valid,
  input page_t i_victim_page,
  input header_t i_victim_hdr,
  input logic [ACCESS_W-1:0] i_victim_access,

  // Field commits
  input logic i_commit,
  input logic [WTAG_W-1:0] i_commit_wtag,
  input logic i_commit_error,
  input logic i_commit_last,
  input page_t i_commit_page,
  input line_t i_commit_line,

  // Fills and write-backs
  input logic i_install,
  input logic i_inst_error,
  input logic i_inst_fail,
  input logic [MSHR_W-1:0] i_inst_mshr,
  input addr_t i_inst_addr,
  input logic i_mshr_freed,
  input logic i_way_lift,
  input logic i_wb_err_valid,
  input addr_t i_wb_err_addr,
  input logic i_wb_done,

  // Locks
  input logic   i_unlock_done,
  input logic   i_unlock_write,
  input page_t  i_unlock_page,
  input logic   i_lock_grant,
  input logic   i_lock_grant_slot,
  input entry_t i_lock_grant_entry,
  input logic   i_lock_refuse,
  input logic   i_lock_refuse_slot,
  input page_t  i_lock_refuse_page,

  // Unpack requests, flush and invalidate
  input logic i_unpack_ready,
  input logic i_chunk_take,
  input logic i_inval_now,
  input logic i_flush_end,

  output logic o_mrsp_valid,
  output meta_rsp_t o_mrsp,
  output logic o_wdone_valid,
  output meta_wdone_t o_wdone,
  output wake_t o_wake,
  output logic o_wake_any,
  output logic o_lock_gnt_valid,
  output logic o_lock_gnt_slot,
  output logic o_lock_gnt_error,
  output entry_t o_lock_gnt_entry,
  output logic o_unpack_valid,
  output page_t o_unpack_page,
  output logic o_evict_valid,
  output page_t o_evict_page,
  output header_t o_evict_header,
  output logic [ACCESS_W-1:0] o_evict_access,
  output logic o_hot_valid,
  output page_t o_hot_page,
  output logic o_inval_done,
  output logic o_flush_done,
  output err_report_t [META_ERR_REPORTS-1:0] o_err,
  output logic o_hit,
  output logic o_miss,
  output logic o_grow
);

  logic unpack_want;
  logic unpack_drop;
  logic unpack_valid_r;
  page_t unpack_page_r;
  logic mrsp_valid_r;
  meta_rsp_t mrsp_r;
  logic wdone_valid_r;
  meta_wdone_t wdone_r;
  wake_t wake_r;
  logic evict_valid_r;
  page_t evict_page_r;
  header_t evict_header_r;
  logic [ACCESS_W-1:0] evict_access_r;
  logic hot_valid_r;
  page_t hot_page_r;
  logic gnt_valid_r;
  logic gnt_slot_r;
  logic gnt_error_r;
  entry_t gnt_entry_r;
  logic hit_r;
  logic miss_r;
  logic grow_r;
  logic inval_done_r;
  logic flush_done_r;
  err_report_t [META_ERR_REPORTS-1:0] err_new;
  logic [META_ERR_REPORTS-1:0] err_valid_r;
  err_report_t [META_ERR_REPORTS-1:0] err_r;

  // Saturating access count
  function automatic logic [ACCESS_W-1:0] count_up(logic [ACCESS_W-1:0] count);
    count_up = (&count) ? count : count + 1'b1;
  endfunction

  // A write to a full page asks for an unpack, one request at a time
  assign unpack_want = i_l1_fire && i_place_write && (i_place == PL_UNPACK)
                       && !(unpack_valid_r && !i_unpack_ready);

  // Drop a request whose page a page operation has just rewritten. The writes parked on it
  // are woken by that unlock and ask again if the page is still full.
  assign unpack_drop = i_unlock_done && i_unlock_write && (unpack_page_r == i_unlock_page);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrsp_valid_r <= 1'b0;
      wdone_valid_r <= 1'b0;
      wake_r.fill <= 1'b0;
      wake_r.fill_error <= 1'b0;
      wake_r.mshr_free <= 1'b0;
      wake_r.way_free <= 1'b0;
      wake_r.unlock <= 1'b0;
      evict_valid_r <= 1'b0;
      hot_valid_r <= 1'b0;
      gnt_valid_r <= 1'b0;
      hit_r <= 1'b0;
      miss_r <= 1'b0;
      grow_r <= 1'b0;
      inval_done_r <= 1'b0;
      flush_done_r <= 1'b0;
      unpack_valid_r <= 1'b0;
    end else begin
      mrsp_valid_r <= i_l1_fire && (i_l1_src != LSRC_LOCK);
      wdone_valid_r <= i_commit;
      wake_r.fill <= i_install;
      wake_r.fill_error <= i_install && i_inst_error;
      wake_r.mshr_free <= i_mshr_freed;
      wake_r.way_free <= i_mshr_freed || i_way_lift || i_unlock_done || (i_commit && i_commit_last)
                         || i_wb_done;
      wake_r.unlock <= i_unlock_done || i_lock_refuse;
      evict_valid_r <= i_alloc && i_victim_valid;
      hot_valid_r <= i_served && i_l1_packed && (count_up(
          i_l1_access
      ) == i_hot_threshold) && (i_l1_access != i_hot_threshold);
      gnt_valid_r <= i_lock_grant || i_lock_refuse;
      hit_r <= i_l1_fire && (i_l1_src != LSRC_LOCK) && i_l1_hit;
      miss_r <= i_l1_fire && (i_l1_src != LSRC_LOCK) && !i_l1_hit;
      grow_r <= i_chunk_take;
      inval_done_r <= i_inval_now;
      flush_done_r <= i_flush_end;
      if ((unpack_valid_r && i_unpack_ready) || unpack_drop) unpack_valid_r <= 1'b0;
      if (unpack_want) unpack_valid_r <= 1'b1;
    end
  end

  // Answer of the lookup in stage 1
  always_ff @(posedge i_clk) begin
    mrsp_r.kind <= i_l1_kind;
    mrsp_r.tag <= i_l1_tag;
    mrsp_r.reason <= '0;
    mrsp_r.mshr <= '0;
    mrsp_r.code <= i_l1_field.code;
    mrsp_r.gran <= i_l1_field.offset[1:0];
    if (!i_l1_hit) begin
      mrsp_r.status <= 3'(MRSP_PARK);
      if (i_mshr_hit) begin
        mrsp_r.reason <= 3'(PARK_MSHR_FILL);
        mrsp_r.mshr   <= i_mshr_hit_idx;
      end else if (!i_mshr_free_found) begin
        mrsp_r.reason <= 3'(PARK_MSHR_FREE);
      end else if (!i_victim_found && !i_alloc_fail) begin
        mrsp_r.reason <= 3'(PARK_WAY_FREE);
      end else begin
        mrsp_r.reason <= 3'(PARK_MSHR_FILL);
        mrsp_r.mshr   <= i_mshr_free_idx;
      end
    end else if (i_l1_held) begin
      // A write to a way reserved for a miss looks up again when the write-back ends
      mrsp_r.status <= 3'(MRSP_PARK);
      mrsp_r.reason <= 3'(PARK_WAY_FREE);
    end else if (i_l1_locked) begin
      mrsp_r.status <= 3'(MRSP_PARK);
      mrsp_r.reason <= 3'(PARK_LOCK);
    end else if (i_l1_src == LSRC_WR) begin
      mrsp_r.code <= i_l1_code;
      mrsp_r.gran <= i_place_gran;
      unique case (i_place)
        PL_ISSUE: mrsp_r.status <= 3'(MRSP_ISSUED);
        PL_REPLAY: begin
          mrsp_r.status <= 3'(MRSP_PARK);
          mrsp_r.reason <= 3'(PARK_REPLAY);
        end
        PL_CHUNK: begin
          mrsp_r.status <= 3'(MRSP_PARK);
          mrsp_r.reason <= 3'(PARK_CHUNK);
        end
        PL_UNPACK: begin
          mrsp_r.status <= 3'(MRSP_PARK);
          mrsp_r.reason <= 3'(PARK_LOCK);
        end
        // A zero-code write finishes at its field commit, as a slot write does downstream
        default:  mrsp_r.status <= 3'(MRSP_ISSUED);
      endcase
    end else if (i_rd_zero) begin
      mrsp_r.status <= 3'(MRSP_ZERO);
    end else if (i_rd_error) begin
      mrsp_r.status <= 3'(MRSP_ERROR);
    end else begin
      mrsp_r.status <= 3'(MRSP_ISSUED);
    end
  end

  // Event contents
  always_ff @(posedge i_clk) begin
    wdone_r <= '{wtag: i_commit_wtag, error: i_commit_error};
    wake_r.fill_mshr <= i_inst_mshr;
    wake_r.unlock_page <= i_lock_refuse ? i_lock_refuse_page : i_unlock_page;
    wake_r.chunk_refill <= 1'b0;
    if (i_alloc) begin
      evict_page_r   <= i_victim_page;
      evict_header_r <= i_victim_hdr;
      evict_access_r <= i_victim_access;
    end
    hot_page_r <= i_l1_page;
    if (i_lock_grant) begin
      gnt_slot_r  <= i_lock_grant_slot;
      gnt_entry_r <= i_lock_grant_entry;
    end else begin
      gnt_slot_r <= i_lock_refuse_slot;
    end
    gnt_error_r <= !i_lock_grant;
    if (unpack_want) unpack_page_r <= i_l1_page;
  end

  assign o_wake_any = wake_r.fill || wake_r.mshr_free || wake_r.way_free || wake_r.unlock;

  // Report errors, each source in its own element, so reports of one cycle never wait
  always_comb begin
    err_new[0] = '{
        valid: i_l1_fire && (i_l1_src == LSRC_LK) && i_l1_hit && !i_l1_locked && i_rd_bad_code,
        kind: ERR_CODE,
        addr: '0
    };
    // A miss that ended for its set's failed write-backs has reported those already
    err_new[1] = '{
        valid: i_install && i_inst_error && !i_inst_fail,
        kind: ERR_FILL,
        addr: i_inst_addr
    };
    err_new[2] = '{
        valid: i_commit && i_commit_error,
        kind: ERR_FG_WRITE,
        addr: addr_t'({i_commit_page, i_commit_line, 6'b0})
    };
    err_new[3] = '{valid: i_wb_err_valid, kind: ERR_WRITEBACK, addr: i_wb_err_addr};
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < META_ERR_REPORTS; source++) begin
      if (!i_rst_n) err_valid_r[source] <= 1'b0;
      else err_valid_r[source] <= err_new[source].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= err_new;
  end

  always_comb begin
    for (int source = 0; source < META_ERR_REPORTS; source++) begin
      o_err[source] = '{
          valid: err_valid_r[source],
          kind: err_r[source].kind,
          addr: err_r[source].addr
      };
    end
  end

  assign o_mrsp_valid = mrsp_valid_r;
  assign o_mrsp = mrsp_r;
  assign o_wdone_valid = wdone_valid_r;
  assign o_wdone = wdone_r;
  assign o_wake = wake_r;
  assign o_lock_gnt_valid = gnt_valid_r;
  assign o_lock_gnt_slot = gnt_slot_r;
  assign o_lock_gnt_error = gnt_error_r;
  assign o_lock_gnt_entry = gnt_entry_r;
  assign o_unpack_valid = unpack_valid_r;
  assign o_unpack_page = unpack_page_r;
  assign o_evict_valid = evict_valid_r;
  assign o_evict_page = evict_page_r;
  assign o_evict_header = evict_header_r;
  assign o_evict_access = evict_access_r;
  assign o_hot_valid = hot_valid_r;
  assign o_hot_page = hot_page_r;
  assign o_inval_done = inval_done_r;
  assign o_flush_done = flush_done_r;
  assign o_hit = hit_r;
  assign o_miss = miss_r;
  assign o_grow = grow_r;

`ifndef SYNTHESIS
  a_unlock_or_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_unlock_done && i_lock_refuse))
  else $error("unlock and lock refusal in one cycle");
  a_grant_or_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_lock_grant && i_lock_refuse))
  else $error("lock grant and refusal in one cycle");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_unpack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_unpack_valid && !i_unpack_ready && !unpack_drop |=> o_unpack_valid && $stable(
      o_unpack_page
  ))
  else $error("unpack request changed while stalled");
  a_unpack_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unpack_valid && unpack_drop |=> !(o_unpack_valid && (o_unpack_page == $past(
      i_unlock_page
  ))))
  else $error("unpack request kept after its page's entry was written");
`endif

endmodule
