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

  output err_report_t o_err,
  output logic o_hit,
  output logic o_miss,
  output logic o_grow
);

  localparam int unsigned WAYS = 4;
  localparam int unsigned SETS = META_ENTRIES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROW_W = $clog2(META_ENTRIES);
  localparam int unsigned PTAG_W = PAGE_BITS - SET_W;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = (PAGE_LINES / BANKS) * FIELD_BITS;
  localparam int unsigned MSHRS = 8;
  localparam int unsigned MSHR_W = 3;
  localparam int unsigned ACCESS_W = 16;
  localparam int unsigned LOCK_SLOTS = 2;

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_WALK,
    FL_DRAIN
  } flush_state_e;

  // Entry state in flops
  logic [PTAG_W-1:0] tag_r[META_ENTRIES];
  header_t hdr_r[META_ENTRIES];
  logic [ACCESS_W-1:0] access_r[META_ENTRIES];
  logic [META_ENTRIES-1:0] valid_r;
  logic [META_ENTRIES-1:0] dirty_r;
  logic [META_ENTRIES-1:0] lock_r;
  logic [META_ENTRIES-1:0] claim_r;
  logic [META_ENTRIES-1:0] pinned_r;
  logic [2:0] plru_r[SETS];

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
  logic l1_fix_valid_r;
  logic [2:0] l1_fix_idx_r;
  chunk_t l1_fix_chunk_r;
  logic [ROW_W-1:0] l1_row;
  logic l1_hit;
  logic l1_fire;
  logic l1_stall;
  logic l1_locked;
  logic l1_served;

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
  logic w_ready;

  // Misses
  logic [MSHRS-1:0] mshr_valid;
  page_t [MSHRS-1:0] mshr_page;
  logic mshr_hit;
  logic [MSHR_W-1:0] mshr_hit_idx;
  logic mshr_free_found;
  logic [MSHR_W-1:0] mshr_free_idx;
  logic [WAYS-1:0] victim_cand;
  logic victim_found;
  logic [1:0] victim_way;
  logic [ROW_W-1:0] victim_row;
  page_t victim_page;
  logic alloc;

  // Miss unit
  logic miss_victim_valid;
  logic [ROW_W-1:0] miss_victim_row;
  page_t miss_victim_page;
  logic wb_ready;
  logic wb_idle;
  logic inst_valid;
  logic [MSHR_W-1:0] inst_mshr;
  logic [ROW_W-1:0] inst_row;
  page_t inst_page;
  logic inst_error;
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
  logic [ROW_W-1:0] unlock_row;
  logic whole_open;
  logic whole_victim;
  logic lock_read_req;
  logic whole_lock;
  logic whole_flush;
  logic whole_read;
  logic [ROW_W-1:0] whole_read_row;
  logic whole_lock_slot;
  logic rd_pending_r;
  logic rd_to_lock_r;
  logic rd_lock_slot_r;
  header_t rd_hdr_r;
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
  logic upd_cur_zero;
  logic commit;
  logic [ROW_W-1:0] commit_row;
  logic [WTAG_W-1:0] commit_wtag;
  logic commit_zero;
  logic commit_error;
  logic commit_last;
  logic [GRAN_W-1:0] commit_granules;
  page_t commit_page;
  line_t commit_line;
  logic upd_busy;
  logic upd_urgent;
  logic commit_hdr_we;
  header_t commit_hdr;
  header_t commit_hdr_old;

  // Header writes of placements and failed commits, taken a cycle late
  logic hdr_place_we_r;
  logic [ROW_W-1:0] hdr_place_row_r;
  header_t hdr_place_r;
  logic hdr_commit_we_r;
  logic [ROW_W-1:0] hdr_commit_row_r;
  header_t hdr_commit_r;
  header_t whole_read_hdr;
  header_t victim_hdr;
  logic b_fg;
  logic unused_bits;

  // Locks, flush and invalidate
  page_t lock_lookup_page;
  logic [LOCK_SLOTS-1:0][ROW_W-1:0] ls_row;
  logic [LOCK_SLOTS-1:0] ls_pins_clear;
  logic [LOCK_SLOTS-1:0] ls_held;
  logic lock_result;
  logic wake_any;
  flush_state_e fl_state_r;
  logic [ROW_W-1:0] fl_row_r;
  logic fl_need;
  logic inval_pend_r;
  logic inval_now;

  // Registered outputs
  logic unpack_valid_r;
  page_t unpack_page_r;
  logic unpack_stall;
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
  entry_t gnt_entry_r;
  logic hit_r;
  logic miss_r;
  logic grow_r;
  logic inval_done_r;
  logic flush_done_r;
  logic [3:0] err_set;
  err_report_t [3:0] err_new;

  // Saturating access count
  function automatic logic [ACCESS_W-1:0] count_up(logic [ACCESS_W-1:0] count);
    count_up = (&count) ? count : count + 1'b1;
  endfunction

  // Pseudo-LRU after an access to a way
  function automatic logic [2:0] plru_touch(logic [2:0] bits, logic [1:0] way);
    plru_touch = bits;
    plru_touch[0] = !way[1];
    if (!way[1]) plru_touch[1] = !way[0];
    else plru_touch[2] = !way[0];
  endfunction

  assign l1_row = {l1_set_r, l1_way_r};

  // Bits with no use here: the page above PAGE_BITS, the set bits of a filled page, the write source
  assign unused_bits = ^{i_wr.src, upd_cur_valid, l0_page[PAGE_W-1:PAGE_BITS],
                         inst_page[PAGE_W-1:PAGE_BITS], inst_page[SET_W-1:0],
                         i_probe_page[PAGE_W-1:PAGE_BITS]};

  assign l1_hit = l1_hit_r;

  // Read a header through the late writes of the previous cycle
  function automatic header_t header_at(logic [ROW_W-1:0] row, header_t stored, logic place_we,
                                        logic [ROW_W-1:0] place_row, header_t place_value,
                                        logic commit_we, logic [ROW_W-1:0] commit_row_held,
                                        header_t commit_value);
    header_at = stored;
    if (place_we && (place_row == row)) header_at = place_value;
    if (commit_we && (commit_row_held == row)) header_at = commit_value;
  endfunction

  // Headers are read in stage 1, where the placement of the previous cycle shows through the bypass
  assign l1_hdr = header_at(
      l1_row,
      hdr_r[l1_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );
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

  // Compare the tags for the read side and the write side at once, so the arbitration
  // only picks a result and stays off the compare
  always_comb begin
    cand_page[0] = lock_lookup ? lock_lookup_page : i_lk.page;
    cand_page[1] = i_wr.page;
    for (int side = 0; side < 2; side++) begin
      cand_hit[side] = 1'b0;
      cand_way[side] = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (valid_r[{cand_page[side][SET_W-1:0], 2'(way)}]
            && (tag_r[{cand_page[side][SET_W-1:0], 2'(way)}] == cand_page[side][PAGE_BITS-1:SET_W])) begin
          cand_hit[side] = 1'b1;
          cand_way[side] = 2'(way);
        end
      end
    end
  end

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
    l1_locked = l1_hit && lock_r[l1_row];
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

  imc_skid #(
    .WIDTH($bits(dn_w_t))
  ) u_w_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(l1_fire && w_issue),
    .i_data (w_req),
    .o_ready(w_ready),
    .o_valid(o_fg_w_valid),
    .o_data (o_fg_w),
    .i_ready(i_fg_w_ready)
  );

  assign o_chunk_take = place_fire && need_chunk;

  // Join the MSHR of a missing page, or claim an MSHR and a victim way
  always_comb begin
    mshr_hit = 1'b0;
    mshr_hit_idx = '0;
    mshr_free_found = 1'b0;
    mshr_free_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_valid[m] && (mshr_page[m] == l1_page_r)) begin
        mshr_hit = 1'b1;
        mshr_hit_idx = MSHR_W'(m);
      end
      if (!mshr_valid[m]) begin
        mshr_free_found = 1'b1;
        mshr_free_idx   = MSHR_W'(m);
      end
    end

    for (int way = 0; way < WAYS; way++) begin
      victim_cand[way] = !claim_r[{l1_set_r, 2'(way)}] && !lock_r[{l1_set_r, 2'(way)}]
                         && !pinned_r[{l1_set_r, 2'(way)}];
    end
    victim_found = |victim_cand;
    victim_way   = '0;
    if (|(victim_cand & ~{valid_r[{l1_set_r, 2'd3}], valid_r[{l1_set_r, 2'd2}],
                          valid_r[{l1_set_r, 2'd1}], valid_r[{l1_set_r, 2'd0}]})) begin
      // Prefer an empty way
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (victim_cand[way] && !valid_r[{l1_set_r, 2'(way)}]) victim_way = 2'(way);
      end
    end else begin
      // Walk the pseudo-LRU tree towards a half that has a candidate
      victim_way[1] = plru_r[l1_set_r][0] ? (victim_cand[2] || victim_cand[3])
                                          : !(victim_cand[0] || victim_cand[1]);
      if (victim_way[1]) begin
        victim_way[0] = plru_r[l1_set_r][2] ? victim_cand[3] : !victim_cand[2];
      end else begin
        victim_way[0] = plru_r[l1_set_r][1] ? victim_cand[1] : !victim_cand[0];
      end
    end
    victim_row  = {l1_set_r, victim_way};
    victim_page = page_t'({tag_r[victim_row], l1_set_r});
  end

  assign alloc = l1_fire && !l1_hit && !mshr_hit && mshr_free_found && victim_found;

  // Stall a read hit on a busy read port and a write hit on a full write buffer or a pending
  // unpack. The conditions leave out the field decode and the placement to keep them off the
  // ready path. A miss never stalls, because a fill could install its page meanwhile.
  assign unpack_stall = unpack_valid_r && !i_unpack_ready;
  assign l1_stall = l1_hit_r && (((l1_src_r == LSRC_LK) && !i_fg_ar_ready)
                                 || ((l1_src_r == LSRC_WR) && (!w_ready || unpack_stall || pw_hold)));
  assign l1_fire = l1_valid_r && !l1_stall;
  assign l1_served = l1_fire && l1_hit && !l1_locked && (l1_src_r != LSRC_LOCK);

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
  assign pw_write = pw_valid_r && !install;

  // A write waits while a pointer of a new chunk is still pending, so no take overwrites it
  assign pw_hold = pw_valid_r && !pw_write;

  always_comb begin
    fl_need = (fl_state_r == FL_WALK) && valid_r[fl_row_r] && dirty_r[fl_row_r];
    whole_open = i_rst_n && !install && !pw_valid_r && !unlock_we && (!l1_valid_r || l1_fire);
    whole_victim = whole_open && miss_victim_valid;
    whole_lock = whole_open && !whole_victim && lock_read_req;
    whole_flush = whole_open && !whole_victim && !whole_lock && fl_need && wb_ready;
    whole_read = whole_victim || whole_lock || whole_flush;
    if (whole_victim) whole_read_row = miss_victim_row;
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
    rd_entry.header = rd_hdr_r;
    rd_entry.ptr = ram_ptr;
    for (int line = 0; line < PAGE_LINES; line++) begin
      rd_entry.field[line] = ram_bank[line%BANKS][(line/BANKS)*FIELD_BITS+:FIELD_BITS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_pending_r <= 1'b0;
    else rd_pending_r <= whole_read;
  end

  assign whole_read_hdr = header_at(
      whole_read_row,
      hdr_r[whole_read_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );

  always_ff @(posedge i_clk) begin
    if (whole_read) begin
      rd_to_lock_r <= whole_lock;
      rd_lock_slot_r <= whole_lock_slot;
      rd_hdr_r <= whole_read_hdr;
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
  assign commit_block = (l1_valid_r && (l1_row == upd_cur_row)) || (upd_cur_zero && l1_valid_r);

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
    .o_cur_zero(upd_cur_zero),
    .o_commit(commit),
    .o_commit_row(commit_row),
    .o_commit_wtag(commit_wtag),
    .o_commit_zero(commit_zero),
    .o_commit_error(commit_error),
    .o_commit_last(commit_last),
    .o_commit_granules(commit_granules),
    .o_commit_page(commit_page),
    .o_commit_line(commit_line),
    .o_busy(upd_busy),
    .o_urgent(upd_urgent)
  );

  // Add the slot of a failed write to the dead count
  assign commit_hdr_old = header_at(
      commit_row,
      hdr_r[commit_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );

  always_comb begin
    commit_hdr = commit_hdr_old;
    commit_hdr.dead = commit_hdr_old.dead + DEAD_W'(commit_granules);
    commit_hdr_we = commit && commit_error && (commit_granules != '0);
  end

  //--------------------------------------------------------------------------
  // Misses, fills and write-backs

  imc_meta_miss #(
    .META_ENTRIES(META_ENTRIES)
  ) u_miss (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_meta_base(i_meta_base),
    .o_mshr_valid(mshr_valid),
    .o_mshr_page(mshr_page),
    .i_alloc_valid(alloc),
    .i_alloc_idx(mshr_free_idx),
    .i_alloc_page(l1_page_r),
    .i_alloc_row(victim_row),
    .i_alloc_dirty(valid_r[victim_row] && dirty_r[victim_row]),
    .i_alloc_victim_page(victim_page),
    .o_victim_valid(miss_victim_valid),
    .o_victim_row(miss_victim_row),
    .o_victim_page(miss_victim_page),
    .i_victim_grant(whole_victim),
    .o_wb_ready(wb_ready),
    .i_wb_read(whole_victim || whole_flush),
    .i_wb_read_page(whole_victim ? miss_victim_page
                                 : page_t'({tag_r[fl_row_r], fl_row_r[ROW_W-1:2]})),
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
    .o_inst_addr(inst_addr),
    .o_inst_entry(inst_entry),
    .o_mshr_freed(mshr_freed),
    .o_wb_w_valid(o_wb_w_valid),
    .o_wb_w(o_wb_w),
    .i_wb_w_ready(i_wb_w_ready),
    .i_b_valid(i_b_valid),
    .i_b(i_b),
    .o_wb_err_valid(wb_err_valid),
    .o_wb_err_addr(wb_err_addr)
  );

  //--------------------------------------------------------------------------
  // Entry state

  assign inval_now = inval_pend_r && !(|mshr_valid) && !l1_valid_r && !upd_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      dirty_r  <= '0;
      lock_r   <= '0;
      claim_r  <= '0;
      pinned_r <= '0;
      for (int set = 0; set < SETS; set++) plru_r[set] <= '0;
    end else begin
      // Update recency, pins and dirty state
      if (l1_served) plru_r[l1_set_r] <= plru_touch(plru_r[l1_set_r], l1_way_r);
      if (place_fire) begin
        pinned_r[l1_row] <= 1'b1;
        dirty_r[l1_row]  <= 1'b1;
      end
      if (commit) begin
        pinned_r[commit_row] <= !commit_last;
        dirty_r[commit_row]  <= 1'b1;
      end

      // Set the lock of a lock lookup
      if (l1_fire && (l1_src_r == LSRC_LOCK) && l1_hit && !l1_locked) lock_r[l1_row] <= 1'b1;

      // Claim the victim way of a new miss
      if (alloc) begin
        claim_r[victim_row] <= 1'b1;
        valid_r[victim_row] <= 1'b0;
        dirty_r[victim_row] <= 1'b0;
      end

      // Leave a flushed entry clean unless it is written in the same cycle
      if (whole_flush && !(place_fire && (l1_row == fl_row_r))
          && !(commit && (commit_row == fl_row_r))) begin
        dirty_r[fl_row_r] <= 1'b0;
      end

      // Install a fill
      if (install) begin
        claim_r[inst_row] <= 1'b0;
        if (!inst_error) begin
          valid_r[inst_row] <= 1'b1;
          dirty_r[inst_row] <= 1'b0;
        end
      end

      // Unlock, with or without a new entry
      if (unlock_take && ls_held[unlock_slot_r]) begin
        lock_r[unlock_row] <= 1'b0;
        if (unlock_write_r) dirty_r[unlock_row] <= 1'b1;
      end

      if (inval_now) begin
        valid_r <= '0;
        dirty_r <= '0;
      end
    end
  end

  // Hold the header writes of placements and commits for a cycle. Their enables settle late,
  // and fanning them out to every header at once missed the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_place_we_r  <= 1'b0;
      hdr_commit_we_r <= 1'b0;
    end else begin
      hdr_place_we_r  <= place_fire;
      hdr_commit_we_r <= commit_hdr_we;
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_place_row_r  <= l1_row;
    hdr_place_r      <= place_hdr;
    hdr_commit_row_r <= commit_row;
    hdr_commit_r     <= commit_hdr;
  end

  // Tags, headers and access counts; a fill or an unlock overrides a held write to its row
  always_ff @(posedge i_clk) begin
    if (hdr_place_we_r) hdr_r[hdr_place_row_r] <= hdr_place_r;
    if (hdr_commit_we_r) hdr_r[hdr_commit_row_r] <= hdr_commit_r;
    if (l1_served) access_r[l1_row] <= count_up(access_r[l1_row]);
    if (install && !inst_error) begin
      tag_r[inst_row] <= inst_page[PAGE_BITS-1:SET_W];
      hdr_r[inst_row] <= inst_entry.header;
      access_r[inst_row] <= '0;
    end
    if (unlock_we) begin
      hdr_r[unlock_row] <= i_unlock_entry.header;
      access_r[unlock_row] <= '0;
    end
  end

  //--------------------------------------------------------------------------
  // Lock slots

  assign wake_any = wake_r.fill || wake_r.mshr_free || wake_r.way_free || wake_r.unlock;
  assign lock_result = l1_fire && (l1_src_r == LSRC_LOCK);

  always_comb begin
    for (int slot = 0; slot < LOCK_SLOTS; slot++) ls_pins_clear[slot] = !pinned_r[ls_row[slot]];
  end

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
    .o_row(ls_row),
    .i_pins_clear(ls_pins_clear),
    .o_read_valid(lock_read_req),
    .o_read_slot(whole_lock_slot),
    .i_read_take(whole_lock),
    .o_held(ls_held),
    .i_unlock_take(unlock_take),
    .i_unlock_slot(unlock_slot_r)
  );

  //--------------------------------------------------------------------------
  // Flush and invalidate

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
          if (!fl_need || whole_flush) begin
            fl_row_r <= fl_row_r + 1'b1;
            if (fl_row_r == ROW_W'(META_ENTRIES - 1)) fl_state_r <= FL_DRAIN;
          end
        end
        FL_DRAIN: if (wb_idle && !rd_pending_r) fl_state_r <= FL_IDLE;
        default:  fl_state_r <= FL_IDLE;
      endcase
      if (i_inval_req) inval_pend_r <= 1'b1;
      else if (inval_now) inval_pend_r <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Answers, events and reports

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
      mrsp_valid_r <= (l1_fire && (l1_src_r != LSRC_LOCK) && !(place_fire && (place == PL_ZERO)))
                      || (commit && commit_zero);
      wdone_valid_r <= commit && !commit_zero;
      wake_r.fill <= install;
      wake_r.fill_error <= install && inst_error;
      wake_r.mshr_free <= mshr_freed;
      wake_r.way_free <= install || (unlock_take && ls_held[unlock_slot_r])
                         || (commit && commit_last);
      wake_r.unlock <= unlock_take && ls_held[unlock_slot_r];
      evict_valid_r <= alloc && valid_r[victim_row];
      hot_valid_r <= l1_served && (l1_hdr.state == PAGE_PACKED) && (count_up(
          access_r[l1_row]
      ) == i_hot_threshold) && (access_r[l1_row] != i_hot_threshold);
      gnt_valid_r <= rd_pending_r && rd_to_lock_r;
      hit_r <= l1_fire && (l1_src_r != LSRC_LOCK) && l1_hit;
      miss_r <= l1_fire && (l1_src_r != LSRC_LOCK) && !l1_hit;
      grow_r <= o_chunk_take;
      inval_done_r <= inval_now;
      flush_done_r <= (fl_state_r == FL_DRAIN) && wb_idle && !rd_pending_r;
      if (unpack_valid_r && i_unpack_ready) unpack_valid_r <= 1'b0;
      if (l1_fire && place_write && (place == PL_UNPACK)
          && !(unpack_valid_r && !i_unpack_ready)) begin
        unpack_valid_r <= 1'b1;
      end
    end
  end

  // Answer of the lookup in stage 1, or of a zero-code write once its field is written
  always_ff @(posedge i_clk) begin
    if (commit && commit_zero) begin
      mrsp_r <= '{
          kind: 2'(LK_WRITE),
          tag: tag_t'(commit_wtag),
          status: 3'(MRSP_DONE),
          reason: '0,
          mshr: '0,
          code: CODE_ZERO,
          gran: '0
      };
    end else begin
      mrsp_r.kind <= l1_kind_r;
      mrsp_r.tag <= l1_tag_r;
      mrsp_r.reason <= '0;
      mrsp_r.mshr <= '0;
      mrsp_r.code <= l1_field.code;
      mrsp_r.gran <= l1_field.offset[1:0];
      if (!l1_hit) begin
        mrsp_r.status <= 3'(MRSP_PARK);
        if (mshr_hit) begin
          mrsp_r.reason <= 3'(PARK_MSHR_FILL);
          mrsp_r.mshr   <= mshr_hit_idx;
        end else if (!mshr_free_found) begin
          mrsp_r.reason <= 3'(PARK_MSHR_FREE);
        end else if (!victim_found) begin
          mrsp_r.reason <= 3'(PARK_WAY_FREE);
        end else begin
          mrsp_r.reason <= 3'(PARK_MSHR_FILL);
          mrsp_r.mshr   <= mshr_free_idx;
        end
      end else if (l1_locked) begin
        mrsp_r.status <= 3'(MRSP_PARK);
        mrsp_r.reason <= 3'(PARK_LOCK);
      end else if (l1_src_r == LSRC_WR) begin
        mrsp_r.code <= l1_code_r;
        mrsp_r.gran <= place_gran;
        unique case (place)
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
          default:  mrsp_r.status <= 3'(MRSP_DONE);
        endcase
      end else if (rd_zero) begin
        mrsp_r.status <= 3'(MRSP_ZERO);
      end else if (rd_error) begin
        mrsp_r.status <= 3'(MRSP_ERROR);
      end else begin
        mrsp_r.status <= 3'(MRSP_ISSUED);
      end
    end
  end

  assign victim_hdr = header_at(
      victim_row,
      hdr_r[victim_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );

  // Event and report contents
  always_ff @(posedge i_clk) begin
    wdone_r <= '{wtag: commit_wtag, error: commit_error};
    wake_r.fill_mshr <= inst_mshr;
    wake_r.unlock_page <= i_unlock_page;
    wake_r.chunk_refill <= 1'b0;
    if (alloc) begin
      evict_page_r   <= victim_page;
      evict_header_r <= victim_hdr;
      evict_access_r <= access_r[victim_row];
    end
    hot_page_r <= l1_page_r;
    if (rd_pending_r && rd_to_lock_r) begin
      gnt_slot_r  <= rd_lock_slot_r;
      gnt_entry_r <= rd_entry;
    end
    if (l1_fire && place_write && (place == PL_UNPACK) && !(unpack_valid_r && !i_unpack_ready)) begin
      unpack_page_r <= l1_page_r;
    end
  end

  // Report errors
  always_comb begin
    err_set[0] = l1_fire && (l1_src_r == LSRC_LK) && l1_hit && !l1_locked && rd_bad_code;
    err_new[0] = '{valid: 1'b1, kind: ERR_CODE, addr: addr_t'({l1_page_r, l1_line_r, 6'b0})};
    err_set[1] = install && inst_error;
    err_new[1] = '{valid: 1'b1, kind: ERR_FILL, addr: inst_addr};
    err_set[2] = commit && commit_error;
    err_new[2] = '{
        valid: 1'b1,
        kind: ERR_FG_WRITE,
        addr: addr_t'({commit_page, commit_line, 6'b0})
    };
    err_set[3] = wb_err_valid;
    err_new[3] = '{valid: 1'b1, kind: ERR_WRITEBACK, addr: wb_err_addr};
  end

  imc_meta_err #(
    .SOURCES(4)
  ) u_err (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_set(err_set),
    .i_report(err_new),
    .o_err(o_err)
  );

  //--------------------------------------------------------------------------
  // Header probe

  always_comb begin
    o_probe_base_valid = 1'b0;
    o_probe_base_idx   = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (valid_r[{i_probe_page[SET_W-1:0], 2'(way)}]
          && (tag_r[{i_probe_page[SET_W-1:0], 2'(way)}] == i_probe_page[PAGE_BITS-1:SET_W])) begin
        o_probe_base_valid = hdr_r[{i_probe_page[SET_W-1:0], 2'(way)}].base_valid;
        o_probe_base_idx   = hdr_r[{i_probe_page[SET_W-1:0], 2'(way)}].base_idx;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Outputs

  assign o_mrsp_valid = mrsp_valid_r;
  assign o_mrsp = mrsp_r;
  assign o_wdone_valid = wdone_valid_r;
  assign o_wdone = wdone_r;
  assign o_wake = wake_r;
  assign o_lock_gnt_valid = gnt_valid_r;
  assign o_lock_gnt_slot = gnt_slot_r;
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

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> !pinned_r[victim_row] && !lock_r[victim_row] && !claim_r[victim_row])
  else $error("pinned, locked or claimed way chosen as victim");
  a_fg_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fg_ar_valid && !i_fg_ar_ready |=> o_fg_ar_valid && $stable(
      o_fg_ar.addr
  ) && $stable(
      o_fg_ar.id
  ))
  else $error("read request changed while stalled");
  a_unlock_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unlock_valid && !o_unlock_ready |=> i_unlock_valid && $stable(
      i_unlock_slot
  ) && $stable(
      i_unlock_write
  ) && $stable(
      i_unlock_page
  ))
  else $error("unlock request changed while stalled");
  a_unpack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unpack_valid && !i_unpack_ready |=> o_unpack_valid && $stable(
      o_unpack_page
  ))
  else $error("unpack request changed while stalled");
  a_slot_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_fire && (l1_hdr.state == PAGE_PACKED)
    |-> (3'(place_gran) + place_granules) <= 3'(LINE_GRANULES))
  else $error("slot crosses a 64-byte block");
  a_bump_in_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_fire |-> place_hdr.bump <= BUMP_W'(place_hdr.chunks) * BUMP_W'(CHUNK_GRANULES))
  else $error("bump past the page's chunks");
  a_pin_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> pinned_r[commit_row])
  else $error("pin released twice");
  a_late_rows_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_place_we_r && hdr_commit_we_r |-> hdr_place_row_r != hdr_commit_row_r)
  else $error("two late header writes to one entry");
  a_one_row_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_fire && commit |-> l1_row != commit_row)
  else $error("placement and field commit on one entry");
  a_lock_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    whole_lock |-> valid_r[whole_read_row] && lock_r[whole_read_row])
  else $error("lock grant read of an entry that is not locked");
`endif

endmodule
