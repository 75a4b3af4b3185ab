// Metadata cache

module imc_meta_cache
  import imc_pkg::*;
  import imc_meta_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  parameter int unsigned PAGE_BITS = 24
) (
  input logic  i_clk,
  input logic  i_rst_n,
  input addr_t i_meta_base,
  input logic  i_enable,

  // Lookups from the tracker
  input logic i_lk_valid,
  input meta_rd_req_t i_lk,
  output logic o_lk_ready,

  // Compressed foreground writes
  input logic i_wr_valid,
  input comp_rsp_t i_wr,
  output logic o_wr_ready,

  // Header probe
  input page_t i_probe_page,
  output logic o_probe_base_valid,
  output logic [BASE_IDX_W-1:0] o_probe_base_idx,

  // Answers and wake events
  output logic o_mrsp_valid,
  output meta_rsp_t o_mrsp,
  output logic o_wdone_valid,
  output meta_wdone_t o_wdone,
  output wake_t o_wake,

  // Downstream requests
  output logic   o_fg_ar_valid,
  output dn_ar_t o_fg_ar,
  input  logic   i_fg_ar_ready,
  output logic   o_fg_w_valid,
  output dn_w_t  o_fg_w,
  input  logic   i_fg_w_ready,
  output logic   o_fill_ar_valid,
  output dn_ar_t o_fill_ar,
  input  logic   i_fill_ar_ready,
  input  logic   i_fill_r_valid,
  input  dn_r_t  i_fill_r,
  output logic   o_wb_w_valid,
  output dn_w_t  o_wb_w,
  input  logic   i_wb_w_ready,
  input  logic   i_b_valid,
  input  dn_b_t  i_b,
  input  logic   i_epoch,
  output logic   o_epoch_inc,

  // Chunks for growing lines
  input  logic   i_chunk_avail,
  input  chunk_t i_chunk,
  output logic   o_chunk_take,

  // Page locks
  input  logic   i_lock_req_valid,
  input  logic   i_lock_req_slot,
  input  page_t  i_lock_req_page,
  output logic   o_lock_req_ready,
  output logic   o_lock_gnt_valid,
  output logic   o_lock_gnt_slot,
  output logic   o_lock_gnt_error,
  output entry_t o_lock_gnt_entry,
  input  logic   i_unlock_valid,
  input  logic   i_unlock_slot,
  input  page_t  i_unlock_page,
  input  logic   i_unlock_write,
  input  entry_t i_unlock_entry,
  output logic   o_unlock_ready,
  output logic   o_unpack_valid,
  output page_t  o_unpack_page,
  input  logic   i_unpack_ready,

  // Policy
  output logic o_evict_valid,
  output page_t o_evict_page,
  output header_t o_evict_header,
  output logic [15:0] o_evict_access,
  output logic o_hot_valid,
  output page_t o_hot_page,
  input logic [15:0] i_hot_threshold,

  // Invalidate and flush
  input  logic i_inval_req,
  output logic o_inval_done,
  input  logic i_flush_req,
  output logic o_flush_done,
  output logic o_flush_error,

  output err_report_t [META_ERR_REPORTS-1:0] o_err,
  output logic o_hit,
  output logic o_miss,
  output logic o_grow
);

  localparam int unsigned WAYS = 4;
  localparam int unsigned SETS = META_ENTRIES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROW_W = $clog2(META_ENTRIES);
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = (PAGE_LINES / BANKS) * FIELD_BITS;
  localparam int unsigned MSHRS = 8;
  localparam int unsigned MSHR_W = 3;
  localparam int unsigned ACCESS_W = 16;
  localparam int unsigned LOCK_SLOTS = 2;

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_WALK,
    FL_DRAIN,
    FL_CHECK
  } flush_state_e;

  // Lookup stage 0
  logic l0_open;
  logic lock_lookup;
  logic lock_lookup_slot;
  logic sel_lock;
  logic sel_wr;
  logic sel_lk;
  logic l0_go;
  lookup_src_e l0_src;
  page_t l0_page;
  line_t l0_line;
  logic [SET_W-1:0] l0_set;
  page_t [1:0] cand_page;
  logic [1:0] cand_hit;
  logic [1:0][1:0] cand_way;
  logic l0_hit;
  logic [1:0] l0_way;
  logic [ROW_W-1:0] l0_row;
  logic rr_wr_r;

  // Lookup stage 1
  logic l1_valid_r;
  lookup_src_e l1_src_r;
  logic [1:0] l1_kind_r;
  tag_t l1_tag_r;
  page_t l1_page_r;
  line_t l1_line_r;
  logic [3:0] l1_code_r;
  logic l1_base_valid_r;
  logic [BASE_IDX_W-1:0] l1_base_idx_r;
  data_t l1_data_r;
  data_t l1_raw_r;
  logic l1_lock_slot_r;
  logic l1_hit_r;
  logic [1:0] l1_way_r;
  logic [SET_W-1:0] l1_set_r;
  header_t l1_hdr;
  logic l1_lock;
  logic l1_reserved;
  logic l1_held;
  logic [ACCESS_W-1:0] l1_access;
  logic l1_fix_valid_r;
  logic [2:0] l1_fix_idx_r;
  chunk_t l1_fix_chunk_r;
  logic [ROW_W-1:0] l1_row;
  logic l1_hit;
  logic l1_fire;
  logic l1_stall;
  logic l1_locked;
  logic l1_served;
  logic lock_set;

  // RAM outputs
  chunk_t [PAGE_CHUNKS-1:0] ram_ptr;
  logic [BANKS-1:0][BANK_W-1:0] ram_bank;
  chunk_t [PAGE_CHUNKS-1:0] l1_ptr;
  field_t l1_field;

  // Read decision
  logic rd_zero;
  logic rd_error;
  logic rd_bad_code;
  logic rd_issue;
  addr_t rd_addr;

  // Placement
  place_e place;
  logic need_chunk;
  logic [1:0] place_gran;
  field_t place_field;
  header_t place_hdr;
  logic [GRAN_W-1:0] place_granules;
  logic place_write;
  logic place_fire;
  logic w_issue;
  dn_w_t w_req;
  slot_write_t w_slot;
  slot_write_t w_out;
  logic w_ready;

  // Misses
  logic [MSHRS-1:0] mshr_valid;
  logic [MSHRS-1:0] mshr_filling;
  page_t [MSHRS-1:0] mshr_page;
  logic mshr_hit;
  logic [MSHR_W-1:0] mshr_hit_idx;
  logic mshr_free_found;
  logic [MSHR_W-1:0] mshr_free_idx;
  logic victim_found;
  logic [ROW_W-1:0] victim_row;
  page_t victim_page;
  logic victim_valid;
  header_t victim_hdr;
  logic [ACCESS_W-1:0] victim_access;
  logic alloc;
  logic alloc_fail;
  logic set_failed;
  logic set_tried;
  logic [WAITER_W-1:0] look_waiter;
  logic look_park;
  logic [MSHR_W-1:0] look_mshr;
  logic release_valid;
  logic [ROW_W-1:0] release_row;
  logic look_gated;
  logic look_way;
  logic look_stay;
  logic victim_open;
  logic way_lift;

  // Miss unit
  logic clean_found;
  logic [ROW_W-1:0] clean_row;
  logic clean_req;
  logic clean_valid;
  logic clean_reserve;
  logic [ROW_W-1:0] clean_req_row;
  logic clean_ok;
  logic clean_gone;
  page_t clean_page;
  logic clean_drop;
  logic retry_valid;
  logic [ROW_W-1:0] retry_row;
  logic retry_take;
  logic retry_hold;
  logic wb_done_valid;
  logic wb_done_error;
  logic wb_done_miss;
  logic dirty_any;
  logic [ROW_W-1:0] wb_done_row;
  logic fl_error_r;
  logic wb_ready;
  logic wb_idle;
  logic inst_valid;
  logic [MSHR_W-1:0] inst_mshr;
  logic [ROW_W-1:0] inst_row;
  page_t inst_page;
  logic inst_error;
  logic inst_fail;
  addr_t inst_addr;
  entry_t inst_entry;
  logic mshr_freed;
  logic wb_err_valid;
  addr_t wb_err_addr;
  logic install;

  // Pending pointer write for a new chunk
  logic pw_valid_r;
  logic [ROW_W-1:0] pw_row_r;
  logic [2:0] pw_idx_r;
  chunk_t pw_chunk_r;
  logic pw_write;
  logic pw_hold;

  // Whole-entry accesses
  logic unlock_take;
  logic unlock_seen_r;
  logic unlock_slot_r;
  logic unlock_write_r;
  logic unlock_go;
  logic unlock_we;
  logic unlock_done;
  logic [ROW_W-1:0] unlock_row;
  logic whole_open;
  logic whole_clean;
  logic lock_read_req;
  logic whole_lock;
  logic whole_flush;
  logic whole_read;
  logic [ROW_W-1:0] whole_read_row;
  logic whole_lock_slot;
  logic rd_pending_r;
  logic rd_to_lock_r;
  logic rd_lock_slot_r;
  header_t rd_hdr;
  entry_t rd_entry;
  logic ram_whole_en;
  logic ram_whole_we;
  logic [ROW_W-1:0] ram_whole_row;
  entry_t ram_whole_entry;

  // Field updates
  logic [BANKS-1:0] bank_rd_free;
  logic [BANKS-1:0] bank_wr_free;
  logic commit_block;
  logic upd_rd_en;
  logic [1:0] upd_rd_bank;
  logic [ROW_W-1:0] upd_rd_row;
  logic upd_wr_en;
  logic [1:0] upd_wr_bank;
  logic [ROW_W-1:0] upd_wr_row;
  logic [BANK_W-1:0] upd_wr_data;
  logic upd_cur_valid;
  logic [ROW_W-1:0] upd_cur_row;
  logic commit;
  logic [ROW_W-1:0] commit_row;
  logic [WTAG_W-1:0] commit_wtag;
  logic commit_error;
  logic commit_last;
  logic [GRAN_W-1:0] commit_granules;
  page_t commit_page;
  line_t commit_line;
  logic upd_busy;
  logic upd_urgent;
  logic b_fg;
  logic unused_bits;

  // Locks, flush and invalidate
  page_t lock_lookup_page;
  logic [LOCK_SLOTS-1:0][ROW_W-1:0] ls_row;
  logic [LOCK_SLOTS-1:0] ls_pins_clear;
  logic [LOCK_SLOTS-1:0] ls_held;
  logic lock_result;
  logic lock_refuse;
  logic lock_refuse_slot;
  page_t lock_refuse_page;
  logic refuse_take;
  logic wake_any;
  flush_state_e fl_state_r;
  logic [ROW_W-1:0] fl_row_r;
  logic fl_need;
  logic fl_need_r;
  logic fl_busy;
  logic fl_advance;
  logic [ROW_W-1:0] fl_check_row;
  page_t fl_page;
  logic fl_end;
  logic inval_pend_r;
  logic inval_now;
  logic unpack_busy;
  logic unpack_same;
  place_e answer_place;

  assign l1_row = {l1_set_r, l1_way_r};

  // Bits with no use here: the page above PAGE_BITS and the write source
  assign unused_bits = ^{i_wr.src, upd_cur_valid, l0_page[PAGE_W-1:PAGE_BITS]};

  assign l1_hit = l1_hit_r;
  assign install = inst_valid;

  //--------------------------------------------------------------------------
  // Lookup stage 0

  assign l0_open = i_rst_n && !install && !pw_valid_r && !unlock_we && !whole_read
                   && !upd_urgent && !inval_pend_r && (!l1_valid_r || l1_fire);
  assign sel_lock = l0_open && lock_lookup;
  assign o_wr_ready = l0_open && !lock_lookup && (!i_lk_valid || rr_wr_r);
  assign o_lk_ready = l0_open && !lock_lookup && (!i_wr_valid || !rr_wr_r);
  assign sel_wr = o_wr_ready && i_wr_valid;
  assign sel_lk = o_lk_ready && i_lk_valid;
  assign l0_go = sel_lock || sel_wr || sel_lk;

  // Compare the tags of the read side and the write side at once, so the arbitration
  // only picks a result and stays off the compare
  assign cand_page[0] = lock_lookup ? lock_lookup_page : i_lk.page;
  assign cand_page[1] = i_wr.page;

  always_comb begin
    if (sel_lock) begin
      l0_src  = LSRC_LOCK;
      l0_line = '0;
    end else if (sel_wr) begin
      l0_src  = LSRC_WR;
      l0_line = i_wr.line;
    end else begin
      l0_src  = LSRC_LK;
      l0_line = i_lk.line;
    end
    l0_page = sel_wr ? cand_page[1] : cand_page[0];
    l0_hit  = sel_wr ? cand_hit[1] : cand_hit[0];
    l0_way  = sel_wr ? cand_way[1] : cand_way[0];
    l0_set  = l0_page[SET_W-1:0];
    l0_row  = {l0_set, l0_way};
  end

  // Alternate between reads and writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rr_wr_r <= 1'b0;
    else if (sel_lk) rr_wr_r <= 1'b1;
    else if (sel_wr) rr_wr_r <= 1'b0;
  end

  //--------------------------------------------------------------------------
  // Lookup stage 1 registers

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) l1_valid_r <= 1'b0;
    else if (l0_go) l1_valid_r <= 1'b1;
    else if (l1_fire) l1_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (l0_go) begin
      l1_src_r <= l0_src;
      l1_kind_r <= sel_wr ? 2'(LK_WRITE) : i_lk.kind;
      l1_tag_r <= sel_wr ? i_wr.tag : i_lk.tag;
      l1_page_r <= l0_page;
      l1_line_r <= l0_line;
      l1_code_r <= i_wr.code;
      l1_base_valid_r <= i_wr.base_valid;
      l1_base_idx_r <= i_wr.base_idx;
      l1_data_r <= i_wr.data;
      l1_raw_r <= i_wr.raw;
      l1_lock_slot_r <= lock_lookup_slot;
      // A way claimed by a miss in the cycle of the tag compare is no longer a hit
      l1_hit_r <= l0_hit && !(alloc && (victim_row == l0_row));
      l1_way_r <= l0_way;
      l1_set_r <= l0_set;
      l1_fix_valid_r <= place_fire && need_chunk && (l1_row == l0_row);
      l1_fix_idx_r <= place_hdr.chunks[2:0] - 3'd1;
      l1_fix_chunk_r <= i_chunk;
    end
  end

  //--------------------------------------------------------------------------
  // Lookup stage 1

  always_comb begin
    l1_ptr = ram_ptr;
    if (l1_fix_valid_r) l1_ptr[l1_fix_idx_r] = l1_fix_chunk_r;
    l1_field  = ram_bank[l1_line_r[1:0]][l1_line_r[5:2]*FIELD_BITS+:FIELD_BITS];
    l1_held   = l1_hit && l1_reserved && (l1_src_r != LSRC_LK);
    l1_locked = (l1_hit && l1_lock) || l1_held;
  end

  // Decode the field of a read
  always_comb begin
    rd_zero = (l1_field.code == CODE_ZERO);
    rd_error = (l1_field.code == CODE_POISON) || !code_is_valid(l1_field.code);
    rd_bad_code = !code_is_valid(l1_field.code);
    rd_issue = (l1_src_r == LSRC_LK) && l1_hit && !l1_locked && !rd_zero && !rd_error;
    rd_addr = addr_t'({l1_ptr[l1_field.offset[7:5]], l1_field.offset[4:2], 6'b0});
  end

  assign o_fg_ar_valid = l1_valid_r && rd_issue;
  assign o_fg_ar = '{
          addr: rd_addr,
          id:
          (
          l1_kind_r == LK_RMW
          ) ?
          (DNID_RMW_BASE | id_t'(l1_tag_r[WTAG_W-1:0]))
          :
          id_t
          '(
          l1_tag_r[RTAG_W-1:0]
          ),
          len: 1'b0,
          ctx: '{
              code: l1_field.code,
              gran: l1_field.offset[1:0],
              base_valid: l1_hdr.base_valid,
              base_idx: l1_hdr.base_idx,
              counted: 1'b1,
              epoch: i_epoch
          }
      };
  assign o_epoch_inc = o_fg_ar_valid && i_fg_ar_ready;

  // Slot placement of a write
  imc_meta_place u_place (
    .i_hdr(l1_hdr),
    .i_field(l1_field),
    .i_ptr(l1_ptr),
    .i_line(l1_line_r),
    .i_code(l1_code_r),
    .i_base_valid(l1_base_valid_r),
    .i_base_idx(l1_base_idx_r),
    .i_wtag(l1_tag_r[WTAG_W-1:0]),
    .i_data(l1_data_r),
    .i_raw(l1_raw_r),
    .i_chunk_avail(i_chunk_avail),
    .i_chunk(i_chunk),
    .o_place(place),
    .o_hdr(place_hdr),
    .o_field(place_field),
    .o_granules(place_granules),
    .o_need_chunk(need_chunk),
    .o_gran(place_gran),
    .o_w(w_req)
  );

  assign place_write = (l1_src_r == LSRC_WR) && l1_hit && !l1_locked;
  assign w_issue = place_write && (place == PL_ISSUE);
  assign place_fire = l1_fire && place_write && ((place == PL_ISSUE) || (place == PL_ZERO));

  // Buffer the write with its data at granule 0, and move the data and strobes to the slot's
  // granule at the output. The shift follows the placement, whose slot settles late.
  assign w_slot = '{w: w_req, gran: place_gran};

  imc_skid #(
    .WIDTH($bits(slot_write_t))
  ) u_w_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(l1_fire && w_issue),
    .i_data (w_slot),
    .o_ready(w_ready),
    .o_valid(o_fg_w_valid),
    .o_data (w_out),
    .i_ready(i_fg_w_ready)
  );

  always_comb begin
    o_fg_w = w_out.w;
    o_fg_w.data = w_out.w.data << (GRANULE_BYTES * 8 * w_out.gran);
    o_fg_w.strb = w_out.w.strb << (GRANULE_BYTES * w_out.gran);
  end

  assign o_chunk_take = place_fire && need_chunk;

  // Join the MSHR of a missing page, or claim an MSHR and a victim way
  always_comb begin
    mshr_hit = 1'b0;
    mshr_hit_idx = '0;
    mshr_free_found = 1'b0;
    mshr_free_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_filling[m] && (mshr_page[m] == l1_page_r)) begin
        mshr_hit = 1'b1;
        mshr_hit_idx = MSHR_W'(m);
      end
      if (!mshr_valid[m]) begin
        mshr_free_found = 1'b1;
        mshr_free_idx   = MSHR_W'(m);
      end
    end
  end

  // A lookup kept off a served set takes no way, and waits for one as if the set had none
  assign victim_open = victim_found && !look_gated;
  assign alloc = l1_fire && !l1_hit && !mshr_hit && mshr_free_found && victim_open;
  assign clean_req = l1_fire && !l1_hit && !mshr_hit && mshr_free_found && !victim_found
                     && clean_found && !(set_failed && set_tried);

  // A miss to a set whose every way keeps failing its write-back ends as a failed fill
  assign alloc_fail = l1_fire && !l1_hit && !mshr_hit && mshr_free_found && !victim_found
                      && set_failed && set_tried;

  // Name the operation of a lookup among those that can wait for a fill: a read by its tag, a
  // write by its tag whether it reads the old line or writes, or a lock slot
  always_comb begin
    if (l1_src_r == LSRC_LOCK) begin
      look_waiter = WAITER_W'(WAITER_LOCK_BASE) + WAITER_W'(l1_lock_slot_r);
    end else if ((l1_src_r == LSRC_WR) || (l1_kind_r == 2'(LK_RMW))) begin
      look_waiter = WAITER_W'(WAITER_WRITE_BASE) + WAITER_W'(l1_tag_r[WTAG_W-1:0]);
    end else begin
      look_waiter = WAITER_W'(l1_tag_r);
    end
  end

  // A miss waits for the fill it joins or starts
  assign look_park = alloc || alloc_fail || (l1_fire && !l1_hit && mshr_hit);
  assign look_mshr = mshr_hit ? mshr_hit_idx : mshr_free_idx;

  // A miss that takes no way waits for one, or for an MSHR first
  assign look_stay = l1_fire && !l1_hit && !mshr_hit && !alloc && !alloc_fail;
  assign look_way = look_stay && mshr_free_found;

  // Stall a read hit on a busy read port and a write hit on a full write buffer. The conditions
  // leave out the field decode and the placement to keep them off the ready path. A miss never
  // stalls, because a fill could install its page meanwhile.
  assign l1_stall = l1_hit_r && (((l1_src_r == LSRC_LK) && !i_fg_ar_ready)
                                 || ((l1_src_r == LSRC_WR) && (!w_ready || pw_hold)));
  assign l1_fire = l1_valid_r && !l1_stall;
  assign l1_served = l1_fire && l1_hit && !l1_locked && (l1_src_r != LSRC_LOCK);
  assign lock_set = l1_fire && (l1_src_r == LSRC_LOCK) && l1_hit && !l1_locked;

  // A write to a full page never waits in stage 1 for the unpack request port. It parks on
  // its page's request when that is the one pending, and otherwise replays while the port
  // holds another page's request, since nothing else would wake it.
  assign unpack_busy = o_unpack_valid && !i_unpack_ready;
  assign unpack_same = o_unpack_valid && (o_unpack_page == l1_page_r);
  assign answer_place = ((place == PL_UNPACK) && unpack_busy && !unpack_same) ? PL_REPLAY : place;

  //--------------------------------------------------------------------------
  // Entry state

  assign inval_now = inval_pend_r && !(|mshr_valid) && !l1_valid_r && !upd_busy && wb_idle;

  imc_meta_entries #(
    .META_ENTRIES(META_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_entries (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cand_page(cand_page),
    .o_cand_hit(cand_hit),
    .o_cand_way(cand_way),
    .i_l1_row(l1_row),
    .o_l1_hdr(l1_hdr),
    .o_l1_lock(l1_lock),
    .o_l1_reserved(l1_reserved),
    .o_l1_access(l1_access),
    .i_served(l1_served),
    .i_lock_set(lock_set),
    .o_victim_found(victim_found),
    .o_victim_row(victim_row),
    .o_victim_page(victim_page),
    .o_victim_valid(victim_valid),
    .o_victim_hdr(victim_hdr),
    .o_victim_access(victim_access),
    .i_alloc(alloc),
    .o_clean_found(clean_found),
    .o_clean_row(clean_row),
    .o_set_failed(set_failed),
    .o_set_tried(set_tried),
    .i_alloc_fail(alloc_fail),
    .i_clean_row(clean_req_row),
    .o_clean_ok(clean_ok),
    .o_clean_gone(clean_gone),
    .o_clean_page(clean_page),
    .i_wb_take(whole_clean || whole_flush),
    .i_wb_reserve(whole_clean && clean_reserve),
    .i_wb_row(whole_read_row),
    .i_wb_done(wb_done_valid),
    .i_wb_done_row(wb_done_row),
    .i_wb_done_error(wb_done_error),
    .i_wb_done_miss(wb_done_miss),
    .o_retry_valid(retry_valid),
    .o_retry_row(retry_row),
    .i_retry_take(retry_take),
    .i_place_fire(place_fire),
    .i_place_hdr(place_hdr),
    .i_commit(commit),
    .i_commit_row(commit_row),
    .i_commit_error(commit_error),
    .i_commit_last(commit_last),
    .i_commit_granules(commit_granules),
    .i_whole_read(whole_read),
    .i_whole_read_row(whole_read_row),
    .i_whole_lock(whole_lock),
    .o_rd_hdr(rd_hdr),
    .i_flush_check_row(fl_check_row),
    .i_flush_row(fl_row_r),
    .o_flush_need(fl_need),
    .o_flush_busy(fl_busy),
    .o_flush_page(fl_page),
    .o_dirty_any(dirty_any),
    .i_install(install && !inst_fail),
    .i_inst_error(inst_error),
    .i_inst_row(inst_row),
    .i_inst_page(inst_page),
    .i_inst_hdr(inst_entry.header),
    .i_release(release_valid),
    .i_release_row(release_row),
    .i_unlock_clear(unlock_done),
    .i_unlock_write(unlock_write_r),
    .i_unlock_we(unlock_we),
    .i_unlock_row(unlock_row),
    .i_unlock_hdr(i_unlock_entry.header),
    .i_lock_row(ls_row),
    .o_lock_pins_clear(ls_pins_clear),
    .i_inval(inval_now),
    .i_probe_page(i_probe_page),
    .o_probe_base_valid(o_probe_base_valid),
    .o_probe_base_idx(o_probe_base_idx)
  );

  //--------------------------------------------------------------------------
  // Whole-entry accesses, pointer writes and the RAMs

  // An unlock is taken one cycle after its request shows, from registered copies of its
  // slot and write flag, so the unlock inputs never reach the lookup arbitration. It also
  // waits while stage 1 holds the same entry, whose RAM data it would make stale.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unlock_seen_r <= 1'b0;
    else unlock_seen_r <= i_unlock_valid && !unlock_take;
  end

  always_ff @(posedge i_clk) begin
    unlock_slot_r  <= i_unlock_slot;
    unlock_write_r <= i_unlock_write;
  end

  assign unlock_row = ls_row[unlock_slot_r];
  assign unlock_go = unlock_seen_r && !install && !pw_valid_r
                     && !(l1_valid_r && l1_hit_r && (l1_row == unlock_row));
  assign o_unlock_ready = i_rst_n && unlock_go;
  assign unlock_take = i_unlock_valid && o_unlock_ready;
  assign unlock_we = unlock_go && unlock_write_r && ls_held[unlock_slot_r];
  assign unlock_done = unlock_take && ls_held[unlock_slot_r];
  assign pw_write = pw_valid_r && !install;

  // A write waits while a pointer of a new chunk is still pending, so no take overwrites it
  assign pw_hold = pw_valid_r && !pw_write;

  always_comb begin
    whole_open = i_rst_n && !install && !pw_valid_r && !unlock_we && (!l1_valid_r || l1_fire);
    whole_clean = whole_open && clean_valid && clean_ok && !inval_pend_r;
    whole_lock = whole_open && !whole_clean && lock_read_req;
    whole_flush = whole_open && !whole_clean && !whole_lock && fl_need_r
                  && (fl_state_r == FL_WALK) && wb_ready && !fl_busy;
    whole_read = whole_clean || whole_lock || whole_flush;
    if (whole_clean) whole_read_row = clean_req_row;
    else if (whole_lock) whole_read_row = ls_row[whole_lock_slot];
    else whole_read_row = fl_row_r;
  end

  always_comb begin
    ram_whole_en = (install && !inst_error) || unlock_we || whole_read;
    ram_whole_we = (install && !inst_error) || unlock_we;
    ram_whole_row = whole_read_row;
    ram_whole_entry = i_unlock_entry;
    if (install) begin
      ram_whole_row   = inst_row;
      ram_whole_entry = inst_entry;
    end else if (unlock_we) begin
      ram_whole_row = unlock_row;
    end
  end

  // Assemble an entry read whole
  always_comb begin
    rd_entry.header = rd_hdr;
    rd_entry.ptr = ram_ptr;
    for (int line = 0; line < PAGE_LINES; line++) begin
      rd_entry.field[line] = ram_bank[line%BANKS][(line/BANKS)*FIELD_BITS+:FIELD_BITS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_pending_r <= 1'b0;
    else rd_pending_r <= whole_read;
  end

  always_ff @(posedge i_clk) begin
    if (whole_read) begin
      rd_to_lock_r   <= whole_lock;
      rd_lock_slot_r <= whole_lock_slot;
    end
  end

  // Leave the other banks to field updates
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_wr_free[bank] = !ram_whole_en && !(l0_go && (l0_line[1:0] == 2'(bank)));
      bank_rd_free[bank] = bank_wr_free[bank]
                           && !(l1_valid_r && !l1_fire && (l1_line_r[1:0] == 2'(bank)));
    end
  end

  imc_meta_rams #(
    .META_ENTRIES(META_ENTRIES)
  ) u_rams (
    .i_clk(i_clk),
    .i_lookup_en(l0_go),
    .i_lookup_row(l0_row),
    .i_lookup_bank(l0_line[1:0]),
    .i_whole_en(ram_whole_en),
    .i_whole_we(ram_whole_we),
    .i_whole_row(ram_whole_row),
    .i_whole_entry(ram_whole_entry),
    .i_ptr_we(pw_write),
    .i_ptr_row(pw_row_r),
    .i_ptr_idx(pw_idx_r),
    .i_ptr_chunk(pw_chunk_r),
    .i_field_re(upd_rd_en),
    .i_field_rd_bank(upd_rd_bank),
    .i_field_rd_row(upd_rd_row),
    .i_field_we(upd_wr_en),
    .i_field_wr_bank(upd_wr_bank),
    .i_field_wr_row(upd_wr_row),
    .i_field_wdata(upd_wr_data),
    .o_ptr(ram_ptr),
    .o_bank(ram_bank)
  );

  // Hold the pointer of a new chunk for one cycle until its RAM is free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pw_valid_r <= 1'b0;
    else if (o_chunk_take) pw_valid_r <= 1'b1;
    else if (pw_write) pw_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (o_chunk_take) begin
      pw_row_r   <= l1_row;
      pw_idx_r   <= l1_hdr.chunks[2:0];
      pw_chunk_r <= i_chunk;
    end
  end

  //--------------------------------------------------------------------------
  // Field updates

  assign b_fg = i_b_valid && (dn_wr_class(i_b.id) == DNC_FG_WRITE);
  assign commit_block = l1_valid_r && (l1_row == upd_cur_row);

  imc_meta_update #(
    .META_ENTRIES(META_ENTRIES)
  ) u_update (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_place_valid(place_fire),
    .i_place_wtag(l1_tag_r[WTAG_W-1:0]),
    .i_place_row(l1_row),
    .i_place_page(l1_page_r),
    .i_place_line(l1_line_r),
    .i_place_field(place_field),
    .i_place_granules(place_granules),
    .i_place_zero(place == PL_ZERO),
    .i_b_valid(b_fg),
    .i_b_wtag(i_b.id[WTAG_W-1:0]),
    .i_b_error(i_b.resp[1]),
    .i_bank_rd_free(bank_rd_free),
    .i_bank_wr_free(bank_wr_free),
    .i_commit_block(commit_block),
    .i_last_kill(ram_whole_we),
    .i_bank_rdata(ram_bank),
    .o_rd_en(upd_rd_en),
    .o_rd_bank(upd_rd_bank),
    .o_rd_row(upd_rd_row),
    .o_wr_en(upd_wr_en),
    .o_wr_bank(upd_wr_bank),
    .o_wr_row(upd_wr_row),
    .o_wr_data(upd_wr_data),
    .o_cur_valid(upd_cur_valid),
    .o_cur_row(upd_cur_row),
    .o_commit(commit),
    .o_commit_row(commit_row),
    .o_commit_wtag(commit_wtag),
    .o_commit_error(commit_error),
    .o_commit_last(commit_last),
    .o_commit_granules(commit_granules),
    .o_commit_page(commit_page),
    .o_commit_line(commit_line),
    .o_busy(upd_busy),
    .o_urgent(upd_urgent)
  );

  //--------------------------------------------------------------------------
  // Misses, fills and write-backs

  imc_meta_miss #(
    .META_ENTRIES(META_ENTRIES)
  ) u_miss (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_meta_base(i_meta_base),
    .o_mshr_valid(mshr_valid),
    .o_mshr_filling(mshr_filling),
    .o_mshr_page(mshr_page),
    .i_look_valid(l1_fire),
    .i_look_waiter(look_waiter),
    .i_look_park(look_park),
    .i_look_mshr(look_mshr),
    .i_look_set(l1_set_r),
    .i_look_way(look_way),
    .i_look_stay(look_stay),
    .o_look_gated(look_gated),
    .i_drop_valid(refuse_take),
    .i_drop_waiter(WAITER_W'(WAITER_LOCK_BASE) + WAITER_W'(lock_refuse_slot)),
    .i_inval(inval_now),
    .o_way_lift(way_lift),
    .i_inval_pend(inval_pend_r),
    .o_release_valid(release_valid),
    .o_release_row(release_row),
    .i_alloc_valid(alloc || alloc_fail),
    .i_alloc_idx(mshr_free_idx),
    .i_alloc_page(l1_page_r),
    .i_alloc_row(victim_row),
    .i_alloc_fail(alloc_fail),
    .i_clean_req(clean_req),
    .i_clean_req_row(clean_row),
    .i_retry_valid(retry_valid),
    .i_retry_row(retry_row),
    .i_retry_hold(retry_hold),
    .o_retry_take(retry_take),
    .o_clean_valid(clean_valid),
    .o_clean_reserve(clean_reserve),
    .o_clean_row(clean_req_row),
    .i_clean_grant(whole_clean),
    .i_clean_drop(clean_drop),
    .o_wb_ready(wb_ready),
    .i_wb_read(whole_clean || whole_flush),
    .i_wb_read_page(whole_clean ? clean_page : fl_page),
    .i_wb_read_row(whole_read_row),
    .i_wb_load(rd_pending_r && !rd_to_lock_r),
    .i_wb_entry(rd_entry),
    .o_wb_idle(wb_idle),
    .o_fill_ar_valid(o_fill_ar_valid),
    .o_fill_ar(o_fill_ar),
    .i_fill_ar_ready(i_fill_ar_ready),
    .i_fill_r_valid(i_fill_r_valid),
    .i_fill_r(i_fill_r),
    .o_inst_valid(inst_valid),
    .o_inst_mshr(inst_mshr),
    .o_inst_row(inst_row),
    .o_inst_page(inst_page),
    .o_inst_error(inst_error),
    .o_inst_fail(inst_fail),
    .o_inst_addr(inst_addr),
    .o_inst_entry(inst_entry),
    .o_mshr_freed(mshr_freed),
    .o_wb_w_valid(o_wb_w_valid),
    .o_wb_w(o_wb_w),
    .i_wb_w_ready(i_wb_w_ready),
    .i_b_valid(i_b_valid),
    .i_b(i_b),
    .o_wb_err_valid(wb_err_valid),
    .o_wb_err_addr(wb_err_addr),
    .o_wb_done_valid(wb_done_valid),
    .o_wb_done_error(wb_done_error),
    .o_wb_done_miss(wb_done_miss),
    .o_wb_done_row(wb_done_row)
  );

  // Drop a write-back request whose entry was written back or replaced since
  assign clean_drop  = clean_valid && clean_gone;

  // Retry failed write-backs only while the block is enabled, with no FLUSH or INIT running
  assign retry_hold  = !i_enable || inval_pend_r || (fl_state_r != FL_IDLE);

  //--------------------------------------------------------------------------
  // Lock slots

  assign lock_result = l1_fire && (l1_src_r == LSRC_LOCK);

  // A refusal takes the grant port in a cycle without a grant, and the unlock event in a
  // cycle without an unlock, so that operations parked on the page look it up again
  assign refuse_take = lock_refuse && !(rd_pending_r && rd_to_lock_r) && !unlock_done;

  imc_meta_lock #(
    .META_ENTRIES(META_ENTRIES)
  ) u_lock (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(i_lock_req_valid),
    .i_req_slot(i_lock_req_slot),
    .i_req_page(i_lock_req_page),
    .o_req_ready(o_lock_req_ready),
    .o_lookup_valid(lock_lookup),
    .o_lookup_slot(lock_lookup_slot),
    .o_lookup_page(lock_lookup_page),
    .i_lookup_take(sel_lock),
    .i_result_valid(lock_result),
    .i_result_slot(l1_lock_slot_r),
    .i_result_row(l1_row),
    .i_result_locked(l1_hit && !l1_locked),
    .i_retry(wake_any),
    .i_fill_fail(install && inst_error),
    .i_fill_page(inst_page),
    .o_row(ls_row),
    .i_pins_clear(ls_pins_clear),
    .o_read_valid(lock_read_req),
    .o_read_slot(whole_lock_slot),
    .i_read_take(whole_lock),
    .o_refuse_valid(lock_refuse),
    .o_refuse_slot(lock_refuse_slot),
    .o_refuse_page(lock_refuse_page),
    .i_refuse_take(refuse_take),
    .o_held(ls_held),
    .i_unlock_take(unlock_take),
    .i_unlock_slot(unlock_slot_r)
  );

  //--------------------------------------------------------------------------
  // Flush and invalidate

  assign fl_end = (fl_state_r == FL_CHECK);
  assign fl_advance = (fl_state_r == FL_WALK) && (!fl_need_r || whole_flush);
  assign fl_check_row = (fl_state_r == FL_IDLE) ? '0 : fl_row_r + 1'b1;

  // Check the next row a cycle ahead, so the flag mux stays off the entry access choice. Only
  // a miss that claims the row can drop it in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_need_r <= 1'b0;
    end else if (((fl_state_r == FL_IDLE) && i_flush_req) || fl_advance) begin
      fl_need_r <= fl_need && !(alloc && (victim_row == fl_check_row)) && !inval_now;
    end else if ((alloc && (victim_row == fl_row_r)) || inval_now) begin
      fl_need_r <= 1'b0;
    end
  end

  // End with an error when an entry is still dirty once every write-back has answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fl_error_r <= 1'b0;
    else if (fl_end) fl_error_r <= dirty_any;
  end

  assign o_flush_error = fl_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_state_r <= FL_IDLE;
      fl_row_r <= '0;
      inval_pend_r <= 1'b0;
    end else begin
      unique case (fl_state_r)
        FL_IDLE: begin
          if (i_flush_req) begin
            fl_state_r <= FL_WALK;
            fl_row_r   <= '0;
          end
        end
        FL_WALK: begin
          if (fl_advance) begin
            fl_row_r <= fl_row_r + 1'b1;
            if (fl_row_r == ROW_W'(META_ENTRIES - 1)) fl_state_r <= FL_DRAIN;
          end
        end
        FL_DRAIN: begin
          if (wb_idle && !rd_pending_r && !wb_done_valid) fl_state_r <= FL_CHECK;
        end
        default: fl_state_r <= FL_IDLE;
      endcase
      if (i_inval_req) inval_pend_r <= 1'b1;
      else if (inval_now) inval_pend_r <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Answers, events and reports

  imc_meta_answer u_answer (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_l1_fire(l1_fire),
    .i_l1_src(l1_src_r),
    .i_l1_hit(l1_hit),
    .i_l1_locked(l1_locked),
    .i_l1_held(l1_held),
    .i_l1_kind(l1_kind_r),
    .i_l1_tag(l1_tag_r),
    .i_l1_page(l1_page_r),
    .i_l1_code(l1_code_r),
    .i_l1_field(l1_field),
    .i_l1_packed(l1_hdr.state == PAGE_PACKED),
    .i_l1_access(l1_access),
    .i_served(l1_served),
    .i_rd_zero(rd_zero),
    .i_rd_error(rd_error),
    .i_rd_bad_code(rd_bad_code),
    .i_place(answer_place),
    .i_place_write(place_write),
    .i_place_gran(place_gran),
    .i_hot_threshold(i_hot_threshold),
    .i_mshr_hit(mshr_hit),
    .i_mshr_hit_idx(mshr_hit_idx),
    .i_mshr_free_found(mshr_free_found),
    .i_mshr_free_idx(mshr_free_idx),
    .i_victim_found(victim_open),
    .i_alloc(alloc),
    .i_alloc_fail(alloc_fail),
    .i_victim_valid(victim_valid),
    .i_victim_page(victim_page),
    .i_victim_hdr(victim_hdr),
    .i_victim_access(victim_access),
    .i_commit(commit),
    .i_commit_wtag(commit_wtag),
    .i_commit_error(commit_error),
    .i_commit_last(commit_last),
    .i_commit_page(commit_page),
    .i_commit_line(commit_line),
    .i_install(install),
    .i_inst_error(inst_error),
    .i_inst_fail(inst_fail),
    .i_inst_mshr(inst_mshr),
    .i_inst_addr(inst_addr),
    .i_mshr_freed(mshr_freed),
    .i_way_lift(way_lift),
    .i_wb_err_valid(wb_err_valid),
    .i_wb_err_addr(wb_err_addr),
    .i_wb_done(wb_done_valid),
    .i_unlock_done(unlock_done),
    .i_unlock_write(unlock_write_r),
    .i_unlock_page(i_unlock_page),
    .i_lock_grant(rd_pending_r && rd_to_lock_r),
    .i_lock_grant_slot(rd_lock_slot_r),
    .i_lock_grant_entry(rd_entry),
    .i_lock_refuse(refuse_take),
    .i_lock_refuse_slot(lock_refuse_slot),
    .i_lock_refuse_page(lock_refuse_page),
    .i_unpack_ready(i_unpack_ready),
    .i_chunk_take(o_chunk_take),
    .i_inval_now(inval_now),
    .i_flush_end(fl_end),
    .o_mrsp_valid(o_mrsp_valid),
    .o_mrsp(o_mrsp),
    .o_wdone_valid(o_wdone_valid),
    .o_wdone(o_wdone),
    .o_wake(o_wake),
    .o_wake_any(wake_any),
    .o_lock_gnt_valid(o_lock_gnt_valid),
    .o_lock_gnt_slot(o_lock_gnt_slot),
    .o_lock_gnt_error(o_lock_gnt_error),
    .o_lock_gnt_entry(o_lock_gnt_entry),
    .o_unpack_valid(o_unpack_valid),
    .o_unpack_page(o_unpack_page),
    .o_evict_valid(o_evict_valid),
    .o_evict_page(o_evict_page),
    .o_evict_header(o_evict_header),
    .o_evict_access(o_evict_access),
    .o_hot_valid(o_hot_valid),
    .o_hot_page(o_hot_page),
    .o_inval_done(o_inval_done),
    .o_flush_done(o_flush_done),
    .o_err(o_err),
    .o_hit(o_hit),
    .o_miss(o_miss),
    .o_grow(o_grow)
  );

`ifndef SYNTHESIS
  // An unpacked entry from a page operation holds raw lines at 4L
  always_comb begin
    if (i_rst_n && unlock_we && (i_unlock_entry.header.state == PAGE_UNPACKED)) begin
      for (int line = 0; line < PAGE_LINES; line++) begin
        a_unpacked_fields :
        assert (((i_unlock_entry.field[line].code == CODE_RAW)
                                    || (i_unlock_entry.field[line].code == CODE_POISON))
                                   && (i_unlock_entry.field[line].offset == OFFSET_W'(line * 4)))
        else $error("unpacked entry line %0d not raw at 4L", line);
      end
    end
  end

  a_write_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l1_valid_r && (l1_src_r == LSRC_WR) && w_ready && !pw_hold |-> l1_fire)
  else $error("write held in lookup stage 1 with its write buffer free");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_unpack_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && l1_fire && place_write && (answer_place == PL_UNPACK)
    |=> o_unpack_valid && (o_unpack_page == $past(
      l1_page_r
  )))
  else $error("write parked for an unpack with no request for its page");
  a_unpack_replayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l1_fire && place_write && (place == PL_UNPACK) && (answer_place != PL_UNPACK)
    |-> unpack_busy && !unpack_same)
  else $error("write to a full page replayed while its request could be taken");
  a_fg_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_fg_ar_valid && !i_fg_ar_ready |=> o_fg_ar_valid && $stable(
      o_fg_ar.addr
  ) && $stable(
      o_fg_ar.id
  ))
  else $error("read request changed while stalled");
  a_unlock_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_unlock_valid && !o_unlock_ready |=> i_unlock_valid && $stable(
      i_unlock_slot
  ) && $stable(
      i_unlock_write
  ) && $stable(
      i_unlock_page
  ))
  else $error("unlock request changed while stalled");
  a_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock_gnt_valid && !o_lock_gnt_error |-> ls_held[o_lock_gnt_slot])
  else $error("lock granted to a slot that does not hold it");
  a_refusal_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock_gnt_valid && o_lock_gnt_error |-> !ls_held[o_lock_gnt_slot])
  else $error("refused lock left its slot holding the page");
  a_slot_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_fire && (l1_hdr.state == PAGE_PACKED)
    |-> (3'(place_gran) + place_granules) <= 3'(LINE_GRANULES))
  else $error("slot crosses a 64-byte block");
  a_bump_in_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_fire |-> place_hdr.bump <= BUMP_W'(place_hdr.chunks) * BUMP_W'(CHUNK_GRANULES))
  else $error("bump past the page's chunks");
`endif

endmodule
