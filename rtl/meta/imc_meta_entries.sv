// Metadata entry state

module imc_meta_entries
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned WAYS = 4,
  localparam int unsigned SETS = META_ENTRIES / WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned PTAG_W = PAGE_BITS - SET_W,
  localparam int unsigned ACCESS_W = 16,
  localparam int unsigned LOCK_SLOTS = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Tag compare of the read side and the write side
  input page_t [1:0] i_cand_page,
  output logic [1:0] o_cand_hit,
  output logic [1:0][1:0] o_cand_way,

  // Entry in lookup stage 1
  input logic [ROW_W-1:0] i_l1_row,
  output header_t o_l1_hdr,
  output logic o_l1_lock,
  output logic o_l1_reserved,
  output logic [ACCESS_W-1:0] o_l1_access,
  input logic i_served,
  input logic i_lock_set,

  // Victim way of the set in stage 1
  output logic o_victim_found,
  output logic [ROW_W-1:0] o_victim_row,
  output page_t o_victim_page,
  output logic o_victim_valid,
  output header_t o_victim_hdr,
  output logic [ACCESS_W-1:0] o_victim_access,
  input logic i_alloc,

  // Dirty way of the set in stage 1 to write back ahead of a replacement, and a set whose
  // every way failed its write-back, whose miss already had its try
  output logic o_clean_found,
  output logic [ROW_W-1:0] o_clean_row,
  output logic o_set_failed,
  output logic o_set_tried,
  input logic i_alloc_fail,

  // Write-back requests: checked before their read, taken, and finished
  input logic [ROW_W-1:0] i_clean_row,
  output logic o_clean_ok,
  output logic o_clean_gone,
  output page_t o_clean_page,
  input logic i_wb_take,
  input logic i_wb_reserve,
  input logic [ROW_W-1:0] i_wb_row,
  input logic i_wb_done,
  input logic [ROW_W-1:0] i_wb_done_row,
  input logic i_wb_done_error,
  input logic i_wb_done_miss,

  // Entries whose write-back failed, visited in turn for a retry
  output logic o_retry_valid,
  output logic [ROW_W-1:0] o_retry_row,
  input logic i_retry_take,

  // Placement of a write in stage 1
  input logic i_place_fire,
  input header_t i_place_hdr,

  // Field commit, with the slot of a failed write added to the dead count
  input logic i_commit,
  input logic [ROW_W-1:0] i_commit_row,
  input logic i_commit_error,
  input logic i_commit_last,
  input logic [GRAN_W-1:0] i_commit_granules,

  // Whole-entry reads, the header answered a cycle later
  input logic i_whole_read,
  input logic [ROW_W-1:0] i_whole_read_row,
  input logic i_whole_lock,
  output header_t o_rd_hdr,

  // Flush walk
  input logic [ROW_W-1:0] i_flush_check_row,
  input logic [ROW_W-1:0] i_flush_row,
  output logic o_flush_need,
  output logic o_flush_busy,
  output page_t o_flush_page,
  output logic o_dirty_any,

  // Fill install, and the way of a good fill given back once its waiters have looked it up
  input logic i_install,
  input logic i_inst_error,
  input logic [ROW_W-1:0] i_inst_row,
  input page_t i_inst_page,
  input header_t i_inst_hdr,
  input logic i_release,
  input logic [ROW_W-1:0] i_release_row,

  // Unlock, with or without a new entry
  input logic i_unlock_clear,
  input logic i_unlock_write,
  input logic i_unlock_we,
  input logic [ROW_W-1:0] i_unlock_row,
  input header_t i_unlock_hdr,

  // Pins of the locked entries
  input logic [LOCK_SLOTS-1:0][ROW_W-1:0] i_lock_row,
  output logic [LOCK_SLOTS-1:0] o_lock_pins_clear,

  input logic i_inval,

  // Header probe
  input page_t i_probe_page,
  output logic o_probe_base_valid,
  output logic [BASE_IDX_W-1:0] o_probe_base_idx
);

  logic [PTAG_W-1:0] tag_r[META_ENTRIES];
  header_t hdr_r[META_ENTRIES];
  logic [ACCESS_W-1:0] access_r[META_ENTRIES];
  logic [META_ENTRIES-1:0] valid_r;
  logic [META_ENTRIES-1:0] dirty_r;
  logic [META_ENTRIES-1:0] lock_r;
  logic [META_ENTRIES-1:0] claim_r;
  logic [META_ENTRIES-1:0] pinned_r;
  logic [META_ENTRIES-1:0] wb_busy_r;
  logic [META_ENTRIES-1:0] wb_failed_r;
  logic [META_ENTRIES-1:0] reserved_r;
  logic [ROW_W-1:0] retry_row_r;
  logic [ROW_W-1:0] retry_wait_r;
  logic retry_stop;
  logic dirty_any_r;
  logic [2:0] plru_r[SETS];
  logic [SETS-1:0] set_tried_r;

  logic [SET_W-1:0] l1_set;
  logic [1:0] l1_way;
  logic [WAYS-1:0] victim_cand;
  logic [WAYS-1:0] way_free;
  logic [WAYS-1:0] clean_cand;
  logic [WAYS-1:0] failed_cand;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_dirty;
  logic [WAYS-1:0][PTAG_W-1:0] way_tag;
  logic [WAYS-1:0][ACCESS_W-1:0] way_access;
  header_t [WAYS-1:0] way_hdr;
  logic [1:0] victim_way;
  header_t commit_hdr_old;
  header_t commit_hdr;
  logic commit_hdr_we;
  logic unused_bits;

  // Header writes of placements and failed commits, taken a cycle late
  logic hdr_place_we_r;
  logic [ROW_W-1:0] hdr_place_row_r;
  header_t hdr_place_r;
  logic hdr_commit_we_r;
  logic [ROW_W-1:0] hdr_commit_row_r;
  header_t hdr_commit_r;
  logic [ROW_W-1:0] rd_row_r;
  logic wb_clear_r;
  logic [ROW_W-1:0] wb_clear_row_r;

  // Write-back request checked a cycle ahead
  logic clean_ok_now;
  logic clean_lose;
  logic clean_gain;
  logic clean_ok_r;
  logic clean_gone_r;
  logic [ROW_W-1:0] clean_check_row_r;

  // Field commit of the previous cycle, for the pin and dirty flags
  logic commit_flag_r;
  logic [ROW_W-1:0] commit_flag_row_r;
  logic commit_flag_last_r;
  logic commit_at_wb_done;

  // Write-back state of the flush rows, held from the previous cycle
  logic flush_busy_r;
  logic flush_check_busy_r;
  logic [ROW_W-1:0] flush_row_r;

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

  // Read a header through the late writes of the previous cycle
  function automatic header_t header_at(logic [ROW_W-1:0] row, header_t stored, logic place_we,
                                        logic [ROW_W-1:0] place_row, header_t place_value,
                                        logic commit_we, logic [ROW_W-1:0] commit_row_held,
                                        header_t commit_value);
    header_at = stored;
    if (place_we && (place_row == row)) header_at = place_value;
    if (commit_we && (commit_row_held == row)) header_at = commit_value;
  endfunction

  assign l1_set = i_l1_row[ROW_W-1:2];
  assign l1_way = i_l1_row[1:0];

  // Bits with no use here: the page above PAGE_BITS and the set bits of a filled page
  assign unused_bits = ^{i_cand_page[0][PAGE_W-1:PAGE_BITS], i_cand_page[1][PAGE_W-1:PAGE_BITS],
                         i_inst_page[PAGE_W-1:PAGE_BITS], i_inst_page[SET_W-1:0],
                         i_probe_page[PAGE_W-1:PAGE_BITS]};

  // Compare the tags for both sides at once, so the arbitration only picks a result
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      o_cand_hit[side] = 1'b0;
      o_cand_way[side] = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (valid_r[{i_cand_page[side][SET_W-1:0], 2'(way)}]
            && (tag_r[{i_cand_page[side][SET_W-1:0], 2'(way)}]
                == i_cand_page[side][PAGE_BITS-1:SET_W])) begin
          o_cand_hit[side] = 1'b1;
          o_cand_way[side] = 2'(way);
        end
      end
    end
  end

  // Headers are read in stage 1, where the placement of the previous cycle shows through the bypass
  assign o_l1_hdr = header_at(
      i_l1_row,
      hdr_r[i_l1_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );
  assign o_l1_lock = lock_r[i_l1_row];
  assign o_l1_reserved = reserved_r[i_l1_row];
  assign o_l1_access = access_r[i_l1_row];

  // Choose a victim way that is neither claimed, locked nor pinned, counting the pin of the
  // previous cycle's placement that is still held. Every way of the set is read from the set
  // register first and the late way choice only picks among four, to keep the choice off the
  // wide header mux. Only a clean way is replaced. A dirty one is written back first and stays
  // resident until its write-back succeeds, so a failed write-back loses nothing. A good fill
  // keeps its claim until every operation that waited for it has looked the page up again, so
  // a fresh page is never replaced before them.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_valid[way] = valid_r[{l1_set, 2'(way)}];
      way_dirty[way] = dirty_r[{l1_set, 2'(way)}];
      way_free[way] = !claim_r[{l1_set, 2'(way)}] && !lock_r[{l1_set, 2'(way)}]
                      && !pinned_r[{l1_set, 2'(way)}]
                      && !(hdr_place_we_r && (hdr_place_row_r == {l1_set, 2'(way)}))
                      && !wb_busy_r[{l1_set, 2'(way)}] && !wb_failed_r[{l1_set, 2'(way)}];
      victim_cand[way] = way_free[way] && !(way_valid[way] && way_dirty[way]);
      clean_cand[way] = way_free[way] && way_valid[way] && way_dirty[way];
      failed_cand[way] = way_valid[way] && way_dirty[way] && wb_failed_r[{l1_set, 2'(way)}]
                         && !wb_busy_r[{l1_set, 2'(way)}] && !claim_r[{l1_set, 2'(way)}]
                         && !lock_r[{l1_set, 2'(way)}] && !pinned_r[{l1_set, 2'(way)}]
                         && !(hdr_place_we_r && (hdr_place_row_r == {l1_set, 2'(way)}));
      way_tag[way] = tag_r[{l1_set, 2'(way)}];
      way_access[way] = access_r[{l1_set, 2'(way)}];
      way_hdr[way] = header_at(
        {
          l1_set, 2'(way)
        },
        hdr_r[{
          l1_set, 2'(way)
        }],
        hdr_place_we_r,
        hdr_place_row_r,
        hdr_place_r,
        hdr_commit_we_r,
        hdr_commit_row_r,
        hdr_commit_r
      );
    end
    o_victim_found = |victim_cand;
    victim_way = '0;
    if (|(victim_cand & ~way_valid)) begin
      // Prefer an empty way
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (victim_cand[way] && !way_valid[way]) victim_way = 2'(way);
      end
    end else begin
      // Walk the pseudo-LRU tree towards a half that has a candidate
      victim_way[1] = plru_r[l1_set][0] ? (victim_cand[2] || victim_cand[3])
                                        : !(victim_cand[0] || victim_cand[1]);
      if (victim_way[1]) begin
        victim_way[0] = plru_r[l1_set][2] ? victim_cand[3] : !victim_cand[2];
      end else begin
        victim_way[0] = plru_r[l1_set][1] ? victim_cand[1] : !victim_cand[0];
      end
    end
    o_victim_row = {l1_set, victim_way};
    o_victim_page = page_t'({way_tag[victim_way], l1_set});
    o_victim_valid = way_valid[victim_way];
    o_victim_access = way_access[victim_way];
    o_victim_hdr = way_hdr[victim_way];
  end

  // Lowest dirty way to write back when no way is clean. Only when every way's last write-back
  // failed does a miss ask for one of those again, and the lowest way is tried.
  always_comb begin
    o_set_failed  = &failed_cand;
    o_set_tried   = set_tried_r[l1_set];
    o_clean_found = (|clean_cand) || o_set_failed;
    o_clean_row   = {l1_set, 2'd0};
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (clean_cand[way]) o_clean_row = {l1_set, 2'(way)};
    end
  end

  // A set is marked once a write-back tried for one of its misses fails, and the next miss
  // there ends as a failed fill and clears the mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_tried_r <= '0;
    end else begin
      if (i_wb_done && i_wb_done_error && i_wb_done_miss) begin
        set_tried_r[i_wb_done_row[ROW_W-1:2]] <= 1'b1;
      end else if (i_wb_done && !i_wb_done_error) begin
        set_tried_r[i_wb_done_row[ROW_W-1:2]] <= 1'b0;
      end
      if (i_alloc_fail) set_tried_r[l1_set] <= 1'b0;
      if (i_inval) set_tried_r <= '0;
    end
  end

  // A write-back request is still wanted when its entry is dirty and no write-back of it runs.
  // The flags are checked a cycle ahead and the answer is registered, so the flag mux stays off
  // the whole-entry access choice. An event on the entry in the check cycle that can change the
  // answer holds the request for one more check.
  assign clean_ok_now = valid_r[i_clean_row] && dirty_r[i_clean_row] && !wb_busy_r[i_clean_row]
                        && !claim_r[i_clean_row];

  // Find events that can end a wanted request: a take, a cleared flag or an invalidate
  assign clean_lose = i_inval || (i_wb_take && (i_wb_row == i_clean_row))
                      || (wb_clear_r && (wb_clear_row_r == i_clean_row));

  // Find events that can make a request wanted: a finished write-back or a new write
  assign clean_gain = (i_wb_done && (i_wb_done_row == i_clean_row))
                      || (hdr_place_we_r && (hdr_place_row_r == i_clean_row))
                      || (i_commit && (i_commit_row == i_clean_row))
                      || (commit_flag_r && (commit_flag_row_r == i_clean_row))
                      || (i_unlock_clear && i_unlock_write && (i_unlock_row == i_clean_row));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_ok_r   <= 1'b0;
      clean_gone_r <= 1'b0;
    end else begin
      clean_ok_r   <= clean_ok_now && !clean_lose;
      clean_gone_r <= !clean_ok_now && !clean_gain;
    end
  end

  always_ff @(posedge i_clk) begin
    clean_check_row_r <= i_clean_row;
  end

  assign o_clean_ok = clean_ok_r && (clean_check_row_r == i_clean_row);
  assign o_clean_gone = clean_gone_r && (clean_check_row_r == i_clean_row);
  assign o_clean_page = page_t'({tag_r[i_clean_row], i_clean_row[ROW_W-1:2]});

  // Step through the entries and stop at one whose write-back failed until it is taken. The
  // pointer also waits while that entry's own write-back runs, so a lone failed entry is met
  // again exactly when the interval below ends.
  assign retry_stop = valid_r[retry_row_r] && wb_failed_r[retry_row_r];
  assign o_retry_valid = retry_stop && dirty_r[retry_row_r] && !wb_busy_r[retry_row_r]
                         && (retry_wait_r == '0);
  assign o_retry_row = retry_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_row_r <= '0;
    else if (!retry_stop || i_retry_take) retry_row_r <= retry_row_r + 1'b1;
  end

  // Space the retries of the whole block META_ENTRIES cycles apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_wait_r <= '0;
    else if (i_retry_take) retry_wait_r <= ROW_W'(META_ENTRIES - 1);
    else if (retry_wait_r != '0) retry_wait_r <= retry_wait_r - 1'b1;
  end

  // Add the slot of a failed write to the dead count
  assign commit_hdr_old = header_at(
      i_commit_row,
      hdr_r[i_commit_row],
      hdr_place_we_r,
      hdr_place_row_r,
      hdr_place_r,
      hdr_commit_we_r,
      hdr_commit_row_r,
      hdr_commit_r
  );

  always_comb begin
    commit_hdr = commit_hdr_old;
    commit_hdr.dead = commit_hdr_old.dead + DEAD_W'(i_commit_granules);
    commit_hdr_we = i_commit && i_commit_error && (i_commit_granules != '0);
  end

  // Read the header of a whole-entry read a cycle late, from the row held in a register, so the
  // late row choice stays off the header mux. The held header writes of the read cycle have
  // landed by then, and no fill or unlock writes a header in that cycle.
  always_ff @(posedge i_clk) begin
    if (i_whole_read) rd_row_r <= i_whole_read_row;
  end

  assign o_rd_hdr = hdr_r[rd_row_r];

  // Flush walk, which also waits for an entry whose write-back runs and writes it again
  assign o_flush_need = valid_r[i_flush_check_row]
                        && (dirty_r[i_flush_check_row] || wb_busy_r[i_flush_check_row]);

  // Hold the busy flags of the walked row and of the row after it, as they will be after this
  // cycle's take and write-back end. The walk stays on its row or moves to the next, so a row
  // compare picks the flag without a flag mux on the entry access choice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_busy_r <= 1'b0;
      flush_check_busy_r <= 1'b0;
    end else begin
      flush_busy_r <= (wb_busy_r[i_flush_row] && !(i_wb_done && (i_wb_done_row == i_flush_row)))
                      || (i_wb_take && (i_wb_row == i_flush_row));
      flush_check_busy_r <= (wb_busy_r[i_flush_check_row]
                             && !(i_wb_done && (i_wb_done_row == i_flush_check_row)))
                            || (i_wb_take && (i_wb_row == i_flush_check_row));
    end
  end

  always_ff @(posedge i_clk) begin
    flush_row_r <= i_flush_row;
  end

  assign o_flush_busy = (i_flush_row == flush_row_r) ? flush_busy_r : flush_check_busy_r;
  assign o_flush_page = page_t'({tag_r[i_flush_row], i_flush_row[ROW_W-1:2]});

  // Any entry left unwritten, a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dirty_any_r <= 1'b0;
    else dirty_any_r <= |(valid_r & dirty_r);
  end

  assign o_dirty_any = dirty_any_r;

  always_comb begin
    for (int slot = 0; slot < LOCK_SLOTS; slot++) begin
      o_lock_pins_clear[slot] = !pinned_r[i_lock_row[slot]];
    end
  end

  // Clear the dirty flag of an entry read for its write-back a cycle late, so the decision
  // stays off the enables of every flag. A write to the entry in either cycle leaves it dirty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_clear_r <= 1'b0;
    end else begin
      wb_clear_r <= i_wb_take && !(i_place_fire && (i_l1_row == i_wb_row))
                    && !(i_commit && (i_commit_row == i_wb_row));
    end
  end

  always_ff @(posedge i_clk) begin
    wb_clear_row_r <= i_wb_row;
  end

  // Take a field commit to the pin and dirty flags a cycle late. The commit settles after the
  // lookup's bank choice, and decoding it to every entry's flags in that cycle missed the clock.
  // Its pin only drops, which is safe a cycle late, and the checks that read the dirty flag
  // count the commit on its way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_flag_r <= 1'b0;
    else commit_flag_r <= i_commit;
  end

  always_ff @(posedge i_clk) begin
    commit_flag_row_r  <= i_commit_row;
    commit_flag_last_r <= i_commit_last;
  end

  // Count a commit still on its way to the flags as a change of the entry that a write-back ends
  assign commit_at_wb_done = commit_flag_r && (commit_flag_row_r == i_wb_done_row);

  // Reserve a way from the start of its write-back for a miss, so writes and locks of the entry
  // wait and cannot dirty it again. The mark stays after a write-back that left the entry clean,
  // and every mark of the set goes when a miss there claims a way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      for (int row = 0; row < META_ENTRIES; row++) begin
        if (i_wb_done && (i_wb_done_row == ROW_W'(row))
            && (i_wb_done_error || dirty_r[row] || commit_at_wb_done)) begin
          reserved_r[row] <= 1'b0;
        end
      end
      if (i_wb_take && i_wb_reserve) reserved_r[i_wb_row] <= 1'b1;
      if (i_alloc) begin
        for (int way = 0; way < WAYS; way++) reserved_r[{l1_set, 2'(way)}] <= 1'b0;
      end
      if (i_inval) reserved_r <= '0;
    end
  end

  // Entry flags, with the later statements taking priority
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dirty_r <= '0;
      lock_r <= '0;
      claim_r <= '0;
      pinned_r <= '0;
      wb_busy_r <= '0;
      wb_failed_r <= '0;
      for (int set = 0; set < SETS; set++) plru_r[set] <= '0;
    end else begin
      if (wb_clear_r) dirty_r[wb_clear_row_r] <= 1'b0;

      // Keep an entry resident while its write-back runs, and dirty again if it failed. Each
      // entry tests its own valid flag, so no flag is read through the row mux.
      if (i_wb_take) wb_busy_r[i_wb_row] <= 1'b1;
      for (int row = 0; row < META_ENTRIES; row++) begin
        if (i_wb_done && (i_wb_done_row == ROW_W'(row))) begin
          wb_busy_r[row]   <= 1'b0;
          wb_failed_r[row] <= i_wb_done_error && valid_r[row];
          if (i_wb_done_error && valid_r[row]) dirty_r[row] <= 1'b1;
        end
      end

      // Update recency, pins and dirty state. A placement pins its entry a cycle late, with
      // its header write, so the placement outcome stays off the enables of every flag. A
      // commit comes first, so the pin of a placement in the same cycle stands.
      if (i_served) plru_r[l1_set] <= plru_touch(plru_r[l1_set], l1_way);
      if (commit_flag_r) begin
        pinned_r[commit_flag_row_r] <= !commit_flag_last_r;
        dirty_r[commit_flag_row_r]  <= 1'b1;
      end
      if (hdr_place_we_r) begin
        pinned_r[hdr_place_row_r] <= 1'b1;
        dirty_r[hdr_place_row_r]  <= 1'b1;
      end

      // Set the lock of a lock lookup
      if (i_lock_set) lock_r[i_l1_row] <= 1'b1;

      // Claim the victim way of a new miss
      if (i_alloc) begin
        claim_r[o_victim_row] <= 1'b1;
        valid_r[o_victim_row] <= 1'b0;
        dirty_r[o_victim_row] <= 1'b0;
      end

      // Install a fill, and give back the way of a failed one at once
      if (i_install) begin
        if (i_inst_error) begin
          claim_r[i_inst_row] <= 1'b0;
        end else begin
          valid_r[i_inst_row] <= 1'b1;
          dirty_r[i_inst_row] <= 1'b0;
        end
      end
      if (i_release) claim_r[i_release_row] <= 1'b0;

      // Unlock, with or without a new entry
      if (i_unlock_clear) begin
        lock_r[i_unlock_row] <= 1'b0;
        if (i_unlock_write) dirty_r[i_unlock_row] <= 1'b1;
      end

      if (i_inval) begin
        valid_r <= '0;
        dirty_r <= '0;
        wb_failed_r <= '0;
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
      hdr_place_we_r  <= i_place_fire;
      hdr_commit_we_r <= commit_hdr_we;
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_place_row_r  <= i_l1_row;
    hdr_place_r      <= i_place_hdr;
    hdr_commit_row_r <= i_commit_row;
    hdr_commit_r     <= commit_hdr;
  end

  // Tags, headers and access counts; a fill or an unlock overrides a held write to its row
  always_ff @(posedge i_clk) begin
    if (hdr_place_we_r) hdr_r[hdr_place_row_r] <= hdr_place_r;
    if (hdr_commit_we_r) hdr_r[hdr_commit_row_r] <= hdr_commit_r;
    if (i_served) access_r[i_l1_row] <= count_up(access_r[i_l1_row]);
    if (i_install && !i_inst_error) begin
      tag_r[i_inst_row] <= i_inst_page[PAGE_BITS-1:SET_W];
      hdr_r[i_inst_row] <= i_inst_hdr;
      access_r[i_inst_row] <= '0;
    end
    if (i_unlock_we) begin
      hdr_r[i_unlock_row] <= i_unlock_hdr;
      access_r[i_unlock_row] <= '0;
    end
  end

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

`ifndef SYNTHESIS
  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !pinned_r[o_victim_row] && !lock_r[o_victim_row] && !claim_r[o_victim_row])
  else $error("pinned, locked or claimed way chosen as victim");
  a_victim_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !(valid_r[o_victim_row] && dirty_r[o_victim_row]) && !wb_busy_r[o_victim_row]
    && !wb_failed_r[o_victim_row])
  else $error("dirty way or way with a write-back chosen as victim");
  a_clean_ok_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clean_ok |-> clean_ok_now)
  else $error("write-back request granted for an entry that no longer needs it");
  a_clean_gone_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clean_gone |-> !clean_ok_now)
  else $error("write-back request dropped for an entry that still needs it");
  a_flush_busy_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_busy == wb_busy_r[i_flush_row])
  else $error("flush walk saw a stale write-back flag");
  a_wb_take_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_take |-> !wb_busy_r[i_wb_row])
  else $error("second write-back of an entry while one runs");
  a_retry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retry_take |-> retry_wait_r == '0)
  else $error("automatic retry before its interval ended");
  a_alloc_fail_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_fail |-> o_set_failed && o_set_tried && !i_alloc)
  else $error("miss ended as failed without a failed try of its set");
  a_wb_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> wb_busy_r[i_wb_done_row])
  else $error("write-back finished for an entry without one");
  a_pin_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> pinned_r[i_commit_row])
  else $error("pin released twice");
  a_late_rows_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_place_we_r && hdr_commit_we_r |-> hdr_place_row_r != hdr_commit_row_r)
  else $error("two late header writes to one entry");
  a_one_row_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_place_fire && i_commit |-> i_l1_row != i_commit_row)
  else $error("placement and field commit on one entry");
  a_release_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> claim_r[i_release_row] && valid_r[i_release_row])
  else $error("way given back that no good fill claimed");
  a_lock_row_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_whole_lock |-> valid_r[i_whole_read_row] && lock_r[i_whole_read_row])
  else $error("lock grant read of an entry that is not locked");
`endif

endmodule
