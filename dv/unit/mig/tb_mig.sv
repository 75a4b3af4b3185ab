// Migration engine testbench

module tb_mig;
  import imc_pkg::*;

  localparam int unsigned PAGES = 64;
  localparam int unsigned UNPACK_PAGES = 12;
  localparam int unsigned DONE_PAGE = 13;
  localparam int unsigned EMPTY_PAGE = 14;
  localparam int unsigned FULL_FIRST = 28;
  localparam int unsigned RESERVE = 8;
  localparam addr_t META_BASE = 40'h20_0000_0000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned FRESH_FIRST = 5000;
  localparam int unsigned GRACE_CYCLES = 20;
  localparam int unsigned BASES = 64;
  localparam int unsigned BASE_GRACE_CYCLES = 6;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  cmd_args_t cmd_args;
  region_t [7:0] regions;
  logic init_start;
  logic init_busy;
  logic init_done;
  logic init_error;
  logic walk_start;
  logic walk_busy;
  logic walk_done;
  logic walk_error;
  logic commit_start;
  logic commit_busy;
  logic commit_done;
  logic commit_error;
  logic page_op_start;
  logic page_op_busy;
  logic page_op_done;
  logic page_op_error;
  logic unpack_valid;
  page_t unpack_page;
  logic unpack_ready;
  logic evict_valid;
  page_t evict_page;
  header_t evict_header;
  logic [15:0] evict_access;
  logic hot_valid;
  page_t hot_page;
  logic lock_req_valid;
  logic lock_req_slot;
  page_t lock_req_page;
  logic lock_req_ready;
  logic lock_gnt_valid;
  logic lock_gnt_error;
  logic lock_gnt_slot;
  entry_t lock_gnt_entry;
  logic unlock_valid;
  logic unlock_slot;
  page_t unlock_page;
  logic unlock_write;
  entry_t unlock_entry;
  logic unlock_ready;
  logic inval_req;
  logic inval_done;
  logic claim_valid;
  logic [COUNT_W-1:0] claim_count;
  logic [COUNT_W-1:0] claim_present;
  logic claim_full;
  logic claim_gnt;
  logic take;
  logic take_valid;
  chunk_t take_chunk;
  logic release_valid;
  logic [COUNT_W-1:0] release_count;
  logic free_valid;
  chunk_t free_chunk;
  logic free_ready;
  logic comp_valid;
  comp_req_t comp;
  logic comp_ready;
  logic comp_rsp_valid;
  comp_rsp_t comp_rsp;
  logic comp_rsp_ready;
  logic ar_valid;
  dn_ar_t ar;
  logic ar_ready;
  logic [1:0] r_valid;
  id_t [1:0] r_id;
  data_t [1:0] r_data;
  logic [1:0] r_error;
  logic w_valid;
  dn_w_t w;
  logic w_ready;
  logic b_valid;
  dn_b_t b;
  err_report_t err;
  logic unpack_pulse;
  logic pack_pulse;
  logic repack_pulse;
  logic [63:0] base_usable;
  logic [63:0] base_retiring;
  logic base_loaded;
  logic ref_inc_valid;
  logic [BASE_IDX_W-1:0] ref_inc_idx;
  logic [1:0] ref_dec_valid;
  logic [1:0][BASE_IDX_W-1:0] ref_dec_idx;

  imc_mig u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_cmd_args(cmd_args),
    .i_active_regions(regions),
    .i_init_start(init_start),
    .o_init_busy(init_busy),
    .o_init_done(init_done),
    .o_init_error(init_error),
    .i_walk_start(walk_start),
    .o_walk_busy(walk_busy),
    .o_walk_done(walk_done),
    .o_walk_error(walk_error),
    .i_commit_start(commit_start),
    .o_commit_busy(commit_busy),
    .o_commit_done(commit_done),
    .o_commit_error(commit_error),
    .i_page_op_start(page_op_start),
    .o_page_op_busy(page_op_busy),
    .o_page_op_done(page_op_done),
    .o_page_op_error(page_op_error),
    .i_unpack_valid(unpack_valid),
    .i_unpack_page(unpack_page),
    .o_unpack_ready(unpack_ready),
    .i_evict_valid(evict_valid),
    .i_evict_page(evict_page),
    .i_evict_header(evict_header),
    .i_evict_access(evict_access),
    .i_hot_valid(hot_valid),
    .i_hot_page(hot_page),
    .o_lock_req_valid(lock_req_valid),
    .o_lock_req_slot(lock_req_slot),
    .o_lock_req_page(lock_req_page),
    .i_lock_req_ready(lock_req_ready),
    .i_lock_gnt_valid(lock_gnt_valid),
    .i_lock_gnt_error(lock_gnt_error),
    .i_lock_gnt_slot(lock_gnt_slot),
    .i_lock_gnt_entry(lock_gnt_entry),
    .o_unlock_valid(unlock_valid),
    .o_unlock_slot(unlock_slot),
    .o_unlock_page(unlock_page),
    .o_unlock_write(unlock_write),
    .o_unlock_entry(unlock_entry),
    .i_unlock_ready(unlock_ready),
    .o_inval_req(inval_req),
    .i_inval_done(inval_done),
    .o_claim_valid(claim_valid),
    .o_claim_count(claim_count),
    .o_claim_present(claim_present),
    .o_claim_full(claim_full),
    .i_claim_gnt(claim_gnt),
    .o_take(take),
    .i_take_valid(take_valid),
    .i_take_chunk(take_chunk),
    .o_release_valid(release_valid),
    .o_release_count(release_count),
    .o_free_valid(free_valid),
    .o_free_chunk(free_chunk),
    .i_free_ready(free_ready),
    .o_comp_valid(comp_valid),
    .o_comp(comp),
    .i_comp_ready(comp_ready),
    .i_comp_rsp_valid(comp_rsp_valid),
    .i_comp_rsp(comp_rsp),
    .o_comp_rsp_ready(comp_rsp_ready),
    .o_ar_valid(ar_valid),
    .o_ar(ar),
    .i_ar_ready(ar_ready),
    .i_r_valid(r_valid),
    .i_r_id(r_id),
    .i_r_data(r_data),
    .i_r_error(r_error),
    .o_w_valid(w_valid),
    .o_w(w),
    .i_w_ready(w_ready),
    .i_b_valid(b_valid),
    .i_b(b),
    .o_err(err),
    .o_unpack(unpack_pulse),
    .o_pack(pack_pulse),
    .o_repack(repack_pulse),
    .i_base_usable(base_usable),
    .i_base_retiring(base_retiring),
    .i_base_loaded(base_loaded),
    .o_ref_inc_valid(ref_inc_valid),
    .o_ref_inc_idx(ref_inc_idx),
    .o_ref_dec_valid(ref_dec_valid),
    .o_ref_dec_idx(ref_dec_idx)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Reference pages, line data and the failures to inject
  entry_t meta[PAGES];
  data_t golden[PAGES][PAGE_LINES];
  int slot_owner[logic [ADDR_W+1:0]];
  bit fail_read[logic [ADDR_W+1:0]];
  bit fail_write[addr_t];
  bit read_failed[PAGES][PAGE_LINES];
  data_t dram[addr_t];
  int block_writes[addr_t];
  strb_t block_strb[addr_t];
  bit locked[PAGES];
  bit fill_fails[PAGES];
  int refusals;
  int visits[PAGES];
  int entry_writes[PAGES];
  bit freed[chunk_t];
  bit expect_free[chunk_t];
  bit init_written[addr_t];
  bit taken[chunk_t];

  // Base-line cache model, with entry state set by the test and reference counts that
  // follow the engine's takes and releases
  logic [63:0] base_valid_m;
  logic [63:0] base_retiring_m;
  int ref_count[BASES];
  int ref_takes[BASES];
  int ref_releases[BASES];
  int retire_drain[BASES];
  int double_releases;
  int base_codes;
  bit selected[PAGES];
  logic [BASE_IDX_W-1:0] selected_idx[PAGES];
  int selected_cycle[PAGES];
  bit expect_base[PAGES];
  logic [BASE_IDX_W-1:0] expect_base_idx[PAGES];
  bit granted[PAGES];
  bit comp_seen[PAGES];
  int unlock_cycle[PAGES];
  bit base_race;
  int errors;
  int read_faults;
  int code_faults;
  int planted;
  int write_faults;
  int reports_read;
  int reports_write;
  int unpacks;
  int packs;
  int repacks;
  int unpack_pulses;
  int pack_pulses;
  int repack_pulses;
  int poisoned_by_write;
  int cycle;
  bit inject_read_faults;
  bit inject_write_faults;
  bit hold_locks;

  // Paths taken, for the summary
  int both_slots;
  int both_ports;
  int merges;
  int comp_stalls;
  int held_reports;
  always @(posedge clk) begin
    if (u_dut.u_lines.buf_valid && u_dut.u_lines.buf_error && u_dut.u_lines.b_valid_r
        && u_dut.u_lines.b_r.resp[1])
      held_reports++;
    if (u_dut.slot_active == 2'b11) both_slots++;
    if (r_valid == 2'b11) both_ports++;
    if (u_dut.u_queue.in_accept && u_dut.u_queue.in_merge) merges++;
    if (u_dut.u_queue.unpack_take && u_dut.u_queue.unpack_merge) merges++;
    if (comp_rsp_valid && !comp_rsp_ready) comp_stalls++;
    if (rst_n && unpack_pulse) unpack_pulses++;
    if (rst_n && pack_pulse) pack_pulses++;
    if (rst_n && repack_pulse) repack_pulses++;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Compressor stand-in: the code follows from the data, the bytes are the line cut
  // to the code's length
  function automatic logic [3:0] code_of(data_t data);
    logic [3:0] table_codes[8];
    table_codes = '{
        CODE_REPEAT,
        CODE_B8D1,
        CODE_B8D2,
        CODE_B8D4,
        CODE_B4D1,
        CODE_B4D2,
        CODE_B2D1,
        CODE_RAW
    };
    code_of = (data == '0) ? CODE_ZERO : table_codes[data[2:0]];
  endfunction

  // With a base, some lines take a BASE code instead, picked from other bits of the data
  function automatic logic [3:0] code_with_base(data_t data, bit base);
    logic [3:0] base_codes[3];
    base_codes = '{CODE_BASE1, CODE_BASE2, CODE_BASE3};
    if (base && data != '0 && data[5]) code_with_base = base_codes[data[7:6]%3];
    else code_with_base = code_of(data);
  endfunction

  function automatic data_t encode(data_t data, logic [3:0] code);
    int length;
    length = code_bytes(code);
    encode = '0;
    for (int byte_index = 0; byte_index < length; byte_index++) begin
      encode[8*byte_index+:8] = data[8*byte_index+:8];
    end
  endfunction

  function automatic data_t random_line();
    for (int word = 0; word < DATA_W / 32; word++) random_line[32*word+:32] = $urandom;
    if (random_line == '0) random_line[0] = 1'b1;
  endfunction

  function automatic logic [ADDR_W+1:0] slot_key(entry_t entry, int line);
    field_t field;
    field = entry.field[line];
    slot_key = {
      ADDR_W'({entry.ptr[field.offset[7:5]], field.offset[4:2], 6'b0}), field.offset[1:0]
    };
  endfunction

  // Record which line owns each stored slot of an entry
  task automatic register_slots(int page);
    for (int line = 0; line < PAGE_LINES; line++) begin
      if (code_granules(meta[page].field[line].code) != 0) begin
        slot_owner[slot_key(meta[page], line)] = page * PAGE_LINES + line;
      end
    end
  endtask

  // Build a page: 0 random packed with dead granules, 1 full, 2 all zero, 3 unpacked, 4 random
  // packed and padded with dead granules to eight chunks, as a page a write finds full
  int old_next = 100;
  bit built[PAGES];
  task automatic make_page(int page, int shape);
    int granule;
    int dead;
    entry_t entry;
    // Chunks and the base of a page built again leave the accounting
    if (built[page]) begin
      for (int index = 0; index < PAGE_CHUNKS; index++) begin
        if (index < meta[page].header.chunks) taken.delete(meta[page].ptr[index]);
      end
      if (meta[page].header.base_valid) ref_count[meta[page].header.base_idx]--;
    end
    built[page] = 1'b1;
    entry = '0;
    // A random packed page starts with a dead granule, so a repack has one to reclaim
    granule = (shape == 0 || shape == 4) ? 1 : 0;
    dead = granule;
    for (int line = 0; line < PAGE_LINES; line++) begin
      int pick;
      logic [3:0] code;
      int size;
      pick = $urandom_range(11);
      code = (pick < 2) ? CODE_ZERO : (pick < 3) ? CODE_REPEAT : (pick < 5) ? CODE_B8D1
             : (pick < 6) ? CODE_B4D2 : (pick < 10) ? CODE_RAW : CODE_POISON;
      if ((shape == 0 || shape == 4) && line == 5) code = CODE_POISON;
      if (shape == 1) code = CODE_RAW;
      if (shape == 2) code = CODE_ZERO;
      if (shape == 3) code = ($urandom_range(15) == 0) ? CODE_POISON : CODE_RAW;
      size = code_granules(code);
      golden[page][line] = (code == CODE_ZERO) ? '0 : random_line();
      if (shape == 3 && $urandom_range(7) == 0) golden[page][line] = '0;
      if ((shape == 0 || shape == 4) && size != 0 && $urandom_range(
              7
          ) == 0 && granule % 4 == 0) begin
        granule += 1;
        dead += 1;
      end
      if (size != 0 && (granule % 4) + size > 4) begin
        dead += 4 - granule % 4;
        granule = (granule + 3) / 4 * 4;
      end
      entry.field[line].code = code;
      if (shape == 3) begin
        entry.field[line].offset = OFFSET_W'(4 * line);
      end else begin
        entry.field[line].offset = (size == 0) ? '0 : OFFSET_W'(granule);
        granule += size;
      end
    end
    if (shape == 4) begin
      if (granule > PAGE_GRANULES) $fatal(1, "random page %0d takes more than eight chunks", page);
      dead += PAGE_GRANULES - granule;
      granule = PAGE_GRANULES;
    end
    if (shape == 3) begin
      entry.header.state  = PAGE_UNPACKED;
      entry.header.chunks = COUNT_W'(PAGE_CHUNKS);
      entry.header.bump   = BUMP_W'(PAGE_GRANULES);
    end else begin
      entry.header.chunks = COUNT_W'((granule + 31) / 32);
      entry.header.bump   = BUMP_W'(granule);
      entry.header.dead   = DEAD_W'(dead);
    end
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      if (index < entry.header.chunks) begin
        entry.ptr[index] = chunk_t'(old_next);
        old_next++;
      end else begin
        entry.ptr[index] = '0;
      end
    end
    if (old_next >= FRESH_FIRST) $fatal(1, "old chunk numbers run into fresh ones");
    meta[page] = entry;
    register_slots(page);
  endtask

  // Mark some stored lines of a page to fail on their next read
  task automatic mark_read_faults(int page, int one_in);
    for (int line = 0; line < PAGE_LINES; line++) begin
      if (code_granules(meta[page].field[line].code) != 0 && $urandom_range(one_in - 1) == 0) begin
        fail_read[slot_key(meta[page], line)] = 1'b1;
      end
    end
  endtask

  // Expected entry after a pack of the old entry into the new entry's chunks
  function automatic entry_t expect_pack(int page, entry_t old, entry_t now, output entry_t placed);
    int bump;
    int dead;
    entry_t expected;
    expected = '0;
    bump = 0;
    dead = 0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      logic [3:0] code;
      int size;
      if (old.field[line].code == CODE_POISON || read_failed[page][line]) begin
        expected.field[line].code = CODE_POISON;
        continue;
      end
      if (old.field[line].code == CODE_ZERO) continue;
      code = code_with_base(golden[page][line], expect_base[page]);
      size = code_granules(code);
      expected.field[line].code = code;
      if (size == 0) continue;
      if (bump % 4 + size > 4) begin
        dead += 4 - bump % 4;
        bump = (bump + 3) / 4 * 4;
      end
      expected.field[line].offset = OFFSET_W'(bump);
      bump += size;
    end
    expected.header.state  = PAGE_PACKED;
    expected.header.bump   = BUMP_W'(bump);
    expected.header.chunks = COUNT_W'((bump + 31) / 32);
    if (expect_base[page] && expected.header.chunks != 0) begin
      expected.header.base_valid = 1'b1;
      expected.header.base_idx   = expect_base_idx[page];
    end
    expected.ptr = now.ptr;
    placed = expected;
    // Lines of a block whose write failed become POISON
    for (int line = 0; line < PAGE_LINES; line++) begin
      int size;
      size = code_granules(expected.field[line].code);
      if (size != 0 && fail_write.exists(slot_key(expected, line) >> 2)) begin
        expected.field[line] = '{code: CODE_POISON, offset: '0};
        dead += size;
        poisoned_by_write++;
      end
    end
    expected.header.dead = DEAD_W'(dead);
    return expected;
  endfunction

  // Check a new entry against the old one, the data written and the chunks taken
  task automatic check_entry(int page, entry_t old, entry_t now);
    bit [7:0] used_chunks;
    if (now.header.state == PAGE_UNPACKED) begin
      if (now.header.chunks != PAGE_CHUNKS || now.header.bump != PAGE_GRANULES
          || now.header.dead != 0 || now.header.base_valid) begin
        fail($sformatf("page %0d unpacked header %h", page, now.header));
      end
      for (int line = 0; line < PAGE_LINES; line++) begin
        addr_t addr;
        bit poison;
        addr = addr_t'({now.ptr[line/8], 3'(line % 8), 6'b0});
        poison = old.field[line].code == CODE_POISON || read_failed[page][line]
                 || fail_write.exists(addr);
        if (now.field[line].offset != OFFSET_W'(4 * line)
            || now.field[line].code != (poison ? CODE_POISON : CODE_RAW)) begin
          fail($sformatf("page %0d line %0d field %h", page, line, now.field[line]));
        end else if (!poison && (!dram.exists(addr) || dram[addr] != golden[page][line])) begin
          fail($sformatf("page %0d line %0d data differs", page, line));
        end
        if ((block_writes.exists(
                addr
            ) ? block_writes[addr] : 0) !=
                ((old.field[line].code == CODE_POISON || read_failed[page][line]) ? 0 : 1)) begin
          fail($sformatf("page %0d line %0d written %0d times", page, line, block_writes[addr]));
        end
      end
      used_chunks = 8'hFF;
    end else begin
      entry_t expected;
      entry_t placed;
      expected = expect_pack(page, old, now, placed);
      if (now.header != expected.header) begin
        fail($sformatf("page %0d packed header %h, expected %h", page, now.header, expected.header
             ));
      end
      for (int line = 0; line < PAGE_LINES; line++) begin
        if (now.field[line] != expected.field[line]) begin
          fail($sformatf(
               "page %0d line %0d field %h, expected %h",
               page,
               line,
               now.field[line],
               expected.field[line]
               ));
        end else if (code_granules(now.field[line].code) != 0) begin
          logic [ADDR_W+1:0] key;
          data_t stored;
          key = slot_key(now, line);
          stored = dram[key[ADDR_W+1:2]] >> (128 * key[1:0]);
          stored &= (~data_t'(0)) >> (128 * (4 - code_granules(now.field[line].code)));
          if (stored != encode(golden[page][line], now.field[line].code)) begin
            fail($sformatf("page %0d line %0d slot holds the wrong bytes", page, line));
          end
        end
      end
      // Every block with a slot is written once, with strobes on its slots only
      for (int block = 0; block < (int'(now.header.chunks) * 8); block++) begin
        addr_t addr;
        strb_t strobes;
        addr = addr_t'({now.ptr[block/8], 3'(block % 8), 6'b0});
        strobes = '0;
        for (int line = 0; line < PAGE_LINES; line++) begin
          if (code_granules(
                  placed.field[line].code
              ) != 0 && placed.field[line].offset[7:2] == 6'(block)) begin
            for (int granule = 0; granule < code_granules(placed.field[line].code); granule++) begin
              strobes[16*(placed.field[line].offset[1:0]+granule)+:16] = '1;
            end
          end
        end
        if (strobes != '0 && (!block_writes.exists(
                addr
            ) || block_writes[addr] != 1 || block_strb[addr] != strobes)) begin
          fail($sformatf("page %0d block %0d not written once with strobes %h", page, block, strobes
               ));
        end else if (strobes == '0 && block_writes.exists(addr)) begin
          fail($sformatf("page %0d block %0d holds no slot but was written", page, block));
        end
      end
      used_chunks = 8'((1 << now.header.chunks) - 1);
      if (now.header.chunks == 0 && now.header.base_valid) fail("page with no chunks holds a base");
    end
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      if (used_chunks[index] && !taken.exists(now.ptr[index])) begin
        fail($sformatf("page %0d pointer %0d is chunk %0d, never taken", page, index, now.ptr[index]
             ));
      end
    end
    for (int line = 0; line < PAGE_LINES; line++) read_failed[page][line] = 1'b0;
  endtask

  // Allocator model: claims against the free count, takes inside claims, frees after a
  // grace period
  int free_count;
  int claimed;
  // Chunk numbers stay fresh across a reset
  chunk_t next_chunk = chunk_t'(FRESH_FIRST);
  int grace_due[$];
  int claims_granted;
  always @(posedge clk) begin
    claim_gnt  <= 1'b0;
    free_ready <= ($urandom_range(3) != 0);
    if (!rst_n) begin
      claimed = 0;
      take_valid <= 1'b0;
    end else begin
      if (claim_valid && (claim_count != PAGE_CHUNKS || claim_present != 0)) begin
        fail($sformatf("claim of %0d with %0d present", claim_count, claim_present));
      end
      if (claim_valid && !claim_gnt && $urandom_range(
              3
          ) == 0 && free_count >= (claim_full ? 8 : int'(cfg.reserve) + 8)) begin
        claim_gnt <= 1'b1;
        free_count -= 8;
        claimed += 8;
        claims_granted++;
      end
      if (take && take_valid) begin
        taken[next_chunk] = 1'b1;
        next_chunk <= next_chunk + 1'b1;
        claimed--;
      end
      if (release_valid) begin
        claimed -= int'(release_count);
        free_count += int'(release_count);
      end
      if (claimed < 0) fail("chunks taken or released beyond the claims");
      take_valid <= ($urandom_range(3) != 0) && (claimed > (take && take_valid ? 1 : 0));
      if (free_valid && free_ready) begin
        if (freed.exists(free_chunk)) fail($sformatf("chunk %0d freed twice", free_chunk));
        if (!expect_free.exists(free_chunk)) begin
          fail($sformatf("chunk %0d freed but not an old chunk of a rewritten page", free_chunk));
        end
        freed[free_chunk] = 1'b1;
        grace_due.push_back(cycle + GRACE_CYCLES);
      end
      while (grace_due.size() != 0 && grace_due[0] <= cycle) begin
        void'(grace_due.pop_front());
        free_count++;
      end
    end
  end
  assign take_chunk = next_chunk;

  // A claim stays up until it is granted
  always @(posedge clk) begin
    if (rst_n && $past(claim_valid) && !$past(claim_gnt) && !claim_valid) begin
      fail("claim withdrawn before its grant");
    end
  end

  // An unpack's unlock of one page can be held back, so a request meets it after its decision
  bit stall_unlock;
  page_t stall_page;
  logic unlock_ready_random;
  logic unlock_held;
  assign unlock_held = stall_unlock && unlock_valid && (unlock_page == stall_page)
                       && (u_dut.slot_req[unlock_slot].kind == OP_UNPACK);
  assign unlock_ready = unlock_ready_random && !unlock_held;

  // Base state seen by the engine
  assign base_usable = base_valid_m & ~base_retiring_m;
  assign base_retiring = base_retiring_m;
  assign base_loaded = base_valid_m != '0;

  // Region of a page in the active table, the lowest index winning
  function automatic bit page_region(int page, output region_t found);
    found = '0;
    for (int index = 0; index < 8; index++) begin
      if (page >= int'(regions[index].first)
          && page < int'(regions[index].first) + int'(regions[index].count)) begin
        found = regions[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A retiring base leaves the cache once no reference has been held for a grace period
  int retirements;
  always @(posedge clk) begin
    if (!rst_n) begin
      base_valid_m <= '0;
      base_retiring_m <= '0;
      for (int index = 0; index < BASES; index++) retire_drain[index] = 0;
    end else begin
      for (int index = 0; index < BASES; index++) begin
        if (base_retiring_m[index] && ref_count[index] == 0) retire_drain[index]++;
        else retire_drain[index] = 0;
        if (retire_drain[index] >= BASE_GRACE_CYCLES) begin
          base_valid_m[index] <= 1'b0;
          base_retiring_m[index] <= 1'b0;
          retire_drain[index] = 0;
          retirements++;
        end
      end
    end
  end

  // No page and no operation ever uses a base that has left the cache
  always @(negedge clk) begin
    if (rst_n) begin
      for (int page = 0; page < PAGES; page++) begin
        if (meta[page].header.base_valid && !base_valid_m[meta[page].header.base_idx]) begin
          fail($sformatf(
               "page %0d holds base %0d, which is not loaded", page, meta[page].header.base_idx));
        end
        if (selected[page] && !base_valid_m[selected_idx[page]]) begin
          fail($sformatf(
               "operation on page %0d uses base %0d, which is not loaded", page, selected_idx[page]
               ));
        end
      end
    end
  end

  // Reference counts equal the entries that hold each base plus the selections in flight
  task automatic check_refs();
    int expected[BASES];
    for (int index = 0; index < BASES; index++) expected[index] = 0;
    for (int page = 0; page < PAGES; page++) begin
      if (meta[page].header.base_valid) expected[meta[page].header.base_idx]++;
      if (selected[page]) expected[selected_idx[page]]++;
    end
    for (int index = 0; index < BASES; index++) begin
      if (ref_count[index] != expected[index]) begin
        fail($sformatf(
             "base %0d has %0d references from takes and releases, pages hold %0d",
             index,
             ref_count[index],
             expected[index]
             ));
      end
    end
  endtask

  // Take a reference for the deciding slot and check it against the model
  task automatic take_ref();
    int slot;
    int page;
    slot = u_dut.slot_ref_inc[1] ? 1 : 0;
    page = int'(u_dut.slot_req[slot].page);
    if (u_dut.slot_ref_inc == 2'b11) fail("both slots took a base reference");
    if (!locked[page] || !granted[page]) begin
      fail($sformatf("base taken for page %0d outside its lock", page));
    end
    if (comp_seen[page]) fail($sformatf("base taken for page %0d after its first line", page));
    if (selected[page]) fail($sformatf("second base taken for page %0d", page));
    if (!base_usable[ref_inc_idx]) begin
      fail($sformatf("base %0d taken while it is not usable", ref_inc_idx));
    end
    selected[page] = 1'b1;
    selected_idx[page] = ref_inc_idx;
    selected_cycle[page] = cycle;
    ref_count[ref_inc_idx]++;
    ref_takes[ref_inc_idx]++;
  endtask

  // Check the releases of an unlock against the old entry's base and an unused selection
  task automatic release_refs(bit unlocking, int page, entry_t old, entry_t now, bit write);
    int expected[$];
    int seen[$];
    if (unlocking) begin
      if (write && old.header.base_valid) expected.push_back(int'(old.header.base_idx));
      if (selected[page] && !(write && now.header.base_valid)) begin
        expected.push_back(int'(selected_idx[page]));
      end
      if (write && now.header.base_valid
          && (!selected[page] || now.header.base_idx != selected_idx[page])) begin
        fail($sformatf(
             "page %0d written with base %0d that it did not take", page, now.header.base_idx));
      end
      if (write && now.header.state == PAGE_PACKED) begin
        // A retirement timed against the decision leaves either outcome open
        if (base_race) begin
          expect_base[page] = selected[page];
          expect_base_idx[page] = selected_idx[page];
        end
        if (selected[page] != expect_base[page]
            || (selected[page] && selected_idx[page] != expect_base_idx[page])) begin
          fail($sformatf(
               "page %0d packed with base %0d/%0d, expected %0d/%0d",
               page,
               selected[page],
               selected_idx[page],
               expect_base[page],
               expect_base_idx[page]
               ));
        end
      end
      if (write && now.header.state == PAGE_UNPACKED && selected[page]) begin
        fail($sformatf("unpack of page %0d took a base", page));
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (ref_dec_valid[port]) seen.push_back(int'(ref_dec_idx[port]));
    end
    expected.sort();
    seen.sort();
    if (expected != seen) begin
      fail($sformatf("page %0d released bases %p, expected %p", page, seen, expected));
    end
    if (seen.size() == 2) double_releases++;
    foreach (seen[index]) begin
      ref_count[seen[index]]--;
      ref_releases[seen[index]]++;
      if (ref_count[seen[index]] < 0) fail($sformatf("base %0d released below zero", seen[index]));
    end
    if (unlocking) selected[page] = 1'b0;
  endtask

  // Metadata cache model: a lock slot per operation slot, and the entry table
  int gnt_delay[2];
  page_t gnt_page[2];
  always @(posedge clk) begin
    lock_req_ready <= ($urandom_range(2) != 0) && !hold_locks;
    unlock_ready_random <= ($urandom_range(2) != 0);
    lock_gnt_valid <= 1'b0;
    lock_gnt_error <= 1'b0;
    if (!rst_n) begin
      gnt_delay = '{-1, -1};
      for (int page = 0; page < PAGES; page++) begin
        locked[page]   = 1'b0;
        selected[page] = 1'b0;
      end
      for (int index = 0; index < BASES; index++) ref_count[index] = 0;
    end else begin
      bit unlocking;
      if (ref_inc_valid) take_ref();
      else if (u_dut.slot_ref_inc != '0) fail("slot base take does not reach the port");
      unlocking = unlock_valid && unlock_ready;
      release_refs(unlocking, int'(unlock_page), meta[unlock_page], unlock_entry,
                   unlocking && unlock_write);
      for (int slot = 0; slot < 2; slot++) begin
        if (gnt_delay[slot] > 0) gnt_delay[slot]--;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (gnt_delay[slot] == 0) begin
          gnt_delay[slot] = -1;
          // A failed fill refuses the lock and leaves the page unlocked
          if (fill_fails[gnt_page[slot]]) begin
            locked[gnt_page[slot]] = 1'b0;
            refusals++;
          end else begin
            granted[gnt_page[slot]] = 1'b1;
          end
          lock_gnt_error <= fill_fails[gnt_page[slot]];
          lock_gnt_valid <= 1'b1;
          lock_gnt_slot  <= 1'(slot);
          lock_gnt_entry <= meta[gnt_page[slot]];
          break;
        end
      end
      if (lock_req_valid && lock_req_ready) begin
        if (gnt_delay[lock_req_slot] >= 0) fail("second lock request of one slot");
        if (locked[lock_req_page]) fail($sformatf("page %0d locked twice", lock_req_page));
        if (lock_req_page >= PAGES) fail($sformatf("lock of page %0d", lock_req_page));
        locked[lock_req_page] = 1'b1;
        visits[lock_req_page]++;
        granted[lock_req_page]   = 1'b0;
        comp_seen[lock_req_page] = 1'b0;
        // The region's base is expected when it is usable as the lock is taken
        begin
          region_t found;
          bit hit;
          hit = page_region(int'(lock_req_page), found);
          expect_base[lock_req_page] = hit && found.base_enable && base_usable[found.base_idx];
          expect_base_idx[lock_req_page] = found.base_idx;
        end
        gnt_delay[lock_req_slot] = $urandom_range(6, 1);
        gnt_page[lock_req_slot]  = lock_req_page;
      end
      if (unlock_valid && unlock_ready) begin
        if (!locked[unlock_page])
          fail($sformatf("unlock of page %0d that is not locked", unlock_page));
        locked[unlock_page] = 1'b0;
        unlock_cycle[unlock_page] = cycle;
        if (unlock_write) begin
          entry_t old;
          old = meta[unlock_page];
          check_entry(unlock_page, old, unlock_entry);
          if (unlock_entry.header.state == PAGE_UNPACKED) unpacks++;
          else if (old.header.state == PAGE_UNPACKED) packs++;
          else repacks++;
          for (int index = 0; index < PAGE_CHUNKS; index++) begin
            if (index < old.header.chunks) expect_free[old.ptr[index]] = 1'b1;
          end
          meta[unlock_page] = unlock_entry;
          entry_writes[unlock_page]++;
          register_slots(unlock_page);
        end
      end
    end
  end

  // Compressor model: four stages that move together, lines checked against the reference
  comp_rsp_t comp_pipe[4];
  logic [3:0] comp_pipe_valid;
  int comp_last_line[2];
  logic comp_advance;
  logic comp_accept_random;
  assign comp_advance = !comp_pipe_valid[3] || comp_rsp_ready;
  assign comp_ready = comp_advance && comp_accept_random;
  assign comp_rsp_valid = comp_pipe_valid[3];
  assign comp_rsp = comp_pipe[3];
  always @(posedge clk) begin
    comp_accept_random <= ($urandom_range(5) != 0);
    if (!rst_n) begin
      comp_pipe_valid <= '0;
      comp_last_line = '{-1, -1};
    end else if (comp_advance) begin
      comp_pipe_valid <= {comp_pipe_valid[2:0], comp_valid && comp_ready};
      for (int stage = 3; stage > 0; stage--) comp_pipe[stage] <= comp_pipe[stage-1];
      if (comp_valid && comp_ready) begin
        comp_rsp_t rsp;
        int slot;
        slot = comp.tag[TAG_W-1];
        if (comp.src != SRC_MIG || comp.line != comp.tag[LINE_W-1:0]) begin
          fail("compressor request with wrong source or tag");
        end
        if (comp.base_valid != selected[comp.page]
            || (comp.base_valid && comp.base_idx != selected_idx[comp.page])) begin
          fail($sformatf(
               "page %0d line %0d reached the compressor with base %0d/%0d",
               comp.page,
               comp.line,
               comp.base_valid,
               comp.base_idx
               ));
        end
        comp_seen[comp.page] = 1'b1;
        if (!locked[comp.page] || !granted[comp.page]) begin
          fail($sformatf("page %0d compressed while the engine does not hold it", comp.page));
        end
        if (comp.data != golden[comp.page][comp.line]) begin
          fail($sformatf(
               "page %0d line %0d reached the compressor with wrong data", comp.page, comp.line));
        end
        if (int'(comp.line) <= comp_last_line[slot] && u_dut.slot_req[slot].page == comp.page) begin
          fail($sformatf(
               "slot %0d sent line %0d after line %0d", slot, comp.line, comp_last_line[slot]));
        end
        comp_last_line[slot] = int'(comp.line);
        rsp.src = comp.src;
        rsp.tag = comp.tag;
        rsp.page = comp.page;
        rsp.line = comp.line;
        rsp.code = code_with_base(comp.data, comp.base_valid);
        if (rsp.code >= CODE_BASE1 && rsp.code <= CODE_BASE3) base_codes++;
        rsp.data = encode(comp.data, rsp.code);
        rsp.base_valid = comp.base_valid;
        rsp.base_idx = comp.base_idx;
        comp_pipe[0] <= rsp;
      end
    end
  end

  // Line order restarts with every operation of a slot
  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (u_dut.slot_start[slot]) comp_last_line[slot] = -1;
    end
  end

  // Downstream model with the decompressor's two ports
  typedef struct {
    int due;
    int port;
    id_t id;
    data_t data;
    logic error;
  } read_rsp_t;
  typedef struct {
    int   due;
    id_t  id;
    logic error;
  } write_rsp_t;
  read_rsp_t reads[$];
  read_rsp_t expand_first;
  read_rsp_t expand_second;
  logic [1:0] expand_valid;
  write_rsp_t writes[$];
  bit align_errors;
  int error_r_cycle;
  int align_delay = 3;
  bit read_busy[id_t];

  always @(posedge clk) begin
    ar_ready <= ($urandom_range(4) != 0);
    w_ready  <= ($urandom_range(4) != 0);
    r_valid  <= '0;
    b_valid  <= 1'b0;
    if (!rst_n) begin
      expand_valid <= '0;
      reads.delete();
      writes.delete();
      read_busy.delete();
    end else begin
      if (ar_valid && ar_ready) begin
        logic [ADDR_W+1:0] key;
        read_rsp_t rsp;
        key = {ar.addr, ar.ctx.gran};
        if (ar.id[7:5] != 3'b111) fail($sformatf("migration read with ID %h", ar.id));
        if (read_busy.exists(ar.id)) fail($sformatf("second read on ID %h", ar.id));
        read_busy[ar.id] = 1'b1;
        rsp.due = cycle + $urandom_range(40, 4);
        rsp.port = 0;
        rsp.id = ar.id;
        rsp.error = 1'b0;
        rsp.data = '0;
        if (!slot_owner.exists(key)) begin
          fail($sformatf("read of %h granule %0d that holds no line", ar.addr, ar.ctx.gran));
        end else begin
          int owner;
          owner = slot_owner[key];
          if (!locked[owner/PAGE_LINES] || !granted[owner/PAGE_LINES]) begin
            fail($sformatf("read of page %0d, which the engine does not hold", owner / PAGE_LINES));
          end
          rsp.data  = golden[owner/PAGE_LINES][owner%PAGE_LINES];
          rsp.error = fail_read.exists(key) && inject_read_faults;
          if (rsp.error) begin
            read_faults++;
            read_failed[owner/PAGE_LINES][owner%PAGE_LINES] = 1'b1;
          end
          // A line with an invalid code owns no slot and is never read
          if (!code_is_valid(ar.ctx.code))
            fail($sformatf("read of %h for an invalid code", ar.addr));
          rsp.port = (ar.ctx.code == CODE_RAW || rsp.error) ? 0 : 1;
          if (ar.ctx.code != meta[owner/PAGE_LINES].field[owner%PAGE_LINES].code) begin
            fail("read context carries the wrong code");
          end
          if (ar.ctx.base_valid != meta[owner/PAGE_LINES].header.base_valid
              || (ar.ctx.base_valid && ar.ctx.base_idx != meta[owner/PAGE_LINES].header.base_idx))
          begin
            fail("read context carries the wrong base");
          end
        end
        reads.push_back(rsp);
      end
      // One line a cycle enters the decompressor; expanded lines leave port 1 two cycles later
      expand_valid[1] <= expand_valid[0];
      expand_second   <= expand_first;
      expand_valid[0] <= 1'b0;
      foreach (reads[index]) begin
        if (reads[index].due <= cycle) begin
          if (reads[index].port == 0) begin
            r_valid[0] <= 1'b1;
            r_id[0] <= reads[index].id;
            r_data[0] <= reads[index].data;
            r_error[0] <= reads[index].error;
            if (reads[index].error) error_r_cycle = cycle;
          end else begin
            expand_valid[0] <= 1'b1;
            expand_first <= reads[index];
          end
          read_busy.delete(reads[index].id);
          reads.delete(index);
          break;
        end
      end
      if (expand_valid[1]) begin
        r_valid[1] <= 1'b1;
        r_id[1] <= expand_second.id;
        r_data[1] <= expand_second.data;
        r_error[1] <= expand_second.error;
      end
      if (w_valid && w_ready) begin
        write_rsp_t rsp;
        if (w.id[7:1] != 7'b1101000 || w.strb == '0)
          fail("migration write with wrong ID or no strobe");
        if (w.len != 0 || !w.last) fail("migration write is not a single last beat");
        if (w.addr >= META_BASE) begin
          if (w.data != '0 || w.strb != '1) fail("INIT wrote data that is not zero");
          init_written[w.addr] = 1'b1;
        end else begin
          block_writes[w.addr]++;
          block_strb[w.addr] = w.strb;
          if (inject_write_faults && $urandom_range(19) == 0) fail_write[w.addr] = 1'b1;
        end
        if (!dram.exists(w.addr)) dram[w.addr] = random_line();
        for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
          if (w.strb[byte_index]) dram[w.addr][8*byte_index+:8] = w.data[8*byte_index+:8];
        end
        rsp.due = cycle + $urandom_range(30, 3);
        rsp.id = w.id;
        rsp.error = fail_write.exists(w.addr);
        if (rsp.error) write_faults++;
        writes.push_back(rsp);
      end
      // Responses leave in order per ID, and here in issue order
      // Aligned failed writes answer a few cycles after a failed line, so that the two
      // reports meet at the engine
      if (writes.size() != 0 && writes[0].due <= cycle && (!align_errors || !writes[0].error
          || (cycle - error_r_cycle) == align_delay || cycle > writes[0].due + 200)) begin
        align_delay = $urandom_range(6, 1);
        b_valid <= 1'b1;
        b.id <= writes[0].id;
        b.resp <= writes[0].error ? RESP_SLVERR : RESP_OKAY;
        void'(writes.pop_front());
      end
      if (err.valid) begin
        if (err.kind == ERR_MIG_READ) reports_read++;
        else if (err.kind == ERR_MIG_WRITE) reports_write++;
        else if (err.kind == ERR_CODE) code_faults++;
        else fail($sformatf("error kind %0d", err.kind));
      end
    end
  end

  // Invalidate handshake for INIT
  always @(posedge clk) inval_done <= inval_req && !inval_done && ($urandom_range(3) == 0);

  // Refusals and completions seen at each clock
  int init_errors;
  int walk_errors;
  int commit_errors;
  int page_op_errors;
  int walk_dones;
  int commit_dones;
  int page_op_dones;
  always @(posedge clk) begin
    if (page_op_done) page_op_dones++;
    if (init_error) init_errors++;
    if (walk_error) walk_errors++;
    if (commit_error) commit_errors++;
    if (page_op_error) page_op_errors++;
    if (walk_done) walk_dones++;
    if (commit_done) commit_dones++;
  end

  // Check that no command completes or fails while none was started
  task automatic check_quiet_commands(string when);
    if ({init_done, init_error, walk_done, walk_error, commit_done, commit_error,
         page_op_done, page_op_error} != '0) begin
      fail($sformatf("command done or error raised %s with no command started", when));
    end
  endtask

  // Check that a command was refused exactly when expected
  task automatic check_refusal(ref int count, input int earlier, input bit expected,
                               input string name);
    repeat (2) @(negedge clk);
    if ((count != earlier) != expected) begin
      fail($sformatf("%s was %0s", name, expected ? "not refused" : "refused"));
    end
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic request_unpack(int page);
    @(negedge clk);
    unpack_valid = 1'b1;
    unpack_page  = page_t'(page);
    @(posedge clk);
    while (!unpack_ready) @(posedge clk);
    @(negedge clk);
    unpack_valid = 1'b0;
  endtask

  // Unlocks and refused locks of each page, which wake the writes parked on it
  int page_wakes[PAGES];
  always @(posedge clk) begin
    if (rst_n && unlock_valid && unlock_ready) page_wakes[unlock_page]++;
    if (rst_n && lock_gnt_valid && lock_gnt_error) page_wakes[u_dut.slot_req[lock_gnt_slot].page]++;
  end

  // One write to a page that has no room, as the metadata cache handles it: it asks for an
  // unpack while the page is PACKED with eight chunks and unlocked, parks until the page is
  // unlocked or its lock refused, and looks again. It must be placed within a bound.
  task automatic write_to_full(int page, int limit, string name, output int asks);
    int start;
    int seen;
    start = cycle;
    asks  = 0;
    while (meta[page].header.state == PAGE_PACKED && meta[page].header.chunks == PAGE_CHUNKS) begin
      seen = page_wakes[page];
      if (!locked[page]) begin
        request_unpack(page);
        asks++;
      end
      while (page_wakes[page] == seen && cycle < start + limit) @(negedge clk);
      if (page_wakes[page] == seen) begin
        fail($sformatf("%s: write to page %0d still parked after %0d cycles", name, page, limit));
        return;
      end
    end
    $display("[%0d] %s: write to page %0d placed after %0d cycles and %0d requests", cycle, name,
             page, cycle - start, asks);
  endtask

  // Request an unpack that must be taken within a bound; a late one is still handed over
  task automatic request_unpack_within(int page, int limit, string name);
    int waited;
    @(negedge clk);
    unpack_valid = 1'b1;
    unpack_page = page_t'(page);
    waited = 0;
    @(posedge clk);
    while (!unpack_ready && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!unpack_ready) begin
      fail($sformatf("%s: unpack of page %0d not taken within %0d cycles", name, page, limit));
      hold_locks = 0;
      while (!unpack_ready) @(posedge clk);
    end
    @(negedge clk);
    unpack_valid = 1'b0;
  endtask

  task automatic page_op(int page, logic [2:0] kind, bit expect_error);
    int earlier;
    @(negedge clk);
    cmd_args.op_page = page_t'(page);
    cmd_args.op_kind = kind;
    page_op_start = 1'b1;
    earlier = page_op_errors;
    @(negedge clk);
    page_op_start = 1'b0;
    check_refusal(page_op_errors, earlier, expect_error, $sformatf(
                  "PAGE_OP kind %0d on page %0d", kind, page));
  endtask

  // Run one PAGE_OP to its completion bit
  task automatic page_op_wait(int page, logic [2:0] kind);
    page_op(page, kind, 0);
    while (page_op_busy) @(negedge clk);
  endtask

  task automatic evict(int page, int access);
    @(negedge clk);
    evict_valid  = 1'b1;
    evict_page   = page_t'(page);
    evict_header = meta[page].header;
    evict_access = 16'(access);
    @(negedge clk);
    evict_valid = 1'b0;
  endtask

  task automatic hot(int page);
    @(negedge clk);
    hot_valid = 1'b1;
    hot_page  = page_t'(page);
    @(negedge clk);
    hot_valid = 1'b0;
  endtask

  // Set a region in the table given to the next commit
  function automatic region_t region(int first, int count, region_mode_e mode);
    region = '0;
    region.first = page_t'(first);
    region.count = page_t'(count);
    region.mode = mode;
  endfunction

  function automatic region_t base_region(int first, int count, region_mode_e mode, int index);
    base_region = region(first, count, mode);
    base_region.base_enable = 1'b1;
    base_region.base_idx = BASE_IDX_W'(index);
  endfunction

  // Load, retire and wait for a base as firmware would, one retirement at a time
  task automatic load_base(int index);
    @(negedge clk);
    if (base_valid_m[index]) fail($sformatf("test loads base %0d twice", index));
    base_valid_m[index] = 1'b1;
  endtask

  task automatic retire_base(int index);
    if (base_retiring_m != '0) fail("test retires two bases at once");
    base_retiring_m[index] = 1'b1;
  endtask

  task automatic wait_retired(int index);
    int start;
    start = cycle;
    while (base_valid_m[index] && cycle < start + 2000) @(negedge clk);
    if (base_valid_m[index]) begin
      fail($sformatf("base %0d did not retire, %0d references", index, ref_count[index]));
    end
  endtask

  // Give a built page a base, as if an earlier pack had written it
  task automatic give_base(int page, int index);
    if (!base_valid_m[index])
      fail($sformatf("test gives page %0d base %0d, not loaded", page, index));
    meta[page].header.base_valid = 1'b1;
    meta[page].header.base_idx   = BASE_IDX_W'(index);
    ref_count[index]++;
  endtask

  // Make every line of a page read back as zero
  task automatic zero_lines(int page);
    for (int line = 0; line < PAGE_LINES; line++) golden[page][line] = '0;
  endtask

  // Note the takes and releases so far, and check those since
  int takes_mark[BASES];
  int releases_mark[BASES];
  task automatic mark_refs();
    for (int index = 0; index < BASES; index++) begin
      takes_mark[index] = ref_takes[index];
      releases_mark[index] = ref_releases[index];
    end
  endtask

  task automatic expect_refs(int index, int takes, int releases, string name);
    if (ref_takes[index] - takes_mark[index] != takes
        || ref_releases[index] - releases_mark[index] != releases) begin
      fail($sformatf(
           "%s: base %0d taken %0d and released %0d times, expected %0d and %0d",
           name,
           index,
           ref_takes[index] - takes_mark[index],
           ref_releases[index] - releases_mark[index],
           takes,
           releases
           ));
    end
  endtask

  // Check a page's state, base and entry writes
  task automatic check_page_base(int page, logic state, bit has_base, int index, int writes);
    if (meta[page].header.state != state || meta[page].header.base_valid != has_base
        || (has_base && meta[page].header.base_idx != BASE_IDX_W'(index))
        || entry_writes[page] != writes) begin
      fail($sformatf(
           "page %0d is %0s with base %0d/%0d after %0d writes, expected %0s %0d/%0d %0d",
           page,
           meta[page].header.state ? "UNPACKED" : "PACKED",
           meta[page].header.base_valid,
           meta[page].header.base_idx,
           entry_writes[page],
           state ? "UNPACKED" : "PACKED",
           has_base,
           index,
           writes
           ));
    end
  endtask

  // Run a WALK to its completion bit
  task automatic walk(int first, int count);
    int dones_seen;
    cmd_args.walk_first = page_t'(first);
    cmd_args.walk_count = count;
    dones_seen = walk_dones;
    pulse(walk_start);
    while (walk_dones == dones_seen) @(negedge clk);
    wait_idle();
  endtask

  // The register block copies the table in the cycle it starts the commit
  task automatic commit(region_t [7:0] table_next, bit expect_error);
    int earlier;
    @(negedge clk);
    if (!expect_error) regions = table_next;
    commit_start = 1'b1;
    earlier = commit_errors;
    @(negedge clk);
    commit_start = 1'b0;
    check_refusal(commit_errors, earlier, expect_error, "REGION_COMMIT");
  endtask

  task automatic wait_commit();
    int earlier;
    earlier = commit_dones;
    while (commit_dones == earlier) @(negedge clk);
    if (commit_busy) fail("commit busy after its completion");
    check_refs();
  endtask

  task automatic wait_idle();
    repeat (10) @(negedge clk);
    while (u_dut.slot_active != '0 || !u_dut.u_queue.o_empty || u_dut.policy_valid || walk_busy
           || page_op_busy) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);
    check_refs();
  endtask

  task automatic clear_visits();
    for (int page = 0; page < PAGES; page++) begin
      visits[page] = 0;
      entry_writes[page] = 0;
    end
  endtask

  // Check one page's state and chunk count after a walk
  task automatic expect_state(int page, logic state, bit written, string name);
    if (meta[page].header.state != state) begin
      fail($sformatf(
           "%s: page %0d is %0s", name, page, meta[page].header.state ? "UNPACKED" : "PACKED"));
    end
    if ((entry_writes[page] != 0) != written) begin
      fail($sformatf("%s: page %0d written %0d times", name, page, entry_writes[page]));
    end
  endtask

  // Note the command outcomes so far, and check those since
  int command_marks[6];
  task automatic mark_commands();
    command_marks = '{
        page_op_dones,
        page_op_errors,
        walk_dones,
        walk_errors,
        commit_dones,
        commit_errors
    };
  endtask

  task automatic expect_commands(string name, int op_done, int op_error, int walk_done,
                                 int walk_error, int commit_done, int commit_error);
    int seen[6];
    int expected[6];
    seen = '{
        page_op_dones - command_marks[0],
        page_op_errors - command_marks[1],
        walk_dones - command_marks[2],
        walk_errors - command_marks[3],
        commit_dones - command_marks[4],
        commit_errors - command_marks[5]
    };
    expected = '{op_done, op_error, walk_done, walk_error, commit_done, commit_error};
    if (seen != expected) begin
      fail($sformatf(
           "%s: done and error bits of PAGE_OP, WALK and REGION_COMMIT %p, expected %p",
           name,
           seen,
           expected
           ));
    end
  endtask

  // Check that a page whose lock was refused kept its entry and that its claim went back
  task automatic expect_untouched(int page, int lock_requests, string name);
    if (visits[page] != lock_requests || entry_writes[page] != 0 || locked[page]) begin
      fail($sformatf(
           "%s: page %0d locked %0d times, written %0d times, held %0d",
           name,
           page,
           visits[page],
           entry_writes[page],
           locked[page]
           ));
    end
    if (claimed != 0) fail($sformatf("%s: %0d claimed chunks not returned", name, claimed));
  endtask

  region_t [7:0] table_next;
  int base_a;
  int base_b;
  int base_c;
  int base_d;
  int retire_cycle;
  int with_base;
  int without_base;
  int start_cycle;
  int asks;
  bit stuck;
  int earlier;
  int grants_before;
  entry_t saved;

  initial begin
    rst_n = 0;
    cfg = '0;
    cfg.meta_base = META_BASE;
    cfg.page_count = 32'(PAGES);
    cfg.reserve = RESERVE;
    cfg.cold_threshold = 16'd4;
    cfg.dead_threshold = DEAD_W'(6);
    cmd_args = '0;
    regions = '0;
    init_start = 0;
    walk_start = 0;
    commit_start = 0;
    page_op_start = 0;
    unpack_valid = 0;
    unpack_page = '0;
    evict_valid = 0;
    evict_page = '0;
    evict_header = '0;
    evict_access = '0;
    hot_valid = 0;
    hot_page = '0;
    hold_locks = 0;
    stall_unlock = 0;
    stall_page = '0;
    inject_read_faults = 1;
    inject_write_faults = 0;
    free_count = 100000;
    for (int page = 0; page < PAGES; page++) make_page(page, (page < UNPACK_PAGES - 1) ? 4 : 0);
    make_page(DONE_PAGE, 3);
    make_page(EMPTY_PAGE, 2);
    for (int page = 0; page < UNPACK_PAGES; page++) begin
      if (page % 3 == 1) mark_read_faults(page, 16);
    end
    repeat (5) begin
      @(negedge clk);
      check_quiet_commands("in reset");
    end
    rst_n = 1;
    @(negedge clk);
    check_quiet_commands("in the first cycle after reset");

    $display("[%0d] INIT", cycle);
    cfg.enable = 1'b1;
    earlier = init_errors;
    pulse(init_start);
    check_refusal(init_errors, earlier, 1, "INIT while enabled");
    cfg.enable = 1'b0;
    cmd_args.init_first = page_t'(40);
    cmd_args.init_count = 5;
    earlier = init_errors;
    pulse(init_start);
    check_refusal(init_errors, earlier, 0, "INIT while disabled");
    while (!init_done) @(negedge clk);
    for (int page = 40; page < 45; page++) begin
      for (int beat = 0; beat < 2; beat++) begin
        if (!init_written.exists(META_BASE + addr_t'(128 * page + 64 * beat))) begin
          fail($sformatf("INIT left page %0d beat %0d", page, beat));
        end
      end
    end
    if (init_written.size() != 10) fail($sformatf("INIT wrote %0d beats", init_written.size()));

    $display("[%0d] refused page operations", cycle);
    cfg.enable = 1'b1;
    page_op(3, OP_INIT, 1);
    page_op(PAGES, OP_UNPACK, 1);

    $display("[%0d] unpacks", cycle);
    fork
      begin
        for (int round = 0; round < 2; round++) begin
          for (int page = 0; page < UNPACK_PAGES - 1; page++) begin
            request_unpack(page);
            if ($urandom_range(1) == 0) request_unpack(page);
            repeat ($urandom_range(30)) @(negedge clk);
          end
        end
      end
      begin
        repeat (200) @(negedge clk);
        page_op_wait(UNPACK_PAGES - 1, OP_UNPACK);
        $display("[%0d] PAGE_OP done", cycle);
        page_op_wait(4, OP_UNPACK);
        saved = meta[DONE_PAGE];
        request_unpack(DONE_PAGE);
        page_op_wait(EMPTY_PAGE, OP_UNPACK);
      end
    join
    wait_idle();
    for (int page = 0; page < UNPACK_PAGES; page++) begin
      if (meta[page].header.state != PAGE_UNPACKED) fail($sformatf("page %0d not unpacked", page));
    end
    if (meta[DONE_PAGE] != saved) fail("page already unpacked was rewritten");
    if (meta[EMPTY_PAGE].header.state != PAGE_UNPACKED) fail("zero page not unpacked by PAGE_OP");

    $display("[%0d] packs with read and write errors", cycle);
    inject_write_faults = 1;
    for (int page = 0; page < 6; page++) mark_read_faults(page, 12);
    fork
      for (int page = 0; page < 6; page++) page_op_wait(page, OP_PACK);
      begin
        repeat (50) @(negedge clk);
        request_unpack(8);
      end
    join
    wait_idle();
    inject_write_faults = 0;
    for (int page = 0; page < 6; page++) begin
      if (meta[page].header.state != PAGE_PACKED) fail($sformatf("page %0d not packed", page));
    end
    clear_visits();
    page_op_wait(1, OP_PACK);
    page_op_wait(9, OP_REPACK);
    page_op_wait(DONE_PAGE, OP_PACK);
    page_op_wait(EMPTY_PAGE, OP_PACK);
    if (entry_writes[1] != 0 || entry_writes[9] != 0) fail("meaningless PAGE_OP wrote an entry");
    if (visits[1] != 1 || visits[9] != 1) fail("meaningless PAGE_OP did not lock its page");
    if (meta[EMPTY_PAGE].header.chunks != 0 || meta[EMPTY_PAGE].header.bump != 0) begin
      fail("zero page packed into chunks");
    end

    $display("[%0d] repacks", cycle);
    make_page(25, 4);
    for (int page = 24; page < 28; page++) begin
      if (meta[page].header.dead == 0)
        fail($sformatf("page %0d built without dead granules", page));
      mark_read_faults(page, 20);
    end
    inject_write_faults = 1;
    fork
      page_op_wait(24, OP_REPACK);
      begin
        repeat (30) @(negedge clk);
        request_unpack(25);
      end
    join
    page_op_wait(26, OP_REPACK);
    page_op_wait(27, OP_REPACK);
    page_op_wait(0, OP_REPACK);
    inject_write_faults = 0;
    wait_idle();
    for (int page = 26; page < 28; page++) begin
      if (meta[page].header.state != PAGE_PACKED || entry_writes[page] != 1) begin
        fail($sformatf("page %0d not repacked", page));
      end
    end

    $display("[%0d] walker decisions per mode", cycle);
    for (int page = 32; page < 64; page++)
    make_page(page, (page % 4 == 0) ? 3 : (page % 4 == 1) ? 2 : 0);
    clear_visits();
    table_next = '0;
    table_next[0] = region(32, 8, MODE_COMPRESSED);
    table_next[1] = region(40, 8, MODE_UNCOMPRESSED);
    table_next[2] = region(48, 8, MODE_ADAPTIVE);
    table_next[3] = region(30, 14, MODE_UNCOMPRESSED);
    // Region 4 reaches past PAGE_COUNT, which the walk leaves out
    table_next[4] = region(60, 100, MODE_ADAPTIVE);
    commit(table_next, 0);
    wait_commit();
    for (int page = 32; page < 64; page++) begin
      int shape;
      shape = page % 4;
      if (page < 40) expect_state(page, PAGE_PACKED, shape == 0, "COMPRESSED");
      else if (page < 48) expect_state(page, shape != 1, shape > 1, "UNCOMPRESSED");
      else if (page < 56) expect_state(page, shape == 0, 0, "ADAPTIVE");
      else if (page < 60) begin
        if (visits[page] != 0) fail($sformatf("page %0d outside every region visited", page));
      end else expect_state(page, shape == 0, 0, "ADAPTIVE");
      if (page < 56 && visits[page] == 0) fail($sformatf("commit did not visit page %0d", page));
    end

    $display("[%0d] WALK over pages at their target", cycle);
    clear_visits();
    cmd_args.walk_first = page_t'(30);
    cmd_args.walk_count = 40;
    pulse(walk_start);
    earlier = walk_errors;
    pulse(walk_start);
    check_refusal(walk_errors, earlier, 1, "WALK while walking");
    earlier = walk_dones;
    while (walk_dones == earlier) @(negedge clk);
    for (int page = 30; page < PAGES; page++) begin
      if (visits[page] != 1) fail($sformatf("WALK visited page %0d %0d times", page, visits[page]));
      if (entry_writes[page] != 0) fail($sformatf("WALK rewrote page %0d at its target", page));
    end
    wait_idle();

    $display("[%0d] commit with queued policy requests", cycle);
    clear_visits();
    hold_locks = 1;
    page_op(16, OP_UNPACK, 0);
    page_op(17, OP_UNPACK, 1);
    make_page(18, 4);
    request_unpack(18);
    repeat (20) @(negedge clk);
    // Requests of region 4 stay queued, the cold and hot pages of region 2 go
    hot(61);
    evict(60, 1);
    for (int page = 48; page < 56; page += 4) evict(page, 1);
    evict(52, 3);
    hot(50);
    repeat (10) @(negedge clk);
    earlier = 0;
    for (int entry = 0; entry < 8; entry++) begin
      if (u_dut.u_policy.live_r[entry] && u_dut.u_policy.entry_r[entry].region == 2) earlier++;
    end
    if (earlier < 2) fail($sformatf("only %0d policy requests of region 2 queued", earlier));
    // Region 3 now covers the pages of region 4, so their requests are stale but kept
    table_next = regions;
    table_next[2].mode = MODE_UNCOMPRESSED;
    table_next[3].count = page_t'(34);
    commit(table_next, 0);
    commit(table_next, 1);
    earlier = walk_errors;
    pulse(walk_start);
    check_refusal(walk_errors, earlier, 1, "WALK during a commit");
    repeat (5) @(negedge clk);
    for (int entry = 0; entry < 8; entry++) begin
      if (u_dut.u_policy.live_r[entry] && u_dut.u_policy.entry_r[entry].region == 2) begin
        fail($sformatf(
             "policy request for page %0d of a changed region survived the commit",
             u_dut.u_policy.entry_r[entry].page
             ));
      end
    end
    if (!u_dut.u_policy.live_r[u_dut.u_policy.head_r]) fail("policy request of region 4 dropped");
    hold_locks = 0;
    wait_commit();
    for (int page = 48; page < 56; page++) begin
      if (meta[page].header.state != PAGE_UNPACKED && meta[page].header.chunks != 0) begin
        fail($sformatf("page %0d left packed after the switch to UNCOMPRESSED", page));
      end
      if (meta[page].header.state == PAGE_PACKED && entry_writes[page] != 0) begin
        fail($sformatf("page %0d packed by a discarded policy request", page));
      end
    end
    wait_idle();
    if (meta[60].header.state != PAGE_UNPACKED || entry_writes[60] != 0) begin
      fail("stale policy pack ran in a region switched to UNCOMPRESSED");
    end
    if (visits[60] < 2) fail("stale policy request did not lock its page");

    $display("[%0d] commit that shrinks and moves a region", cycle);
    clear_visits();
    table_next = regions;
    table_next[0] = region(36, 6, MODE_COMPRESSED);
    commit(table_next, 0);
    wait_commit();
    for (int page = 30; page < 44; page++) begin
      if (page >= 32 && page < 42 && visits[page] == 0) begin
        fail($sformatf("commit did not visit page %0d", page));
      end
      if (page >= 36 && page < 42) begin
        if (meta[page].header.state != PAGE_PACKED) fail($sformatf("page %0d not packed", page));
      end else if (meta[page].header.state != PAGE_UNPACKED && meta[page].header.chunks != 0) begin
        fail($sformatf("page %0d of the old range not unpacked", page));
      end
    end
    wait_idle();

    $display("[%0d] policy triggers", cycle);
    clear_visits();
    evict(50, 0);
    hot(37);
    hot(49);
    evict(40, 0);
    evict(33, 0);
    evict(58, 0);
    wait_idle();
    if (visits[50] != 0 || visits[37] != 0 || visits[49] != 0 || visits[58] != 0) begin
      fail("policy request without a trigger");
    end
    make_page(53, 0);
    make_page(54, 0);
    table_next = regions;
    table_next[2].mode = MODE_ADAPTIVE;
    commit(table_next, 0);
    wait_commit();
    clear_visits();
    // A dead count at the threshold has not passed it
    saved = meta[38];
    saved.header.dead = cfg.dead_threshold;
    meta[38] = saved;
    hot(53);
    evict(52, 2);
    evict(48, 4);
    evict(38, 0);
    wait_idle();
    if (meta[53].header.state != PAGE_UNPACKED) fail("hot page not unpacked");
    if (meta[52].header.state != PAGE_PACKED) fail("cold page not packed");
    if (meta[48].header.state != PAGE_UNPACKED || visits[48] != 0) fail("warm page packed");
    if (entry_writes[38] != 0) fail("page repacked below the dead threshold");
    saved = meta[54];
    saved.header.dead = DEAD_W'(7);
    meta[54] = saved;
    table_next = regions;
    table_next[5] = region(54, 1, MODE_COMPRESSED);
    commit(table_next, 0);
    wait_commit();
    clear_visits();
    evict(54, 0);
    wait_idle();
    if (entry_writes[54] != 1 || meta[54].header.state != PAGE_PACKED)
      fail("dead page not repacked");

    $display("[%0d] write unpack after a stale policy request has decided", cycle);
    make_page(62, 4);
    make_page(17, 4);
    hold_locks = 1;
    page_op(16, OP_REPACK, 0);
    request_unpack(17);
    repeat (10) @(negedge clk);
    evict(62, 0);
    repeat (10) @(negedge clk);
    table_next = regions;
    table_next[0] = region(60, 4, MODE_COMPRESSED);
    commit(table_next, 0);
    stall_page   = page_t'(62);
    stall_unlock = 1;
    hold_locks   = 0;
    while (!unlock_held) @(negedge clk);
    if (entry_writes[62] != 0) fail("stale policy unpack ran in a COMPRESSED region");
    request_unpack(62);
    repeat (20) @(negedge clk);
    stall_unlock = 0;
    wait_commit();
    wait_idle();
    if (meta[62].header.state != PAGE_UNPACKED) fail("write unpack lost behind a decided request");

    $display("[%0d] two inflations with the pool at one operation's need", cycle);
    make_page(FULL_FIRST, 1);
    make_page(FULL_FIRST + 1, 1);
    while (grace_due.size() != 0) @(negedge clk);
    grants_before = claims_granted;
    free_count = 8;
    request_unpack(FULL_FIRST);
    request_unpack(FULL_FIRST + 1);
    wait_idle();
    if (claims_granted != grants_before + 2) fail("both inflations did not claim");
    for (int page = FULL_FIRST; page < FULL_FIRST + 2; page++) begin
      if (meta[page].header.state != PAGE_UNPACKED)
        fail($sformatf("full page %0d not unpacked", page));
    end
    while (grace_due.size() != 0) @(negedge clk);
    if (free_count != 8) fail($sformatf("free count %0d after two inflations", free_count));

    $display("[%0d] admission above the reserve", cycle);
    free_count = RESERVE + 7;
    grants_before = claims_granted;
    page_op(12, OP_UNPACK, 0);
    repeat (300) @(negedge clk);
    if (claims_granted != grants_before) fail("operation admitted into the reserve");
    // A walker visit must leave the other slot to a write's unpack, which may use the
    // reserve even with another claim waiting
    cmd_args.walk_first = page_t'(44);
    cmd_args.walk_count = 2;
    pulse(walk_start);
    repeat (100) @(negedge clk);
    if (u_dut.slot_active == 2'b11) fail("second claim above the reserve took the last slot");
    make_page(31, 1);
    request_unpack(31);
    earlier = cycle;
    while (meta[31].header.state != PAGE_UNPACKED && cycle < earlier + 3000) @(negedge clk);
    if (meta[31].header.state != PAGE_UNPACKED) fail("write unpack held behind a waiting claim");
    if (!page_op_busy) fail("operation above the reserve ran");
    while (grace_due.size() != 0) @(negedge clk);
    free_count += 1;
    while (page_op_busy) @(negedge clk);
    if (meta[12].header.state != PAGE_UNPACKED) fail("admitted unpack did not run");
    free_count = 100000;
    while (walk_busy) @(negedge clk);
    wait_idle();

    // A write's unpack behind a walker visit of its own page that waits for chunks above the
    // reserve. The visit's claim may use the reserve while the unpack waits, so both finish.
    $display("[%0d] write unpack behind a claim above the reserve on its page", cycle);
    make_page(20, 1);
    while (grace_due.size() != 0) @(negedge clk);
    free_count = RESERVE + 3;
    clear_visits();
    mark_commands();
    cmd_args.walk_first = page_t'(20);
    cmd_args.walk_count = 1;
    pulse(walk_start);
    start_cycle = cycle;
    while (!(u_dut.slot_claim_req != '0 && u_dut.slot_req[u_dut.slot_claim_req[1]].page == 20)
           && cycle < start_cycle + 200) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (u_dut.slot_claim_req == '0 || claim_full)
      fail("walker visit not waiting above the reserve");
    write_to_full(20, 5000, "claim above the reserve", asks);
    stuck = (meta[20].header.state != PAGE_UNPACKED);
    if (stuck) begin
      free_count = 100000;
      fail("write unpack held behind its page's claim above the reserve");
    end
    while (walk_busy) @(negedge clk);
    wait_idle();
    expect_commands("WALK with a write unpack on its page", 0, 0, 1, 0, 0, 0);
    if (visits[20] != 2 || entry_writes[20] != 1 || asks != 2) begin
      fail($sformatf(
           "page 20 locked %0d times and written %0d times for %0d requests, expected 2, 1 and 2",
           visits[20],
           entry_writes[20],
           asks
           ));
    end
    while (grace_due.size() != 0) @(negedge clk);
    if (!stuck && free_count != RESERVE + 3) begin
      fail($sformatf("free count %0d after the unpack of a full page", free_count));
    end
    free_count = 100000;

    // A write's unpack waits in the table behind a REPACK of its page, which makes room. The
    // entry write drops the unpack, and the woken write finds the room.
    $display("[%0d] write unpack dropped when a REPACK rewrites its page", cycle);
    make_page(21, 4);
    clear_visits();
    mark_commands();
    hold_locks = 1;
    page_op(21, OP_REPACK, 0);
    while (u_dut.slot_lock_req == '0) @(negedge clk);
    fork
      write_to_full(21, 5000, "REPACK ahead of a write unpack", asks);
      begin
        while (u_dut.u_queue.unpack_valid_r == '0) @(negedge clk);
        if (u_dut.slot_mergeable == '0) fail("REPACK no longer waits for its lock");
        repeat (10) @(negedge clk);
        hold_locks = 0;
      end
    join
    while (page_op_busy) @(negedge clk);
    repeat (2) @(negedge clk);
    if (u_dut.u_queue.unpack_valid_r != '0) fail("write unpack kept after its page was rewritten");
    wait_idle();
    expect_commands("REPACK ahead of a write unpack", 1, 0, 0, 0, 0, 0);
    if (visits[21] != 1 || entry_writes[21] != 1 || asks != 1
        || meta[21].header.state != PAGE_PACKED || meta[21].header.chunks == PAGE_CHUNKS) begin
      fail($sformatf(
           "page 21 locked %0d times and written %0d times for %0d requests, %0s with %0d chunks",
           visits[21],
           entry_writes[21],
           asks,
           meta[21].header.state ? "UNPACKED" : "PACKED",
           meta[21].header.chunks
           ));
    end

    // A write's unpack of a page that no longer holds eight chunks leaves the page alone
    $display("[%0d] write unpack of a page with room", cycle);
    do make_page(22, 0); while (meta[22].header.chunks == PAGE_CHUNKS);
    clear_visits();
    saved = meta[22];
    request_unpack(22);
    wait_idle();
    if (visits[22] != 1 || entry_writes[22] != 0 || meta[22] != saved) begin
      fail($sformatf(
           "write unpack of a page with %0d chunks locked it %0d times and wrote it %0d",
           saved.header.chunks,
           visits[22],
           entry_writes[22]
           ));
    end

    $display("[%0d] base lines: commit packs against region bases", cycle);
    base_a = 5;
    base_b = 17;
    base_c = 40;
    base_d = 63;
    load_base(base_a);
    load_base(base_b);
    load_base(base_c);
    for (int page = 0; page < 30; page++) begin
      make_page(page,
                (page < 4 || page == 5 || page == 23 || page == 28) ? 3 : (page == 16) ? 2 : 0);
    end
    zero_lines(5);
    for (int page = 6; page < 11; page++) give_base(page, base_a);
    give_base(11, base_c);
    for (int page = 12; page < 17; page++) give_base(page, base_a);
    give_base(17, base_c);
    for (int page = 18; page < 22; page++) give_base(page, base_a);
    give_base(22, base_b);
    for (int page = 24; page < 27; page++) give_base(page, base_a);
    give_base(27, base_b);
    give_base(29, base_a);
    check_refs();
    clear_visits();
    mark_refs();
    table_next = '0;
    table_next[0] = base_region(0, 6, MODE_COMPRESSED, base_a);
    table_next[1] = base_region(6, 6, MODE_COMPRESSED, base_c);
    table_next[2] = region(12, 6, MODE_UNCOMPRESSED);
    table_next[3] = base_region(18, 6, MODE_ADAPTIVE, base_b);
    // Base D is not loaded yet, so region 4 has no usable base
    table_next[4] = base_region(28, 2, MODE_COMPRESSED, base_d);
    commit(table_next, 0);
    wait_commit();
    wait_idle();
    for (int page = 0; page < 5; page++) check_page_base(page, PAGE_PACKED, 1, base_a, 1);
    check_page_base(5, PAGE_PACKED, 0, 0, 1);
    if (meta[5].header.chunks != 0) fail("page of zero lines packed into chunks");
    for (int page = 6; page < 11; page++) check_page_base(page, PAGE_PACKED, 1, base_c, 1);
    check_page_base(11, PAGE_PACKED, 1, base_c, 0);
    for (int page = 12; page < 16; page++) check_page_base(page, PAGE_UNPACKED, 0, 0, 1);
    check_page_base(16, PAGE_PACKED, 1, base_a, 0);
    check_page_base(17, PAGE_UNPACKED, 0, 0, 1);
    for (int page = 18; page < 22; page++) check_page_base(page, PAGE_PACKED, 1, base_a, 0);
    check_page_base(22, PAGE_PACKED, 1, base_b, 0);
    check_page_base(23, PAGE_UNPACKED, 0, 0, 0);
    for (int page = 24; page < 27; page++) check_page_base(page, PAGE_PACKED, 1, base_a, 0);
    check_page_base(27, PAGE_PACKED, 1, base_b, 0);
    check_page_base(28, PAGE_PACKED, 0, 0, 1);
    check_page_base(29, PAGE_PACKED, 0, 0, 1);
    for (int page = 24; page < 28; page++) begin
      if (visits[page] != 0) fail($sformatf("commit visited page %0d outside every region", page));
    end
    for (int page = 30; page < PAGES; page++) begin
      if (entry_writes[page] != 0) fail($sformatf("commit rewrote page %0d of no region", page));
    end
    // Pages 0 to 5 take A and page 5 gives it back, 6 to 10 release A for C, 12 to 15 and
    // 29 release A, and 17 releases C
    expect_refs(base_a, 6, 11, "commit");
    expect_refs(base_c, 5, 1, "commit");
    expect_refs(base_b, 0, 0, "commit");

    $display("[%0d] base lines: UNPACK releases the old base", cycle);
    mark_refs();
    page_op_wait(0, OP_UNPACK);
    wait_idle();
    check_page_base(0, PAGE_UNPACKED, 0, 0, 2);
    expect_refs(base_a, 0, 1, "UNPACK");

    $display("[%0d] base lines: PACK takes the usable base of its region", cycle);
    mark_refs();
    page_op_wait(0, OP_PACK);
    wait_idle();
    check_page_base(0, PAGE_PACKED, 1, base_a, 3);
    expect_refs(base_a, 1, 0, "PACK");

    $display("[%0d] base lines: REPACK drops or changes a base", cycle);
    mark_refs();
    page_op_wait(24, OP_REPACK);
    wait_idle();
    check_page_base(24, PAGE_PACKED, 0, 0, 1);
    expect_refs(base_a, 0, 1, "REPACK outside every region");
    mark_refs();
    page_op_wait(18, OP_REPACK);
    wait_idle();
    check_page_base(18, PAGE_PACKED, 1, base_b, 1);
    expect_refs(base_a, 0, 1, "REPACK to the region's base");
    expect_refs(base_b, 1, 0, "REPACK to the region's base");

    $display("[%0d] base lines: a page that ends with no chunks holds no base", cycle);
    zero_lines(1);
    mark_refs();
    earlier = double_releases;
    page_op_wait(1, OP_REPACK);
    wait_idle();
    check_page_base(1, PAGE_PACKED, 0, 0, 2);
    if (meta[1].header.chunks != 0) fail("page of zero lines repacked into chunks");
    expect_refs(base_a, 1, 2, "REPACK to no chunks");
    if (double_releases != earlier + 1) fail("old base and unused selection not released together");

    $display("[%0d] base lines: an operation with nothing to do takes no base", cycle);
    mark_refs();
    page_op_wait(2, OP_PACK);
    wait_idle();
    check_page_base(2, PAGE_PACKED, 1, base_a, 1);
    expect_refs(base_a, 0, 0, "PACK of a packed page");

    $display("[%0d] base lines: base retired between selection and entry write", cycle);
    load_base(base_d);
    page_op_wait(28, OP_UNPACK);
    wait_idle();
    check_page_base(28, PAGE_UNPACKED, 0, 0, 2);
    mark_refs();
    retire_cycle = 0;
    fork
      page_op_wait(28, OP_PACK);
      begin
        start_cycle = cycle;
        while (!selected[28] && cycle < start_cycle + 3000) @(negedge clk);
        retire_base(base_d);
        retire_cycle = cycle;
      end
    join
    wait_idle();
    check_page_base(28, PAGE_PACKED, 1, base_d, 3);
    if (!(selected_cycle[28] < retire_cycle && retire_cycle < unlock_cycle[28])) begin
      fail($sformatf(
           "base taken at %0d, retired at %0d, entry written at %0d",
           selected_cycle[28],
           retire_cycle,
           unlock_cycle[28]
           ));
    end
    expect_refs(base_d, 1, 0, "PACK with its base retiring");
    repeat (100) @(negedge clk);
    if (!base_valid_m[base_d]) fail("base retired while a page holds it");

    $display("[%0d] base lines: INIT refused while a base is loaded", cycle);
    cfg.enable = 1'b0;
    cmd_args.init_first = page_t'(40);
    cmd_args.init_count = 1;
    earlier = init_errors;
    pulse(init_start);
    if (init_busy) fail("INIT started with a base loaded");
    check_refusal(init_errors, earlier, 1, "INIT with a base loaded");
    cfg.enable = 1'b1;

    $display("[%0d] base lines: walks repack pages with a retiring base in every mode", cycle);
    clear_visits();
    walk(28, 2);
    check_page_base(28, PAGE_PACKED, 0, 0, 1);
    check_page_base(29, PAGE_PACKED, 0, 0, 0);
    wait_retired(base_d);
    make_page(13, 0);
    give_base(13, base_a);
    clear_visits();
    mark_refs();
    retire_base(base_a);
    walk(0, 30);
    for (int page = 0; page < 30; page++) begin
      if (visits[page] != 1) fail($sformatf("WALK visited page %0d %0d times", page, visits[page]));
    end
    // COMPRESSED with the region's own base retiring
    for (int page = 0; page < 5; page++) check_page_base(page, PAGE_PACKED, 0, 0, page != 1);
    check_page_base(5, PAGE_PACKED, 0, 0, 0);
    for (int page = 6; page < 12; page++) check_page_base(page, PAGE_PACKED, 1, base_c, 0);
    // UNCOMPRESSED, where a page with chunks is unpacked and one without is repacked
    check_page_base(13, PAGE_UNPACKED, 0, 0, 1);
    check_page_base(16, PAGE_PACKED, 0, 0, 1);
    // ADAPTIVE with another usable base
    check_page_base(18, PAGE_PACKED, 1, base_b, 0);
    for (int page = 19; page < 22; page++) check_page_base(page, PAGE_PACKED, 1, base_b, 1);
    check_page_base(22, PAGE_PACKED, 1, base_b, 0);
    // Outside every region
    check_page_base(24, PAGE_PACKED, 0, 0, 0);
    for (int page = 25; page < 27; page++) check_page_base(page, PAGE_PACKED, 0, 0, 1);
    check_page_base(27, PAGE_PACKED, 1, base_b, 0);
    // Pages 0, 2 to 4, 13, 16, 19 to 21, 25 and 26 held A
    expect_refs(base_a, 0, 11, "WALK with A retiring");
    expect_refs(base_b, 3, 0, "WALK with A retiring");
    wait_retired(base_a);
    clear_visits();
    retire_base(base_b);
    walk(18, 10);
    for (int page = 18; page < 23; page++) check_page_base(page, PAGE_PACKED, 0, 0, 1);
    check_page_base(27, PAGE_PACKED, 0, 0, 1);
    wait_retired(base_b);
    clear_visits();
    retire_base(base_c);
    walk(6, 6);
    for (int page = 6; page < 12; page++) check_page_base(page, PAGE_PACKED, 0, 0, 1);
    wait_retired(base_c);

    $display("[%0d] base lines: retirement meets the decision", cycle);
    with_base = 0;
    without_base = 0;
    for (int offset = 0; offset < 8; offset++) begin
      load_base(base_d);
      page_op_wait(28, OP_UNPACK);
      wait_idle();
      base_race = 1'b1;
      fork
        page_op_wait(28, OP_PACK);
        begin
          start_cycle = cycle;
          while (!(locked[28] && granted[28]) && cycle < start_cycle + 3000) @(negedge clk);
          repeat (offset) @(negedge clk);
          retire_base(base_d);
        end
      join
      wait_idle();
      base_race = 1'b0;
      if (meta[28].header.state != PAGE_PACKED) fail("page 28 not packed");
      if (meta[28].header.base_valid) begin
        with_base++;
        page_op_wait(28, OP_REPACK);
        wait_idle();
        if (meta[28].header.base_valid) fail("REPACK kept a retiring base");
      end else begin
        without_base++;
      end
      wait_retired(base_d);
    end
    $display("packs that kept the base %0d, that lost it %0d", with_base, without_base);
    if (with_base == 0 || without_base == 0) fail("retirements did not fall on both sides");

    $display("[%0d] base lines: INIT allowed once every base has retired", cycle);
    cfg.enable = 1'b0;
    earlier = init_errors;
    pulse(init_start);
    check_refusal(init_errors, earlier, 0, "INIT with no base loaded");
    while (init_busy) @(negedge clk);
    cfg.enable = 1'b1;
    if (retirements != 12) fail($sformatf("%0d bases retired, expected 12", retirements));
    $display("base takes %0d, releases %0d, double releases %0d, lines with a BASE code %0d",
             ref_takes.sum(), ref_releases.sum(), double_releases, base_codes);
    if (base_codes == 0) fail("no line was packed with a BASE code");

    $display("[%0d] refused locks on a failed fill", cycle);
    for (int page = 40; page < 44; page++) make_page(page, 3);
    for (int page = 44; page < 47; page++) make_page(page, 0);
    make_page(47, 1);
    clear_visits();
    mark_commands();
    fill_fails[41] = 1'b1;
    page_op(41, OP_PACK, 0);
    while (page_op_busy) @(negedge clk);
    wait_idle();
    expect_commands("PAGE_OP with its lock refused", 0, 1, 0, 0, 0, 0);
    expect_untouched(41, 1, "PAGE_OP");
    mark_commands();
    page_op_wait(42, OP_PACK);
    wait_idle();
    expect_commands("PAGE_OP after a refusal", 1, 0, 0, 0, 0, 0);
    expect_state(42, PAGE_PACKED, 1, "PAGE_OP after a refusal");

    // A commit walks the new region, and one visit in it fails
    fill_fails[41] = 1'b0;
    fill_fails[43] = 1'b1;
    clear_visits();
    mark_commands();
    table_next = regions;
    table_next[5] = region(40, 8, MODE_COMPRESSED);
    commit(table_next, 0);
    while (commit_busy) @(negedge clk);
    wait_idle();
    expect_commands("REGION_COMMIT with a visit refused", 0, 0, 0, 0, 0, 1);
    for (int page = 40; page < 48; page++) begin
      if (visits[page] != 1)
        fail($sformatf("commit visited page %0d %0d times", page, visits[page]));
    end
    expect_state(40, PAGE_PACKED, 1, "REGION_COMMIT with a visit refused");
    expect_state(41, PAGE_PACKED, 1, "REGION_COMMIT with a visit refused");
    expect_untouched(43, 1, "REGION_COMMIT");

    // A WALK goes past the failing page, and completes once the fill works
    clear_visits();
    mark_commands();
    cmd_args.walk_first = page_t'(40);
    cmd_args.walk_count = 8;
    pulse(walk_start);
    while (walk_busy) @(negedge clk);
    wait_idle();
    expect_commands("WALK with a visit refused", 0, 0, 0, 1, 0, 0);
    for (int page = 40; page < 48; page++) begin
      if (visits[page] != 1) fail($sformatf("WALK visited page %0d %0d times", page, visits[page]));
    end
    expect_untouched(43, 1, "WALK");
    fill_fails[43] = 1'b0;
    clear_visits();
    mark_commands();
    walk(40, 8);
    expect_commands("WALK after the fill works", 0, 0, 1, 0, 0, 0);
    expect_state(43, PAGE_PACKED, 1, "WALK after the fill works");

    // A policy request and a write's unpack are dropped without a retry
    make_page(45, 3);
    fill_fails[45] = 1'b1;
    fill_fails[47] = 1'b1;
    clear_visits();
    mark_commands();
    evict(45, 0);
    request_unpack(47);
    wait_idle();
    repeat (200) @(negedge clk);
    expect_commands("policy request and write unpack refused", 0, 0, 0, 0, 0, 0);
    expect_untouched(45, 1, "policy request");
    expect_untouched(47, 1, "write unpack");
    fill_fails[45] = 1'b0;
    fill_fails[47] = 1'b0;
    request_unpack(47);
    wait_idle();
    expect_state(47, PAGE_UNPACKED, 1, "write unpack after the fill works");

    // A PAGE_OP that joins a write's unpack waiting for its lock fails with it
    make_page(46, 1);
    fill_fails[46] = 1'b1;
    clear_visits();
    mark_commands();
    hold_locks = 1;
    request_unpack(46);
    repeat (20) @(negedge clk);
    page_op(46, OP_UNPACK, 0);
    hold_locks = 0;
    while (page_op_busy) @(negedge clk);
    wait_idle();
    expect_commands("PAGE_OP joined to a refused unpack", 0, 1, 0, 0, 0, 0);
    expect_untouched(46, 1, "joined PAGE_OP");
    fill_fails[46] = 1'b0;
    mark_commands();
    page_op_wait(46, OP_UNPACK);
    wait_idle();
    expect_commands("PAGE_OP after the fill works", 1, 0, 0, 0, 0, 0);
    expect_state(46, PAGE_UNPACKED, 1, "PAGE_OP after the fill works");
    if (refusals != 6) fail($sformatf("%0d locks refused, expected 6", refusals));
    $display("locks refused %0d", refusals);

    $display("[%0d] invalid codes in an entry", cycle);
    clear_visits();
    earlier = code_faults;
    planted = 0;
    for (int page = 44; page < 46; page++) begin
      make_page(page, 0);
      for (int line = 0; line < PAGE_LINES; line++) begin
        if (line % 5 == 3 && code_granules(meta[page].field[line].code) != 0) begin
          meta[page].field[line].code = 4'(12 + line % 3);
          read_failed[page][line] = 1'b1;
          planted++;
        end
      end
    end
    page_op_wait(44, OP_REPACK);
    page_op_wait(45, OP_UNPACK);
    wait_idle();
    expect_state(44, PAGE_PACKED, 1, "REPACK over invalid codes");
    expect_state(45, PAGE_UNPACKED, 1, "UNPACK over invalid codes");
    if (planted == 0) fail("no line with an invalid code planted");
    if (code_faults - earlier != planted) begin
      fail($sformatf("%0d invalid-code reports for %0d lines", code_faults - earlier, planted));
    end
    $display("lines with an invalid code %0d, reported %0d", planted, code_faults - earlier);

    $display("[%0d] failed reads and writes reported in one cycle", cycle);
    earlier = held_reports;
    for (int page = 48; page < 56; page++) begin
      make_page(page, 4);
      mark_read_faults(page, 2);
    end
    inject_write_faults = 1;
    align_errors = 1;
    for (int page = 48; page < 56; page++) request_unpack(page);
    wait_idle();
    align_errors = 0;
    inject_write_faults = 0;
    if (held_reports == earlier) fail("no failed line met a failed write's report");

    // A write's unpack is taken while walker visits fill the queue and its input register, and
    // starts on the first slot to free, ahead of the visits
    $display("[%0d] write unpacks behind a queue full of walker visits", cycle);
    clear_visits();
    for (int page = 0; page < 16; page++) make_page(page, 0);
    for (int page = 20; page < 22; page++) make_page(page, 1);
    hold_locks = 1;
    cmd_args.walk_first = '0;
    cmd_args.walk_count = 16;
    earlier = walk_dones;
    pulse(walk_start);
    start_cycle = cycle;
    while (!(u_dut.u_queue.queue_full && u_dut.u_queue.in_valid_r) && cycle < start_cycle + 2000) begin
      @(negedge clk);
    end
    if (!u_dut.u_queue.queue_full || !u_dut.u_queue.in_valid_r || u_dut.slot_active != 2'b11) begin
      fail("walker visits did not fill both slots, the queue and its input register");
    end
    request_unpack_within(20, 4, "full visit queue");
    request_unpack_within(21, 4, "full visit queue");
    repeat (20) @(negedge clk);
    hold_locks = 0;
    while (u_dut.slot_start == '0) @(posedge clk);
    if (!u_dut.start_req.full || !(u_dut.start_req.page inside {20, 21})) begin
      fail($sformatf("page %0d started before the waiting write unpacks", u_dut.start_req.page));
    end
    while (walk_dones == earlier) @(negedge clk);
    wait_idle();
    for (int page = 20; page < 22; page++) expect_state(page, PAGE_UNPACKED, 1, "write unpack");
    for (int page = 0; page < 16; page++) begin
      if (visits[page] != 1) fail($sformatf("walk locked page %0d %0d times", page, visits[page]));
    end

    $display("[%0d] checks", cycle);
    check_refs();
    if (u_dut.u_walker.state_r != 0 || claimed != 0) fail("claims or walks left open");
    foreach (taken[chunk]) begin
      bit in_use;
      in_use = 1'b0;
      for (int page = 0; page < PAGES; page++) begin
        for (int index = 0; index < PAGE_CHUNKS; index++) begin
          if (index < meta[page].header.chunks && meta[page].ptr[index] == chunk) in_use = 1'b1;
        end
      end
      if (in_use == freed.exists(chunk)) begin
        fail($sformatf("new chunk %0d used %0d, freed %0d", chunk, in_use, freed.exists(chunk)));
      end
    end
    foreach (expect_free[chunk]) begin
      if (!freed.exists(chunk)) fail($sformatf("old chunk %0d not freed", chunk));
    end
    if (unpack_pulses != unpacks || pack_pulses != packs || repack_pulses != repacks) begin
      fail($sformatf(
           "counters %0d/%0d/%0d for %0d/%0d/%0d written entries",
           unpack_pulses,
           pack_pulses,
           repack_pulses,
           unpacks,
           packs,
           repacks
           ));
    end
    if (reports_read != read_faults || reports_write != write_faults) begin
      fail($sformatf(
           "error reports %0d read and %0d write, expected %0d and %0d",
           reports_read,
           reports_write,
           read_faults,
           write_faults
           ));
    end
    if (read_faults == 0 || write_faults == 0 || poisoned_by_write == 0) begin
      fail("no read or write fault reached a page operation");
    end
    $display("unpacks %0d, packs %0d, repacks %0d, read faults %0d, write faults %0d", unpacks,
             packs, repacks, read_faults, write_faults);
    $display("cycles with both slots busy %0d, with both ports valid %0d, merged requests %0d",
             both_slots, both_ports, merges);
    $display("compressor results held %0d cycles, lines poisoned by a failed block %0d",
             comp_stalls, poisoned_by_write);
    $display("failed lines held behind a failed write's report %0d", held_reports);

    $display("[%0d] reset with page operations queued", cycle);
    hold_locks = 1;
    for (int page = 56; page < 60; page++) make_page(page, (page < 59) ? 4 : 0);
    request_unpack(56);
    request_unpack(57);
    request_unpack(58);
    page_op(59, OP_UNPACK, 0);
    repeat (20) @(negedge clk);
    if (u_dut.slot_active != 2'b11 || u_dut.u_queue.o_empty) fail("no request queued at reset");
    rst_n = 0;
    hold_locks = 0;
    unpack_valid = 1'b1;
    unpack_page = page_t'(56);
    repeat (3) begin
      @(negedge clk);
      if (unpack_ready || comp_rsp_ready) fail("ready in reset");
    end
    // Request the same pages from the first cycle after reset
    rst_n = 1;
    @(posedge clk);
    if (!unpack_ready) fail("unpack request not taken in the first cycle after reset");
    @(negedge clk);
    unpack_valid = 1'b0;
    if (u_dut.slot_active != '0 || page_op_busy || walk_busy || commit_busy) begin
      fail("operation survived the reset");
    end
    request_unpack(57);
    request_unpack(58);
    page_op_wait(59, OP_UNPACK);
    wait_idle();
    for (int page = 56; page < 60; page++) begin
      if (meta[page].header.state != PAGE_UNPACKED)
        fail($sformatf("page %0d not unpacked after reset", page));
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
