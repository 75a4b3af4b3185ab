// Metadata misses, fills and write-backs

module imc_meta_miss
  import imc_pkg::*;
  import imc_meta_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned SET_W = ROW_W - 2,
  localparam int unsigned MSHRS = 8,
  localparam int unsigned MSHR_W = 3,
  localparam int unsigned WB_SLOTS = 8,
  localparam int unsigned LOW_W = 16,
  localparam int unsigned HIGH_W = ADDR_W - 7 - LOW_W
) (
  input logic  i_clk,
  input logic  i_rst_n,
  input addr_t i_meta_base,

  // MSHR view for the lookup
  output logic  [MSHRS-1:0] o_mshr_valid,
  output logic  [MSHRS-1:0] o_mshr_filling,
  output page_t [MSHRS-1:0] o_mshr_page,

  // Lookups that ended, each with the fill it now waits for
  input logic i_look_valid,
  input logic [WAITER_W-1:0] i_look_waiter,
  input logic i_look_park,
  input logic [MSHR_W-1:0] i_look_mshr,
  input logic [SET_W-1:0] i_look_set,
  input logic i_look_way,
  input logic i_look_stay,
  output logic o_look_gated,

  // Lock slot that stops without a lookup, and the cache dropped by INIT
  input logic i_drop_valid,
  input logic [WAITER_W-1:0] i_drop_waiter,
  input logic i_inval,
  output logic o_way_lift,

  // Way of a filled miss given back once its waiters have looked it up again
  input logic i_inval_pend,
  output logic o_release_valid,
  output logic [ROW_W-1:0] o_release_row,

  // Allocation by the lookup
  input logic i_alloc_valid,
  input logic [MSHR_W-1:0] i_alloc_idx,
  input page_t i_alloc_page,
  input logic [ROW_W-1:0] i_alloc_row,
  input logic i_alloc_fail,

  // Write-back of a dirty way that a miss wants, or of an entry whose write-back failed
  input logic i_clean_req,
  input logic [ROW_W-1:0] i_clean_req_row,
  input logic i_retry_valid,
  input logic [ROW_W-1:0] i_retry_row,
  input logic i_retry_hold,
  output logic o_retry_take,
  output logic o_clean_valid,
  output logic o_clean_reserve,
  output logic [ROW_W-1:0] o_clean_row,
  input logic i_clean_grant,
  input logic i_clean_drop,

  // Write-back buffer load, the entry one cycle after its read
  output logic o_wb_ready,
  input logic i_wb_read,
  input page_t i_wb_read_page,
  input logic [ROW_W-1:0] i_wb_read_row,
  input logic i_wb_load,
  input entry_t i_wb_entry,
  output logic o_wb_idle,

  // Fill requests and data
  output logic   o_fill_ar_valid,
  output dn_ar_t o_fill_ar,
  input  logic   i_fill_ar_ready,
  input  logic   i_fill_r_valid,
  input  dn_r_t  i_fill_r,

  // Completed fill, installed in this cycle
  output logic o_inst_valid,
  output logic [MSHR_W-1:0] o_inst_mshr,
  output logic [ROW_W-1:0] o_inst_row,
  output page_t o_inst_page,
  output logic o_inst_error,
  output logic o_inst_fail,
  output addr_t o_inst_addr,
  output entry_t o_inst_entry,
  output logic o_mshr_freed,

  // Write-back bursts and their responses
  output logic o_wb_w_valid,
  output dn_w_t o_wb_w,
  input logic i_wb_w_ready,
  input logic i_b_valid,
  input dn_b_t i_b,
  output logic o_wb_err_valid,
  output addr_t o_wb_err_addr,
  output logic o_wb_done_valid,
  output logic o_wb_done_error,
  output logic o_wb_done_miss,
  output logic [ROW_W-1:0] o_wb_done_row
);

  typedef enum logic [2:0] {
    MS_FREE,
    MS_ADDR,
    MS_ISSUE,
    MS_DATA,
    MS_HOLD,
    MS_RELEASE
  } mshr_state_e;

  mshr_state_e [MSHRS-1:0] state_r;
  page_t [MSHRS-1:0] page_r;
  logic [MSHRS-1:0][ROW_W-1:0] row_r;
  logic [MSHRS-1:0] beat_error_r;
  logic [DATA_W-1:0] low_beat_r[MSHRS];
  addr_t [MSHRS-1:0] addr_r;
  logic addr_pending_r;
  logic [MSHR_W-1:0] addr_idx_r;
  logic [LOW_W:0] addr_low_r;
  logic [PAGE_W-LOW_W-1:0] addr_page_high_r;
  addr_t [WB_SLOTS-1:0] slot_addr_r;
  logic [WB_SLOTS-1:0][ROW_W-1:0] slot_row_r;
  logic clean_valid_r;
  logic clean_retry_r;
  logic clean_reserve_r;
  logic clean_claimed;
  logic [ROW_W-1:0] clean_row_r;
  logic clean_stop;
  logic clean_open;
  logic [WB_SLOTS-1:0] slot_quiet_r;
  logic [WB_SLOTS-1:0] slot_miss_r;
  logic [MSHRS-1:0] fail_r;
  logic [MSHRS-1:0] ready_to_fail;
  logic fail_found;
  logic [MSHR_W-1:0] fail_idx;
  logic fail_go;
  logic inst_fail_r;
  logic [ADDR_W-8:0] meta_base_r;
  logic unused_base;
  addr_t ar_addr_r;
  addr_t buf_addr_r;
  logic err_valid_r;
  logic done_valid_r;
  logic [MSHR_W-1:0] err_slot_r;

  logic ar_valid_r;
  logic [MSHR_W-1:0] ar_mshr_r;
  logic inst_valid_r;
  logic [MSHR_W-1:0] inst_mshr_r;
  logic inst_error_r;
  logic [DATA_W-1:0] inst_high_r;

  logic [WB_SLOTS-1:0] slot_busy_r;
  page_t [WB_SLOTS-1:0] slot_page_r;
  logic load_pending_r;
  logic [MSHR_W-1:0] load_slot_r;
  logic buf_valid_r;
  logic buf_beat_r;
  logic [MSHR_W-1:0] buf_slot_r;
  page_t buf_page_r;
  logic [LOW_W:0] buf_low;
  addr_t buf_addr_nxt;
  logic [ENTRY_BITS-1:0] buf_data_r;

  logic [MSHRS-1:0] ready_to_issue;
  logic issue_found;
  logic [MSHR_W-1:0] issue_idx;
  logic slot_found;
  logic [MSHR_W-1:0] slot_idx;
  logic fill_beat;
  logic [MSHR_W-1:0] fill_idx;
  logic b_meta;
  logic [MSHR_W-1:0] b_slot;
  logic wb_take;
  logic unused_fill;

  // Operations waiting for each fill
  logic look_valid_r;
  logic [WAITER_W-1:0] look_waiter_r;
  logic look_park_r;
  logic [MSHR_W-1:0] look_mshr_r;
  logic [WAITERS-1:0] wait_valid_r;
  logic [MSHR_W-1:0] wait_mshr_r[WAITERS];
  logic [MSHRS-1:0] releasing;
  logic [MSHRS-1:0] waited;
  logic [MSHRS-1:0] release_ready;
  logic release_found;
  logic [MSHR_W-1:0] release_idx;
  logic release_valid_r;
  logic [MSHR_W-1:0] release_idx_r;

  // Operations waiting for a way, and the set whose waiters are served
  logic look_way_r;
  logic look_stay_r;
  logic [SET_W-1:0] look_set_r;
  logic look_keep;
  logic [WAITERS-1:0] way_wait_r;
  logic [WAITERS-1:0] way_first_r;
  logic [SET_W-1:0] way_set_r[WAITERS];
  logic [WAITER_W-1:0] turn_r;
  logic serve_idle;
  logic serve_pick_r;
  logic serve_valid_r;
  logic [SET_W-1:0] serve_set_r;
  logic serve_end;
  logic lift_r;

  // Entry address in the metadata table, from a low and a high half
  function automatic logic [LOW_W:0] addr_low(logic [LOW_W-1:0] base_low,
                                              logic [LOW_W-1:0] page_low);
    addr_low = {1'b0, base_low} + {1'b0, page_low};
  endfunction

  function automatic addr_t addr_join(logic [HIGH_W-1:0] base_high,
                                      logic [PAGE_W-LOW_W-1:0] page_high, logic [LOW_W:0] low);
    logic [HIGH_W-1:0] high;
    high = base_high + HIGH_W'(page_high) + HIGH_W'(low[LOW_W]);
    addr_join = {high, low[LOW_W-1:0], 7'b0};
  endfunction

  // The table base only changes while the block is idle, so it is taken through a register
  // and every entry address is formed between registers
  always_ff @(posedge i_clk) begin
    meta_base_r <= i_meta_base[ADDR_W-1:7];
  end

  // The table base is a multiple of 128
  assign unused_base = ^i_meta_base[6:0];

  // Let a fill go only when no write-back of its page is pending
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      ready_to_issue[m] = (state_r[m] == MS_ISSUE) && !fail_r[m];
      ready_to_fail[m]  = (state_r[m] == MS_ISSUE) && fail_r[m];
      for (int s = 0; s < WB_SLOTS; s++) begin
        if (slot_busy_r[s] && (slot_page_r[s] == page_r[m])) ready_to_issue[m] = 1'b0;
      end
    end
    issue_found = 1'b0;
    issue_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (ready_to_issue[m]) begin
        issue_found = 1'b1;
        issue_idx   = MSHR_W'(m);
      end
    end
    fail_found = 1'b0;
    fail_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (ready_to_fail[m]) begin
        fail_found = 1'b1;
        fail_idx   = MSHR_W'(m);
      end
    end
    slot_found = 1'b0;
    slot_idx   = '0;
    for (int s = WB_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        slot_found = 1'b1;
        slot_idx   = MSHR_W'(s);
      end
    end
  end

  // Classify responses
  assign fill_beat = i_fill_r_valid && (dn_rd_class(i_fill_r.id) == DNC_META);
  assign fill_idx = i_fill_r.id[MSHR_W-1:0];
  assign b_meta = i_b_valid && (dn_wr_class(i_b.id) == DNC_META);
  assign b_slot = i_b.id[MSHR_W-1:0];
  assign wb_take = buf_valid_r && i_wb_w_ready;
  assign unused_fill = ^{i_fill_r.ctx, i_fill_r.resp[0]};

  // A miss whose set has no way left to give ends as a failed fill without a request, in a
  // cycle that no fill completes in
  assign fail_go = fail_found && !(fill_beat && i_fill_r.last);

  // MSHR states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: MS_FREE};
      fail_r <= '0;
      addr_pending_r <= 1'b0;
      ar_valid_r <= 1'b0;
      inst_valid_r <= 1'b0;
    end else begin
      inst_valid_r <= 1'b0;

      if (addr_pending_r) state_r[addr_idx_r] <= MS_ISSUE;
      addr_pending_r <= i_alloc_valid;

      // Hold the fill request until taken, then load the next
      if (ar_valid_r && i_fill_ar_ready) ar_valid_r <= 1'b0;
      if ((!ar_valid_r || i_fill_ar_ready) && issue_found) begin
        ar_valid_r <= 1'b1;
        state_r[issue_idx] <= MS_DATA;
      end

      // Second beat completes the fill
      if (fill_beat && i_fill_r.last) inst_valid_r <= 1'b1;
      if (fail_go) begin
        inst_valid_r <= 1'b1;
        state_r[fail_idx] <= MS_DATA;
      end

      // Hold a good fill until its waiters have looked it up again
      if (inst_valid_r) state_r[inst_mshr_r] <= inst_error_r ? MS_RELEASE : MS_HOLD;
      if (release_valid_r) state_r[release_idx_r] <= MS_RELEASE;
      for (int m = 0; m < MSHRS; m++) begin
        if (state_r[m] == MS_RELEASE) state_r[m] <= MS_FREE;
      end

      // Take a free MSHR for a new miss. Every other change above is to an MSHR in use, so the
      // late miss decision only drives the last select.
      if (i_alloc_valid) begin
        state_r[i_alloc_idx] <= MS_ADDR;
        fail_r[i_alloc_idx]  <= i_alloc_fail;
      end
    end
  end

  // MSHR contents need no reset
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      page_r[i_alloc_idx] <= i_alloc_page;
      addr_idx_r <= i_alloc_idx;
      addr_low_r <= addr_low(meta_base_r[LOW_W-1:0], i_alloc_page[LOW_W-1:0]);
      addr_page_high_r <= i_alloc_page[PAGE_W-1:LOW_W];
      row_r[i_alloc_idx] <= i_alloc_row;
    end
    if (addr_pending_r)
      addr_r[addr_idx_r] <= addr_join(meta_base_r[ADDR_W-8:LOW_W], addr_page_high_r, addr_low_r);
    if ((!ar_valid_r || i_fill_ar_ready) && issue_found) begin
      ar_mshr_r <= issue_idx;
      ar_addr_r <= addr_r[issue_idx];
      beat_error_r[issue_idx] <= 1'b0;
    end
    if (fill_beat) begin
      if (!i_fill_r.last) begin
        low_beat_r[fill_idx]   <= i_fill_r.data;
        beat_error_r[fill_idx] <= i_fill_r.resp[1];
      end else begin
        inst_mshr_r  <= fill_idx;
        inst_error_r <= beat_error_r[fill_idx] || i_fill_r.resp[1];
        inst_fail_r  <= 1'b0;
        inst_high_r  <= i_fill_r.data;
      end
    end
    if (fail_go) begin
      inst_mshr_r  <= fail_idx;
      inst_error_r <= 1'b1;
      inst_fail_r  <= 1'b1;
    end
  end

  // Take each ended lookup a cycle late, so the late miss decision only loads a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) look_valid_r <= 1'b0;
    else look_valid_r <= i_look_valid;
  end

  always_ff @(posedge i_clk) begin
    look_waiter_r <= i_look_waiter;
    look_park_r   <= i_look_park;
    look_mshr_r   <= i_look_mshr;
    look_set_r    <= i_look_set;
    look_way_r    <= i_look_way;
    look_stay_r   <= i_look_stay;
  end

  // Record the fill that each operation waits for. Its next lookup ends the wait, and an MSHR
  // that is let go drops the waits on a failed fill, whose waiters never look up again.
  always_comb begin
    for (int m = 0; m < MSHRS; m++) releasing[m] = (state_r[m] == MS_RELEASE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        if (releasing[wait_mshr_r[waiter]]) wait_valid_r[waiter] <= 1'b0;
        if (look_valid_r && (look_waiter_r == WAITER_W'(waiter))) begin
          wait_valid_r[waiter] <= look_park_r && !releasing[look_mshr_r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_valid_r && look_park_r) wait_mshr_r[look_waiter_r] <= look_mshr_r;
  end

  // Find the fills that operations still wait for, counting the lookup taken this cycle
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      waited[m] = look_valid_r && look_park_r && (look_mshr_r == MSHR_W'(m));
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        if (wait_valid_r[waiter] && (wait_mshr_r[waiter] == MSHR_W'(m))) waited[m] = 1'b1;
      end
    end
  end

  // Let go of one held MSHR a cycle once nothing waits for it, or when an invalidate is pending,
  // since lookups stop then. The choice is registered and its way is given back with the release.
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      release_ready[m] = (state_r[m] == MS_HOLD) && (!waited[m] || i_inval_pend)
                         && !(release_valid_r && (release_idx_r == MSHR_W'(m)));
    end
    release_found = 1'b0;
    release_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (release_ready[m]) begin
        release_found = 1'b1;
        release_idx   = MSHR_W'(m);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) release_valid_r <= 1'b0;
    else release_valid_r <= release_found;
  end

  always_ff @(posedge i_clk) begin
    release_idx_r <= release_idx;
  end

  assign o_release_valid = release_valid_r;
  assign o_release_row = row_r[release_idx_r];

  // Record the operations that wait for a way. A lookup that finds no way to take records its
  // operation and set, one that finds no MSHR keeps the record it has, and any other lookup
  // ends it. A lock slot refused after a failed fill never looks up again, so its record goes.
  assign look_keep = look_stay_r && way_wait_r[look_waiter_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_wait_r  <= '0;
      way_first_r <= '0;
    end else begin
      if (serve_pick_r) begin
        for (int waiter = 0; waiter < WAITERS; waiter++) begin
          way_first_r[waiter] <= way_wait_r[waiter] && (way_set_r[waiter] == serve_set_r);
        end
      end
      if (look_valid_r) begin
        way_wait_r[look_waiter_r] <= look_way_r || look_keep;
        if (!look_keep) way_first_r[look_waiter_r] <= 1'b0;
      end
      if (i_drop_valid) begin
        way_wait_r[i_drop_waiter]  <= 1'b0;
        way_first_r[i_drop_waiter] <= 1'b0;
      end
      if (i_inval) begin
        way_wait_r  <= '0;
        way_first_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_valid_r && look_way_r) way_set_r[look_waiter_r] <= look_set_r;
  end

  // Serve the waiters of one set at a time. While no set is served, the turn moves on one
  // operation a cycle, and the first waiting one it meets names the set. Its waiters at that
  // moment become the set's first waiters, and only they take a way of the set until each has
  // taken one or found its page, so the group shrinks with every way given to it.
  assign serve_idle = !serve_valid_r && !serve_pick_r && !i_inval_pend;
  assign serve_end  = serve_valid_r && !(|way_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
      serve_pick_r <= 1'b0;
      serve_valid_r <= 1'b0;
      lift_r <= 1'b0;
    end else begin
      serve_pick_r <= 1'b0;
      if (serve_idle) begin
        turn_r <= (turn_r == WAITER_W'(WAITERS - 1)) ? '0 : turn_r + 1'b1;
        serve_pick_r <= way_wait_r[turn_r];
      end
      if (serve_pick_r) serve_valid_r <= 1'b1;
      if (serve_end) serve_valid_r <= 1'b0;

      // Wake the misses kept off the set once its waiters are served, a cycle after the last
      // lookup that could be kept off, so the wake follows every such answer
      lift_r <= serve_end || (i_inval && serve_valid_r);
      if (i_inval) begin
        serve_pick_r  <= 1'b0;
        serve_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (serve_idle) serve_set_r <= way_set_r[turn_r];
  end

  // Keep a lookup of the served set from taking a way unless it is one of the first waiters
  assign o_look_gated = serve_valid_r && (i_look_set == serve_set_r) && !way_first_r[i_look_waiter];
  assign o_way_lift = lift_r;

  // One write-back request waits at a time. A miss's own request goes first, and a dropped
  // one is asked for again when the waiting operation looks its page up after the next event.
  // An automatic retry that is still waiting when retries stop is dropped.
  assign clean_stop = clean_valid_r && clean_retry_r && i_retry_hold;
  assign clean_open = !clean_valid_r || i_clean_grant || i_clean_drop || clean_stop;
  assign o_retry_take = clean_open && !i_clean_req && i_retry_valid && !i_retry_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_valid_r <= 1'b0;
    end else if (clean_open) begin
      clean_valid_r <= i_clean_req || (i_retry_valid && !i_retry_hold);
    end
  end

  always_ff @(posedge i_clk) begin
    if (clean_open) begin
      clean_row_r   <= i_clean_req ? i_clean_req_row : i_retry_row;
      clean_retry_r <= !i_clean_req;
    end
  end

  // Drop the reservation of a waiting request once a miss of its set claims a way. The claim
  // clears every mark of the set, and a request taken after it would leave a mark that no
  // waiting miss clears.
  assign clean_claimed = i_alloc_valid && !i_alloc_fail
                         && (i_alloc_row[ROW_W-1:2] == clean_row_r[ROW_W-1:2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_reserve_r <= 1'b0;
    end else if (clean_open) begin
      clean_reserve_r <= i_clean_req;
    end else if (clean_claimed) begin
      clean_reserve_r <= 1'b0;
    end
  end

  assign o_clean_valid = clean_valid_r && o_wb_ready && !clean_stop;
  assign o_clean_row = clean_row_r;
  assign o_clean_reserve = clean_reserve_r;

  // Add a write-back's address whole in the cycle of its load. The page of the read cycle comes
  // late through the tag mux and its choice, and leaves no time for the adder there.
  assign buf_low = addr_low(meta_base_r[LOW_W-1:0], buf_page_r[LOW_W-1:0]);
  assign buf_addr_nxt = addr_join(meta_base_r[ADDR_W-8:LOW_W], buf_page_r[PAGE_W-1:LOW_W], buf_low);

  // Write-back slots and the burst buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      load_pending_r <= 1'b0;
      err_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
      buf_valid_r <= 1'b0;
      buf_beat_r <= 1'b0;
    end else begin
      if (b_meta) slot_busy_r[b_slot] <= 1'b0;
      if (i_wb_read) slot_busy_r[slot_idx] <= 1'b1;
      load_pending_r <= i_wb_read;
      err_valid_r <= b_meta && i_b.resp[1];
      done_valid_r <= b_meta;
      if (i_wb_load) begin
        buf_valid_r <= 1'b1;
        buf_beat_r  <= 1'b0;
      end else if (wb_take) begin
        buf_beat_r <= 1'b1;
        if (buf_beat_r) buf_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_read) begin
      slot_page_r[slot_idx] <= i_wb_read_page;
      slot_row_r[slot_idx] <= i_wb_read_row;
      slot_quiet_r[slot_idx] <= i_clean_grant && clean_retry_r;
      slot_miss_r[slot_idx] <= i_clean_grant && !clean_retry_r;
      load_slot_r <= slot_idx;
      buf_page_r <= i_wb_read_page;
    end
    if (i_wb_load) begin
      buf_slot_r <= load_slot_r;
      buf_data_r <= i_wb_entry;
      buf_addr_r <= buf_addr_nxt;
      slot_addr_r[load_slot_r] <= buf_addr_nxt;
    end
    err_slot_r <= b_slot;
  end

  // MSHR view. A held MSHR's page is cached, so no miss joins it.
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      o_mshr_valid[m] = (state_r[m] != MS_FREE);
      o_mshr_filling[m] = (state_r[m] == MS_ADDR) || (state_r[m] == MS_ISSUE)
                          || (state_r[m] == MS_DATA);
      o_mshr_page[m] = page_r[m];
    end
  end

  assign o_wb_ready = !buf_valid_r && !load_pending_r && slot_found;
  assign o_wb_idle = !buf_valid_r && !load_pending_r && !(|slot_busy_r);

  // Fill request of two beats
  assign o_fill_ar_valid = ar_valid_r;
  assign o_fill_ar = '{
          addr: ar_addr_r,
          id: DNID_FILL_BASE | id_t'(ar_mshr_r),
          len: 1'b1,
          ctx: '0
      };

  // Install in the cycle after the last beat
  assign o_inst_valid = inst_valid_r;
  assign o_inst_mshr = inst_mshr_r;
  assign o_inst_row = row_r[inst_mshr_r];
  assign o_inst_page = page_r[inst_mshr_r];
  assign o_inst_error = inst_error_r;
  assign o_inst_fail = inst_fail_r;
  assign o_inst_addr = addr_r[inst_mshr_r];
  assign o_inst_entry = {inst_high_r, low_beat_r[inst_mshr_r]};

  always_comb begin
    o_mshr_freed = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (state_r[m] == MS_RELEASE) o_mshr_freed = 1'b1;
    end
  end

  // Write-back burst, beats back to back
  assign o_wb_w_valid = buf_valid_r;
  assign o_wb_w = '{
          addr: buf_addr_r,
          id: DNID_FILL_BASE | id_t'(buf_slot_r),
          len: 1'b1,
          data: buf_beat_r ? buf_data_r[ENTRY_BITS-1:DATA_W] : buf_data_r[DATA_W-1:0],
          strb: '1,
          last: buf_beat_r
      };

  // Report a failed write-back a cycle after its response, and every write-back's end to its
  // entry in the same cycle. An automatic retry only tries an entry whose failure was reported
  // already, so it makes no report of its own.
  assign o_wb_err_valid = err_valid_r && !slot_quiet_r[err_slot_r];
  assign o_wb_err_addr = slot_addr_r[err_slot_r];
  assign o_wb_done_valid = done_valid_r;
  assign o_wb_done_error = err_valid_r;
  assign o_wb_done_miss = slot_miss_r[err_slot_r];
  assign o_wb_done_row = slot_row_r[err_slot_r];

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_fill_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_fill_ar_valid && !i_fill_ar_ready |=> o_fill_ar_valid && $stable(
      o_fill_ar
  ))
  else $error("fill request changed while stalled");
  a_wb_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_wb_w_valid && !i_wb_w_ready |=> o_wb_w_valid && $stable(
      o_wb_w
  ))
  else $error("write-back beat changed while stalled");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> state_r[i_alloc_idx] == MS_FREE)
  else $error("MSHR allocated twice");
  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_beat |-> state_r[fill_idx] == MS_DATA)
  else $error("fill beat for an MSHR that issued no fill");
  a_wb_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_read |-> o_wb_ready)
  else $error("write-back read without a free buffer");
  a_retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clean_grant |-> !(clean_retry_r && i_retry_hold))
  else $error("automatic retry granted while retries are held");
  a_reserve_of_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_reserve_r |-> !clean_retry_r)
  else $error("automatic retry reserves its way");
  a_fail_no_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_beat |-> !fail_r[fill_idx])
  else $error("fill beat for a miss that ends without a fill");
  a_clean_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clean_grant |-> o_clean_valid)
  else $error("write-back read without a request");
  a_wb_load_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_load == load_pending_r)
  else $error("write-back load not in the cycle after its read");
  a_b_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_meta |-> slot_busy_r[b_slot])
  else $error("write-back response for an idle slot");
  a_park_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_look_valid && i_look_park |-> (state_r[i_look_mshr] != MS_HOLD)
    && (state_r[i_look_mshr] != MS_RELEASE))
  else $error("lookup waits for an MSHR whose fill has ended");
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_valid_r |-> (state_r[release_idx_r] == MS_HOLD)
    && (!waited[release_idx_r] || i_inval_pend))
  else $error("held MSHR let go while an operation waits for it");
  a_first_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (way_first_r & ~way_wait_r) == '0)
  else $error("first waiter of a served set without a way wait");
  a_first_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve_pick_r |=> (way_first_r & ~$past(
      way_first_r
  )) == '0)
  else $error("waiter joined a served set after its waiters were taken");
  a_first_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    look_valid_r && way_first_r[look_waiter_r] && look_way_r |-> look_set_r == serve_set_r)
  else $error("first waiter of a served set looked up another set");
`endif

endmodule
