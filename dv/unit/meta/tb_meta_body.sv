// Metadata cache test of one cache size

module tb_meta_body
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 128,
  parameter addr_t META_BASE = 40'h40_0000_0000
) (
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned PAGE_BITS = 24;
  localparam int unsigned SETS = META_ENTRIES / 4;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned READ_TAGS = 96;
  localparam int unsigned WRITE_TAGS = 48;
  localparam int unsigned MSHRS = 8;

  // Cycles a miss takes to give back its way once the last operation woken by its fill has had
  // its answer, with a little slack
  localparam int unsigned RELEASE_CYCLES = 6;

  // Operation states in the tracker stub
  localparam int OP_QUEUED = 0;
  localparam int OP_INFLIGHT = 1;
  localparam int OP_PARKED = 2;
  localparam int OP_WAIT_DONE = 3;
  localparam int OP_FINISHED = 4;

  typedef struct {
    bit is_write;
    logic [1:0] kind;
    int tag;
    page_t page;
    line_t line;
    logic [3:0] code;
    data_t data;
    data_t raw;
    bit base_valid;
    logic [BASE_IDX_W-1:0] base_idx;
    bit bad_base;
    int state;
    int reason;
    int mshr;
    bit failed;
    bit zero_placed;
    field_t new_field;
    int granules;
  } op_t;

  typedef struct {
    addr_t addr;
    strb_t strb;
    data_t data;
    int uid;
  } exp_w_t;

  typedef struct {
    longint due;
    id_t id;
    logic [1:0] resp;
  } b_item_t;

  typedef struct {
    longint due;
    int mshr;
    page_t page;
    bit error;
  } fill_item_t;

  typedef struct {
    longint due;
    int uid;
  } delayed_t;

  //--------------------------------------------------------------------------
  // DUT

  logic clk;
  logic rst_n;
  logic lk_valid;
  meta_rd_req_t lk;
  logic lk_ready;
  logic wr_valid;
  comp_rsp_t wr;
  logic wr_ready;
  page_t probe_page;
  logic probe_base_valid;
  logic [BASE_IDX_W-1:0] probe_base_idx;
  logic mrsp_valid;
  meta_rsp_t mrsp;
  logic wdone_valid;
  meta_wdone_t wdone;
  wake_t wake;
  logic fg_ar_valid;
  dn_ar_t fg_ar;
  logic fg_ar_ready;
  logic fg_w_valid;
  dn_w_t fg_w;
  logic fg_w_ready;
  logic fill_ar_valid;
  dn_ar_t fill_ar;
  logic fill_ar_ready;
  logic fill_r_valid;
  dn_r_t fill_r;
  logic wb_w_valid;
  dn_w_t wb_w;
  logic wb_w_ready;
  logic b_valid;
  dn_b_t b;
  logic epoch;
  logic epoch_inc;
  logic chunk_avail;
  chunk_t chunk;
  logic chunk_take;
  logic lock_req_valid;
  logic lock_req_slot;
  page_t lock_req_page;
  logic lock_req_ready;
  logic lock_gnt_valid;
  logic lock_gnt_slot;
  logic lock_gnt_error;
  entry_t lock_gnt_entry;
  logic unlock_valid;
  logic unlock_slot;
  page_t unlock_page;
  logic unlock_write;
  entry_t unlock_entry;
  logic unlock_ready;
  logic unpack_valid;
  page_t unpack_page;
  logic unpack_ready;
  logic evict_valid;
  page_t evict_page;
  header_t evict_header;
  logic [15:0] evict_access;
  logic hot_valid;
  page_t hot_page;
  logic [15:0] hot_threshold;
  logic inval_req;
  logic inval_done;
  logic flush_req;
  logic enable;
  logic flush_done;
  logic flush_error;
  err_report_t [META_ERR_REPORTS-1:0] err;
  logic hit;
  logic miss;
  logic grow;

  imc_meta_cache #(
    .META_ENTRIES(META_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_meta_base(META_BASE),
    .i_enable(enable),
    .i_lk_valid(lk_valid),
    .i_lk(lk),
    .o_lk_ready(lk_ready),
    .i_wr_valid(wr_valid),
    .i_wr(wr),
    .o_wr_ready(wr_ready),
    .i_probe_page(probe_page),
    .o_probe_base_valid(probe_base_valid),
    .o_probe_base_idx(probe_base_idx),
    .o_mrsp_valid(mrsp_valid),
    .o_mrsp(mrsp),
    .o_wdone_valid(wdone_valid),
    .o_wdone(wdone),
    .o_wake(wake),
    .o_fg_ar_valid(fg_ar_valid),
    .o_fg_ar(fg_ar),
    .i_fg_ar_ready(fg_ar_ready),
    .o_fg_w_valid(fg_w_valid),
    .o_fg_w(fg_w),
    .i_fg_w_ready(fg_w_ready),
    .o_fill_ar_valid(fill_ar_valid),
    .o_fill_ar(fill_ar),
    .i_fill_ar_ready(fill_ar_ready),
    .i_fill_r_valid(fill_r_valid),
    .i_fill_r(fill_r),
    .o_wb_w_valid(wb_w_valid),
    .o_wb_w(wb_w),
    .i_wb_w_ready(wb_w_ready),
    .i_b_valid(b_valid),
    .i_b(b),
    .i_epoch(epoch),
    .o_epoch_inc(epoch_inc),
    .i_chunk_avail(chunk_avail),
    .i_chunk(chunk),
    .o_chunk_take(chunk_take),
    .i_lock_req_valid(lock_req_valid),
    .i_lock_req_slot(lock_req_slot),
    .i_lock_req_page(lock_req_page),
    .o_lock_req_ready(lock_req_ready),
    .o_lock_gnt_valid(lock_gnt_valid),
    .o_lock_gnt_slot(lock_gnt_slot),
    .o_lock_gnt_error(lock_gnt_error),
    .o_lock_gnt_entry(lock_gnt_entry),
    .i_unlock_valid(unlock_valid),
    .i_unlock_slot(unlock_slot),
    .i_unlock_page(unlock_page),
    .i_unlock_write(unlock_write),
    .i_unlock_entry(unlock_entry),
    .o_unlock_ready(unlock_ready),
    .o_unpack_valid(unpack_valid),
    .o_unpack_page(unpack_page),
    .i_unpack_ready(unpack_ready),
    .o_evict_valid(evict_valid),
    .o_evict_page(evict_page),
    .o_evict_header(evict_header),
    .o_evict_access(evict_access),
    .o_hot_valid(hot_valid),
    .o_hot_page(hot_page),
    .i_hot_threshold(hot_threshold),
    .i_inval_req(inval_req),
    .o_inval_done(inval_done),
    .i_flush_req(flush_req),
    .o_flush_done(flush_done),
    .o_flush_error(flush_error),
    .o_err(err),
    .o_hit(hit),
    .o_miss(miss),
    .o_grow(grow)
  );

  //--------------------------------------------------------------------------
  // Expected model state

  entry_t model[page_t];
  bit resident[page_t];
  bit model_dirty[page_t];
  int page_writes[page_t];
  bit lock_active[page_t];
  longint unlock_cycle[page_t];
  bit unpack_expected[page_t];
  bit wb_pending[page_t];
  bit wb_failed[page_t];
  bit wb_fail_always[page_t];
  bit way_miss_seen[int];
  int way_waiter[int];
  longint way_wait_end[int];
  longint model_cycle[page_t];
  longint wb_end_cycle[page_t];
  bit line_busy[int];
  bit poisoned_by_write[int];
  logic [DATA_W-1:0] mem[addr_t];

  op_t ops[int];
  int next_uid;
  int lk_queue[$];
  int wr_queue[$];
  int inflight[$];
  int parked[$];
  exp_w_t exp_w[int];
  int read_tags[$];
  int write_tags[$];
  dn_ar_t ar_seen[$];
  b_item_t b_queue[$];
  fill_item_t fill_queue[$];
  chunk_t chunks_taken[$];
  page_t fill_page[int];
  bit fill_active[int];
  bit fill_done_wait[int];
  int owed_mshr[int];
  int owed_page[page_t];
  int owed_by_mshr[int];
  longint owed_page_end[page_t];
  longint owed_mshr_end[int];
  delayed_t delayed[$];
  bit fill_error_page[page_t];
  bit fill_error_always[page_t];
  bit wb_error_next;
  bit fill_error_mark[int];
  int wait_by_tag[int];
  int lk_presented;
  int wr_presented;
  int reset_count;
  bit force_lookup;
  bit check_first_accept;
  page_t wb_slot_page[int];
  err_report_t err_expected[$];

  // Knobs set by the scenarios
  int fill_lat_min;
  int fill_lat_max;
  int b_lat_min;
  int b_lat_max;
  int wb_b_lat;
  int wake_delay_lk;
  int wake_delay_wr;
  bit miss_on_fill;
  int miss_on_fill_set;
  int miss_on_fill_next;
  int ready_pct;
  int chunk_mode;
  bit hold_fg_b;
  int write_err_pct;
  int next_chunk_value;
  int unpack_chunk_value;

  // Counters and the current cycle
  longint cycle;
  int errors;
  int checks;
  int answers;
  int epoch_count;
  int ar_count;
  int hit_count;
  int miss_count;
  int grow_count;
  int chunk_take_count;
  int park_count[8];
  int fill_errors_seen;
  int fill_errors_at_request[2];
  int write_errors_seen;
  int wb_seen;
  int unpacks_seen;
  int reached[string];
  string cover_names[] = '{
      "read",
      "read of a poison line",
      "read of an invalid code",
      "write slot 0",
      "write slot 1",
      "write slot 2",
      "write slot 3",
      "new chunk",
      "poison line rewritten raw",
      "miss joins an MSHR",
      "dirty way written back for a miss",
      "failed write-back tried again",
      "lookup in the first cycle after reset",
      "read of a line poisoned by a failed write",
      "hot page",
      "lock refused",
      "error reports of one source back to back",
      "error reports of two sources in one cycle",
      "write to a full page replayed behind another page's unpack",
      "miss waits while a page of its set is owed to its woken operations",
      "miss kept off a free way for earlier waiters of its set"
  };
  bit chunk_avail_prev;
  bit unpack_busy_prev;
  page_t unpack_page_prev;
  bit unpack_hold;
  bit err_valid_prev[META_ERR_REPORTS];
  wake_t wake_prev;

  // Lock ports
  int lock_want_slot;
  page_t lock_want_page;
  bit lock_want;
  bit lock_granted[2];
  bit lock_refused[2];
  int refusals;
  page_t lock_page_of[2];
  entry_t lock_entry_of[2];
  bit unlock_want;
  int unlock_want_slot;
  bit unlock_want_write;
  entry_t unlock_want_entry;
  page_t unpack_jobs[$];
  bit flush_seen;
  bit flush_error_seen;
  bit flush_active;
  longint flush_start_cycle;
  longint enable_off_cycle;
  longint last_retry_cycle;
  int retries_seen;
  err_report_t err_optional[$];
  bit inval_seen;
  int wb_beat_index;
  data_t wb_low_beat;

  //--------------------------------------------------------------------------
  // Helpers

  function automatic void cover_hit(string name);
    if (!reached.exists(name)) reached[name] = 0;
    reached[name]++;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("%0d entries, cycle %0d: %s", META_ENTRIES, cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic addr_t entry_addr(page_t page);
    return META_BASE + addr_t'({page, 7'b0});
  endfunction

  function automatic page_t make_page(int tag, int set);
    return page_t'((tag << SET_W) | set);
  endfunction

  function automatic int set_of(page_t page);
    return int'(page) % SETS;
  endfunction

  function automatic int line_key(page_t page, line_t line);
    return int'(page) * 64 + int'(line);
  endfunction

  function automatic entry_t get_model(page_t page);
    if (!model.exists(page)) model[page] = '0;
    return model[page];
  endfunction

  function automatic int granules_of(logic [3:0] code);
    case (code)
      CODE_REPEAT, CODE_BASE1: return 1;
      CODE_B8D1, CODE_B8D2, CODE_B4D1, CODE_BASE2: return 2;
      CODE_B8D4, CODE_B4D2, CODE_B2D1, CODE_BASE3: return 3;
      CODE_RAW: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int bytes_of(logic [3:0] code);
    case (code)
      CODE_REPEAT: return 8;
      CODE_B8D1: return 17;
      CODE_B8D2: return 25;
      CODE_B8D4: return 41;
      CODE_B4D1: return 22;
      CODE_B4D2: return 38;
      CODE_B2D1: return 38;
      CODE_BASE1: return 16;
      CODE_BASE2: return 32;
      CODE_BASE3: return 48;
      CODE_RAW: return 64;
      default: return 0;
    endcase
  endfunction

  function automatic data_t random_payload(logic [3:0] code);
    data_t data;
    int count;
    data  = '0;
    count = bytes_of(code);
    for (int i = 0; i < count; i++) data[i*8+:8] = 8'($urandom);
    return data;
  endfunction

  function automatic logic [3:0] random_code(bit with_base);
    logic [3:0] codes[9];
    int pick;
    codes = '{
        CODE_ZERO,
        CODE_REPEAT,
        CODE_B8D1,
        CODE_B8D2,
        CODE_B8D4,
        CODE_B4D1,
        CODE_B4D2,
        CODE_B2D1,
        CODE_RAW
    };
    if (with_base && ($urandom_range(0, 4) == 0)) return 4'(CODE_BASE1 + $urandom_range(0, 2));
    pick = $urandom_range(0, 8);
    return codes[pick];
  endfunction

  function automatic chunk_t new_chunk_value();
    next_chunk_value++;
    return chunk_t'(next_chunk_value);
  endfunction

  // Lay out a packed page with the bump rule
  function automatic entry_t build_packed(bit base_valid, logic [BASE_IDX_W-1:0] base_idx,
                                          int fill_pct, bit allow_bad);
    entry_t entry;
    int bump;
    int chunks;
    int dead;
    logic [3:0] code;
    int grans;
    entry = '0;
    bump = 0;
    chunks = 0;
    dead = 0;
    entry.header.state = PAGE_PACKED;
    entry.header.base_valid = base_valid;
    entry.header.base_idx = base_valid ? base_idx : '0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      code = ($urandom_range(0, 99) < fill_pct) ? random_code(base_valid) : CODE_ZERO;
      if (allow_bad && ($urandom_range(0, 15) == 0)) code = CODE_POISON;
      if (allow_bad && ($urandom_range(0, 31) == 0)) code = 4'd13;
      grans = granules_of(code);
      if (grans == 0) begin
        entry.field[line] = '{code: code, offset: '0};
        continue;
      end
      if ((bump % 4) + grans > 4) begin
        dead += 4 - (bump % 4);
        bump = (bump / 4 + 1) * 4;
      end
      if (bump >= 256) begin
        entry.field[line] = '{code: CODE_ZERO, offset: '0};
        continue;
      end
      if (bump / 32 == chunks) begin
        entry.ptr[chunks] = new_chunk_value();
        chunks++;
      end
      entry.field[line] = '{code: code, offset: OFFSET_W'(bump)};
      bump += grans;
    end
    entry.header.chunks = COUNT_W'(chunks);
    entry.header.bump   = BUMP_W'(bump);
    entry.header.dead   = DEAD_W'(dead);
    return entry;
  endfunction

  // An unpacked page with eight fresh chunks
  function automatic entry_t build_unpacked(entry_t old);
    entry_t entry;
    entry = '0;
    entry.header.state = PAGE_UNPACKED;
    entry.header.chunks = 4'd8;
    entry.header.bump = 9'd256;
    for (int idx = 0; idx < PAGE_CHUNKS; idx++) begin
      unpack_chunk_value++;
      entry.ptr[idx] = chunk_t'(unpack_chunk_value);
    end
    for (int line = 0; line < PAGE_LINES; line++) begin
      entry.field[line] = '{
          code: (old.field[line].code == CODE_POISON) ? CODE_POISON : CODE_RAW,
          offset: OFFSET_W'(line * 4)
      };
    end
    return entry;
  endfunction

  function automatic void store_entry(page_t page, entry_t entry);
    mem[entry_addr(page)] = entry[DATA_W-1:0];
    mem[entry_addr(page)+64] = entry[ENTRY_BITS-1:DATA_W];
    model[page] = entry;
  endfunction

  function automatic entry_t dram_entry(page_t page);
    entry_t entry;
    entry = '0;
    if (mem.exists(entry_addr(page))) entry[DATA_W-1:0] = mem[entry_addr(page)];
    if (mem.exists(entry_addr(page) + 64)) entry[ENTRY_BITS-1:DATA_W] = mem[entry_addr(page)+64];
    return entry;
  endfunction

  //--------------------------------------------------------------------------
  // Operations

  function automatic int new_op(bit is_write, logic [1:0] kind, page_t page, line_t line,
                                logic [3:0] code, bit bad_base);
    op_t op;
    entry_t entry;
    entry = get_model(page);
    op.is_write = is_write;
    op.kind = kind;
    op.tag = -1;
    op.page = page;
    op.line = line;
    op.code = code;
    op.data = random_payload(code);
    op.raw = random_payload(CODE_RAW);
    op.bad_base = bad_base;
    op.base_valid = entry.header.base_valid;
    op.base_idx = entry.header.base_idx;
    if (bad_base) begin
      op.base_valid = 1'b1;
      op.base_idx   = entry.header.base_idx + 1'b1;
    end
    op.state = OP_QUEUED;
    op.failed = 1'b0;
    op.zero_placed = 1'b0;
    next_uid++;
    ops[next_uid] = op;
    return next_uid;
  endfunction

  // Queue a read, unless a write to the line is outstanding
  function automatic bit issue_read(page_t page, line_t line, bit rmw);
    int uid;
    if (line_busy.exists(line_key(page, line))) return 1'b0;
    if (rmw ? (write_tags.size() == 0) : (read_tags.size() == 0)) return 1'b0;
    uid = new_op(1'b0, rmw ? 2'(LK_RMW) : 2'(LK_READ), page, line, CODE_ZERO, 1'b0);
    ops[uid].tag = rmw ? write_tags.pop_front() : read_tags.pop_front();
    lk_queue.push_back(uid);
    return 1'b1;
  endfunction

  // Queue a full write, one at a time per line
  function automatic bit issue_write(page_t page, line_t line, logic [3:0] code, bit bad_base);
    int uid;
    if (line_busy.exists(line_key(page, line))) return 1'b0;
    if (write_tags.size() == 0) return 1'b0;
    uid = new_op(1'b1, 2'(LK_WRITE), page, line, code, bad_base);
    ops[uid].tag = write_tags.pop_front();
    line_busy[line_key(page, line)] = 1'b1;
    wr_queue.push_back(uid);
    return 1'b1;
  endfunction

  function automatic void finish_op(int uid);
    ops[uid].state = OP_FINISHED;
    if (ops[uid].is_write) begin
      line_busy.delete(line_key(ops[uid].page, ops[uid].line));
      write_tags.push_back(ops[uid].tag);
    end else if (ops[uid].kind == LK_RMW) begin
      write_tags.push_back(ops[uid].tag);
    end else begin
      read_tags.push_back(ops[uid].tag);
    end
  endfunction

  function automatic void replay(int uid);
    entry_t entry;
    ops[uid].state = OP_QUEUED;
    if (ops[uid].is_write) begin
      // Take the base from the model again, as a replayed write does
      entry = get_model(ops[uid].page);
      ops[uid].base_valid = entry.header.base_valid;
      ops[uid].base_idx = entry.header.base_idx;
      wr_queue.push_front(uid);
    end else begin
      lk_queue.push_front(uid);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Placement as the rules give it

  typedef struct {
    int outcome;
    field_t field;
    header_t header;
    int granules;
    bit need_chunk;
    int ptr_idx;
    logic [OFFSET_W-1:0] offset;
    int how;
  } place_t;

  // How a slot was found
  localparam int HOW_UNPACKED = 0;
  localparam int HOW_IN_PLACE = 1;
  localparam int HOW_BUMP = 2;
  localparam int HOW_SKIP = 3;

  localparam int PL_ISSUE = 0;
  localparam int PL_ZERO = 1;
  localparam int PL_REPLAY = 2;
  localparam int PL_CHUNK = 3;
  localparam int PL_UNPACK = 4;

  function automatic place_t expect_place(op_t op, bit avail);
    place_t result;
    entry_t entry;
    field_t old;
    int g_new;
    int g_old;
    int bump;
    int skip;
    entry = get_model(op.page);
    old = entry.field[op.line];
    result.header = entry.header;
    result.field = old;
    result.need_chunk = 1'b0;
    result.granules = 0;
    result.outcome = PL_ISSUE;
    result.how = HOW_UNPACKED;
    g_new = granules_of(op.code);
    g_old = (old.code == CODE_POISON) ? 0 : granules_of(old.code);
    if ((op.base_valid != entry.header.base_valid)
        || (op.base_valid && (op.base_idx != entry.header.base_idx))) begin
      result.outcome = PL_REPLAY;
    end else if (entry.header.state == PAGE_UNPACKED) begin
      result.offset = OFFSET_W'(op.line * 4);
      if (old.code == CODE_POISON)
        result.field = '{code: CODE_RAW, offset: OFFSET_W'(op.line * 4)};
    end else if (op.code == CODE_ZERO) begin
      result.outcome = PL_ZERO;
      result.field = '{code: CODE_ZERO, offset: '0};
      result.header.dead = entry.header.dead + DEAD_W'(g_old);
    end else if (g_new <= g_old) begin
      result.how = HOW_IN_PLACE;
      result.offset = old.offset;
      result.field = '{code: op.code, offset: old.offset};
      result.header.dead = entry.header.dead + DEAD_W'(g_old - g_new);
      result.granules = g_new;
    end else begin
      bump = int'(entry.header.bump);
      skip = 0;
      result.how = HOW_BUMP;
      if ((bump % 4) + g_new > 4) begin
        result.how = HOW_SKIP;
        skip = 4 - (bump % 4);
        bump += skip;
      end
      if (bump >= 256) begin
        result.outcome = PL_UNPACK;
      end else begin
        result.need_chunk = (bump / 32 == int'(entry.header.chunks));
        if (result.need_chunk && !avail) begin
          result.outcome = PL_CHUNK;
        end else begin
          result.offset = OFFSET_W'(bump);
          result.field = '{code: op.code, offset: OFFSET_W'(bump)};
          result.header.bump = BUMP_W'(bump + g_new);
          result.header.dead = entry.header.dead + DEAD_W'(g_old + skip);
          if (result.need_chunk) result.header.chunks = entry.header.chunks + 1'b1;
          result.granules = g_new;
        end
      end
    end
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Answer checks

  function automatic int count_busy_ways(int set);
    page_t busy[page_t];
    foreach (page_writes[page]) begin
      if ((page_writes[page] > 0) && (set_of(page) == set)) busy[page] = 1'b1;
    end
    foreach (lock_active[page]) begin
      if ((lock_active[page] || recently_unlocked(page)) && (set_of(page) == set))
        busy[page] = 1'b1;
    end
    foreach (fill_active[m]) begin
      if (fill_active[m] && (set_of(fill_page[m]) == set)) busy[fill_page[m]] = 1'b1;
    end

    // A dirty way is written back before it is replaced
    foreach (resident[page]) begin
      if (resident[page] && (set_of(
              page
          ) == set) && ((model_dirty.exists(
              page
          ) && model_dirty[page]) || (wb_pending.exists(
              page
          ) && wb_pending[page]) || (wb_end_cycle.exists(
              page
          ) && (cycle - wb_end_cycle[page] <= 3)) || (wb_failed.exists(
              page
          ) && wb_failed[page]))) begin
        busy[page] = 1'b1;
      end
    end
    foreach (parked[i]) begin
      if ((ops[parked[i]].reason == PARK_MSHR_FILL) && (set_of(ops[parked[i]].page) == set)) begin
        busy[ops[parked[i]].page] = 1'b1;
      end
    end
    foreach (owed_page[page]) begin
      if (page_owed(page) && (set_of(page) == set)) busy[page] = 1'b1;
    end

    // A zero write ahead in the lookup may hold a pin without an answer yet
    foreach (inflight[i]) begin
      if (ops[inflight[i]].is_write && (set_of(ops[inflight[i]].page) == set)) begin
        busy[ops[inflight[i]].page] = 1'b1;
      end
    end
    return busy.num();
  endfunction

  function automatic int count_busy_mshrs();
    bit busy[int];
    foreach (fill_active[m]) if (fill_active[m] || fill_done_wait[m]) busy[m] = 1'b1;
    foreach (parked[i])
    if (ops[parked[i]].reason == PARK_MSHR_FILL) busy[ops[parked[i]].mshr] = 1'b1;
    foreach (owed_by_mshr[m]) begin
      if ((owed_by_mshr[m] > 0)
          || (owed_mshr_end.exists(m) && (cycle - owed_mshr_end[m] <= RELEASE_CYCLES))) begin
        busy[m] = 1'b1;
      end
    end
    return busy.num();
  endfunction

  // A filled page stays with its miss until every operation woken by the fill has looked it up
  // again, and for the few cycles that the miss takes to let it go
  function automatic bit page_owed(page_t page);
    return (owed_page.exists(page) && (owed_page[page] > 0))
        || (owed_page_end.exists(page) && (cycle - owed_page_end[page] <= RELEASE_CYCLES));
  endfunction

  // Send a woken operation back to the lookup after the delay of its port, and record what its
  // fill owes it
  function automatic void wake_op(int uid);
    int delay;
    if (ops[uid].reason == PARK_MSHR_FILL) begin
      owed_mshr[uid] = ops[uid].mshr;
      if (!owed_page.exists(ops[uid].page)) owed_page[ops[uid].page] = 0;
      owed_page[ops[uid].page]++;
      if (!owed_by_mshr.exists(ops[uid].mshr)) owed_by_mshr[ops[uid].mshr] = 0;
      owed_by_mshr[ops[uid].mshr]++;
    end
    delay = ops[uid].is_write ? wake_delay_wr : wake_delay_lk;
    if (delay == 0) begin
      replay(uid);
    end else begin
      ops[uid].state = OP_PARKED;
      delayed.push_back('{due: cycle + delay, uid: uid});
    end
  endfunction

  // Settle what a fill owed to an operation once the operation has looked up again
  function automatic void settle_owed(int uid);
    int m;
    if (!owed_mshr.exists(uid)) return;
    m = owed_mshr[uid];
    owed_mshr.delete(uid);
    owed_page[ops[uid].page]--;
    if (owed_page[ops[uid].page] == 0) owed_page_end[ops[uid].page] = cycle;
    owed_by_mshr[m]--;
    if (owed_by_mshr[m] == 0) owed_mshr_end[m] = cycle;
  endfunction

  function automatic bit event_now(op_t op);
    wake_t events[2];
    events = '{wake, wake_prev};
    foreach (events[i]) begin
      case (op.reason)
        PARK_MSHR_FILL: if (events[i].fill && (events[i].fill_mshr == 3'(op.mshr))) return 1'b1;
        PARK_MSHR_FREE: if (events[i].mshr_free) return 1'b1;
        PARK_WAY_FREE: if (events[i].way_free) return 1'b1;
        PARK_LOCK: if (events[i].unlock && (events[i].unlock_page == op.page)) return 1'b1;
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  // Park an operation, or replay it when its event has already fired
  function automatic void park(int uid, int reason, int mshr);
    ops[uid].reason = reason;
    ops[uid].mshr   = mshr;
    park_count[reason]++;
    if (reason == PARK_REPLAY) begin
      wake_op(uid);
      return;
    end
    if ((reason == PARK_MSHR_FILL) && event_now(
            ops[uid]
        ) && wake.fill_error && (wake.fill_mshr == 3'(mshr))) begin
      fail_parked(uid);
      return;
    end
    if (event_now(ops[uid])) begin
      wake_op(uid);
      return;
    end
    ops[uid].state = OP_PARKED;
    parked.push_back(uid);
  endfunction

  function automatic void fail_parked(int uid);
    ops[uid].failed = 1'b1;
    finish_op(uid);
  endfunction

  // Find an operation of the set that waits for a way, or did until a few cycles ago, or a
  // page lock of the set that may
  function automatic bit earlier_way_waiter(int uid);
    int set;
    set = set_of(ops[uid].page);
    foreach (way_waiter[other]) begin
      if ((other != uid) && (way_waiter[other] == set)) return 1'b1;
    end
    if (way_wait_end.exists(set) && (cycle - way_wait_end[set] <= 4)) return 1'b1;
    for (int slot = 0; slot < 2; slot++) begin
      if (lock_want_granted_check(1'(slot)) && !lock_refused[slot]
          && (set_of(lock_page_of[slot]) == set)) begin
        return 1'b1;
      end
    end
    return lock_want && (set_of(lock_want_page) == set);
  endfunction

  function automatic void check_miss_park(int uid, int reason, int mshr);
    op_t op;
    op = ops[uid];
    check(!(resident.exists(op.page) && resident[op.page]), $sformatf(
          "miss answer for resident page %0h", op.page));
    foreach (parked[i]) begin
      if ((reason == PARK_MSHR_FILL) && (ops[parked[i]].reason == PARK_MSHR_FILL)
          && (ops[parked[i]].mshr == mshr)) begin
        check(ops[parked[i]].page == op.page, "two pages parked on one MSHR");
        cover_hit("miss joins an MSHR");
        break;
      end
    end
    if (reason == PARK_WAY_FREE) begin
      way_miss_seen[set_of(op.page)] = 1'b1;
      foreach (owed_page[page]) begin
        if ((owed_page[page] > 0) && (set_of(page) == set_of(op.page))) begin
          cover_hit("miss waits while a page of its set is owed to its woken operations");
        end
      end
    end
    case (reason)
      PARK_MSHR_FILL: check(mshr < MSHRS, "MSHR index out of range");
      PARK_MSHR_FREE:
      check(count_busy_mshrs() + 2 >= MSHRS, $sformatf(
            "PARK_MSHR_FREE with %0d MSHRs busy", count_busy_mshrs()));
      PARK_WAY_FREE: begin
        if (count_busy_ways(set_of(op.page)) < 4) begin
          check(earlier_way_waiter(uid), $sformatf(
                "PARK_WAY_FREE with %0d ways busy in set %0d and no earlier waiter",
                count_busy_ways(set_of(op.page)), set_of(op.page)));
          cover_hit("miss kept off a free way for earlier waiters of its set");
        end
      end
      default: fail($sformatf("miss answered with reason %0d", reason));
    endcase
  endfunction

  function automatic bit is_locked(page_t page);
    return lock_active.exists(page) && lock_active[page];
  endfunction

  function automatic bit recently_unlocked(page_t page);
    return unlock_cycle.exists(page) && (cycle - unlock_cycle[page] <= 3);
  endfunction

  // Check a read answer against the model
  function automatic void check_read(int uid, meta_rsp_t rsp);
    op_t op;
    entry_t entry;
    field_t field;
    dn_ar_t expected;
    int found;
    op = ops[uid];
    entry = get_model(op.page);
    field = entry.field[op.line];
    if ((field.code == CODE_POISON) && poisoned_by_write.exists(line_key(op.page, op.line))) begin
      cover_hit("read of a line poisoned by a failed write");
    end
    cover_hit(
        (field.code == CODE_POISON) ? "read of a poison line" :
              (field.code > CODE_RAW) ? "read of an invalid code" : "read");
    if (field.code == CODE_ZERO) begin
      check(rsp.status == MRSP_ZERO, $sformatf(
            "page %0h line %0d: ZERO line answered %0d", op.page, op.line, rsp.status));
    end else if ((field.code == CODE_POISON) || (field.code > CODE_RAW)) begin
      check(rsp.status == MRSP_ERROR, $sformatf(
            "page %0h line %0d: code %0d answered %0d", op.page, op.line, field.code, rsp.status));
      if (field.code != CODE_POISON) begin
        err_expected.push_back('{valid: 1'b1, kind: ERR_CODE, addr: '0});
      end
    end else begin
      check(rsp.status == MRSP_ISSUED, $sformatf(
            "page %0h line %0d: code %0d answered %0d", op.page, op.line, field.code, rsp.status));
      check((rsp.code == field.code) && (rsp.gran == field.offset[1:0]),
            "read answer code or gran");
      expected.addr = addr_t'({entry.ptr[field.offset[7:5]], field.offset[4:2], 6'b0});
      expected.id = (op.kind == LK_RMW) ? (DNID_RMW_BASE | id_t'(op.tag)) : id_t'(op.tag);
      found = -1;
      foreach (ar_seen[i]) if ((found < 0) && (ar_seen[i].id == expected.id)) found = i;
      if (found < 0) begin
        fail($sformatf("no read request seen for tag %0d", op.tag));
      end else begin
        check(ar_seen[found].addr == expected.addr, $sformatf(
              "read address %0h, expected %0h", ar_seen[found].addr, expected.addr));
        check(ar_seen[found].len == 1'b0, "read length");
        check(
            (ar_seen[found].ctx.code == field.code)
              && (ar_seen[found].ctx.gran == field.offset[1:0])
              && (ar_seen[found].ctx.base_valid == entry.header.base_valid)
              && (ar_seen[found].ctx.base_idx == entry.header.base_idx)
              && ar_seen[found].ctx.counted,
            "read context");
        ar_seen.delete(found);
      end
    end
    finish_op(uid);
  endfunction

  // Apply a placement to the model and set up the expected write
  function automatic void apply_place(int uid, place_t pl);
    op_t op;
    entry_t entry;
    chunk_t ptr;
    exp_w_t w;
    op = ops[uid];
    entry = get_model(op.page);
    if (pl.need_chunk) begin
      if (chunks_taken.size() == 0) begin
        fail("placement needed a chunk that was not taken");
        ptr = '0;
      end else begin
        ptr = chunks_taken.pop_front();
      end
      entry.ptr[entry.header.chunks] = ptr;
    end
    entry.header = pl.header;
    model[op.page] = entry;
    model_dirty[op.page] = 1'b1;
    model_cycle[op.page] = cycle;
    ops[uid].new_field = pl.field;
    ops[uid].granules = pl.granules;
    if (!page_writes.exists(op.page)) page_writes[op.page] = 0;
    page_writes[op.page]++;
    if (pl.outcome == PL_ZERO) return;
    w.uid  = uid;
    w.addr = addr_t'({entry.ptr[pl.offset[7:5]], pl.offset[4:2], 6'b0});
    if (entry.header.state == PAGE_UNPACKED) begin
      w.data = op.raw;
      w.strb = '1;
    end else begin
      w.data = op.data << (128 * pl.offset[1:0]);
      w.strb = '0;
      for (int g = 0; g < pl.granules; g++) w.strb[(pl.offset[1:0]+g)*16+:16] = 16'hFFFF;
    end
    exp_w[op.tag] = w;
  endfunction

  // Write finished: the field takes its new value or becomes POISON
  function automatic void write_finished(int uid, bit error);
    op_t op;
    entry_t entry;
    op = ops[uid];
    entry = get_model(op.page);
    if (error) begin
      poisoned_by_write[line_key(op.page, op.line)] = 1'b1;
      // POISON owns no space: offset 0 in a packed page, 4L in an unpacked one
      entry.field[op.line] = '{
          code: CODE_POISON,
          offset: (entry.header.state == PAGE_PACKED) ? '0 : op.new_field.offset
      };
      if (entry.header.state == PAGE_PACKED) begin
        entry.header.dead = entry.header.dead + DEAD_W'(op.granules);
      end
    end else begin
      entry.field[op.line] = op.new_field;
    end
    model[op.page] = entry;
    model_dirty[op.page] = 1'b1;
    model_cycle[op.page] = cycle;
    page_writes[op.page]--;
    finish_op(uid);
  endfunction

  function automatic void check_write(int uid, meta_rsp_t rsp);
    op_t op;
    place_t pl;
    entry_t entry;
    logic [3:0] old_code;
    op = ops[uid];
    entry = get_model(op.page);
    old_code = entry.field[op.line].code;
    pl = expect_place(op, chunk_avail_prev);
    case (pl.outcome)
      PL_REPLAY: begin
        check((rsp.status == MRSP_PARK) && (rsp.reason == PARK_REPLAY), $sformatf(
              "write with a stale base answered %0d/%0d", rsp.status, rsp.reason));
        ops[uid].bad_base = 1'b0;
        park(uid, PARK_REPLAY, 0);
      end
      PL_CHUNK: begin
        check((rsp.status == MRSP_PARK) && (rsp.reason == PARK_CHUNK), $sformatf(
              "write needing a chunk answered %0d/%0d", rsp.status, rsp.reason));
        park(uid, PARK_CHUNK, 0);
      end
      PL_UNPACK: begin
        // The request port holds another page's unpack, so the write looks its line up again
        if (unpack_busy_prev && (unpack_page_prev != op.page)) begin
          check((rsp.status == MRSP_PARK) && (rsp.reason == PARK_REPLAY), $sformatf(
                "write to a full page behind another page's unpack answered %0d/%0d",
                rsp.status,
                rsp.reason
                ));
          cover_hit("write to a full page replayed behind another page's unpack");
          park(uid, PARK_REPLAY, 0);
        end else begin
          check((rsp.status == MRSP_PARK) && (rsp.reason == PARK_LOCK), $sformatf(
                "write to a full page answered %0d/%0d", rsp.status, rsp.reason));
          unpack_expected[op.page] = 1'b1;
          park(uid, PARK_LOCK, 0);
        end
      end
      PL_ZERO: begin
        // Answered at once and finished by its field commit
        check((rsp.status == MRSP_ISSUED) && (rsp.code == CODE_ZERO), $sformatf(
              "zero write answered %0d code %0d", rsp.status, rsp.code));
        apply_place(uid, pl);
        cover_hit("zero write");
        ops[uid].state = OP_WAIT_DONE;
        wait_by_tag[ops[uid].tag] = uid;
      end
      default: begin
        check(rsp.status == MRSP_ISSUED, $sformatf(
              "page %0h line %0d write answered %0d/%0d", op.page, op.line, rsp.status, rsp.reason
              ));
        if (rsp.status == MRSP_ISSUED) begin
          check(rsp.gran == pl.offset[1:0], "write answer gran");
          cover_hit($sformatf("write slot %0d", pl.how));
          if (pl.need_chunk) cover_hit("new chunk");
          if ((pl.how == HOW_UNPACKED) && (pl.field.code == CODE_RAW)
              && (op.code != CODE_RAW) && (op.code != CODE_ZERO)) begin
            cover_hit("unpacked write of a compressed code");
          end
          if ((pl.how == HOW_UNPACKED) && (old_code == CODE_POISON)) begin
            cover_hit("poison line rewritten raw");
          end
          apply_place(uid, pl);
          ops[uid].state = OP_WAIT_DONE;
          wait_by_tag[ops[uid].tag] = uid;
        end
      end
    endcase
  endfunction

  // Match one answer to the oldest operation in the lookup
  function automatic void take_answer(meta_rsp_t rsp);
    int uid;
    bit was_waiting;
    answers++;

    // Every lookup is answered in order
    if (inflight.size() == 0) begin
      fail($sformatf("answer kind %0d tag %0d with nothing in the lookup", rsp.kind, rsp.tag));
      return;
    end
    uid = inflight[0];
    inflight.pop_front();
    if ((ops[uid].kind != rsp.kind) || (ops[uid].tag != int'(rsp.tag))) begin
      fail($sformatf(
           "answer kind %0d tag %0d, oldest lookup kind %0d tag %0d",
           rsp.kind,
           rsp.tag,
           ops[uid].kind,
           ops[uid].tag
           ));
      return;
    end
    settle_owed(uid);

    // End the way wait of the operation, which a miss that finds no MSHR keeps
    was_waiting = way_waiter.exists(uid);
    if (was_waiting) begin
      way_wait_end[way_waiter[uid]] = cycle;
      way_waiter.delete(uid);
    end

    // A write to a way reserved by a miss's write-back waits for the next freed way
    if ((rsp.status == MRSP_PARK) && (rsp.reason == PARK_WAY_FREE) && ops[uid].is_write
        && resident.exists(
            ops[uid].page
        ) && resident[ops[uid].page]) begin
      check((wb_pending.exists(ops[uid].page) && wb_pending[ops[uid].page]) || wb_end_cycle.exists(
            ops[uid].page) || way_miss_seen.exists(set_of(ops[uid].page)) || (lock_want && (set_of(
            lock_want_page) == set_of(ops[uid].page))), $sformatf(
            "write to page %0h held with no miss waiting for a way of its set", ops[uid].page));
      cover_hit("write held on a way reserved for a miss");
      park(uid, PARK_WAY_FREE, 0);
      return;
    end

    // Misses and locks
    if ((rsp.status == MRSP_PARK) && (rsp.reason inside {PARK_MSHR_FILL, PARK_MSHR_FREE,
                                                          PARK_WAY_FREE})) begin
      check_miss_park(uid, rsp.reason, rsp.mshr);
      park(uid, rsp.reason, rsp.mshr);
      if ((rsp.reason == PARK_WAY_FREE) || ((rsp.reason == PARK_MSHR_FREE) && was_waiting)) begin
        way_waiter[uid] = set_of(ops[uid].page);
      end
      return;
    end
    check(resident.exists(ops[uid].page) && resident[ops[uid].page], $sformatf(
          "hit answer for page %0h that is not resident", ops[uid].page));
    if ((rsp.status == MRSP_PARK) && (rsp.reason == PARK_LOCK) && (is_locked(
            ops[uid].page
        ) || recently_unlocked(
            ops[uid].page
        ))) begin
      // A write to a full page may still ask for another unpack
      if (ops[uid].is_write && (expect_place(
              ops[uid], chunk_avail_prev
          ).outcome == PL_UNPACK)) begin
        unpack_expected[ops[uid].page] = 1'b1;
      end
      park(uid, PARK_LOCK, 0);
      return;
    end
    check(!(lock_active.exists(ops[uid].page) && lock_active[ops[uid].page] && lock_granted_page(
          ops[uid].page)), $sformatf(
          "answer %0d for page %0h while its lock is granted", rsp.status, ops[uid].page));

    if (ops[uid].is_write) check_write(uid, rsp);
    else check_read(uid, rsp);
  endfunction

  function automatic bit lock_granted_page(page_t page);
    for (int slot = 0; slot < 2; slot++) begin
      if (lock_granted[slot] && (lock_page_of[slot] == page)) return 1'b1;
    end
    return 1'b0;
  endfunction

  //--------------------------------------------------------------------------
  // Clock, reset and watchdog

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  //--------------------------------------------------------------------------
  // Per-cycle monitor and driver

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      monitor();
    end else begin
      check(!lk_ready && !wr_ready && !lock_req_ready && !unlock_ready, "ready during reset");
    end
    drive();
  end

  task automatic monitor();
    int uid;
    page_t page;
    int m;
    exp_w_t w;
    entry_t entry;
    bit error;
    bit retried;

    // A lookup presented in the first cycle after reset is taken
    if (check_first_accept) begin
      check(lk_valid && lk_ready, "lookup not taken in the first cycle after reset");
      check_first_accept = 1'b0;
      cover_hit("lookup in the first cycle after reset");
    end

    // Lookups accepted in this cycle enter the lookup in order
    if (wr_valid && wr_ready) begin
      uid = wr_presented;
      foreach (wr_queue[i])
      if (wr_queue[i] == uid) begin
        wr_queue.delete(i);
        break;
      end
      ops[uid].state = OP_INFLIGHT;
      inflight.push_back(uid);
    end
    if (lk_valid && lk_ready) begin
      uid = lk_presented;
      foreach (lk_queue[i])
      if (lk_queue[i] == uid) begin
        lk_queue.delete(i);
        break;
      end
      ops[uid].state = OP_INFLIGHT;
      inflight.push_back(uid);
    end
    check(!(lk_valid && lk_ready && wr_valid && wr_ready), "two lookups accepted in one cycle");

    // Chunks taken
    if (chunk_take) begin
      check(chunk_avail, "chunk taken while none is available");
      chunks_taken.push_back(chunk);
      chunk_take_count++;
    end

    // Read requests, matched when their answer arrives
    if (fg_ar_valid && fg_ar_ready) begin
      ar_seen.push_back(fg_ar);
      ar_count++;
    end
    if (epoch_inc) epoch_count++;

    // Answers before the events of this cycle
    if (mrsp_valid) take_answer(mrsp);

    // Foreground writes
    if (fg_w_valid && fg_w_ready) begin
      check(fg_w.id[7:6] == 2'b10, "foreground write ID class");
      if (!exp_w.exists(fg_w.id[5:0])) begin
        fail($sformatf("unexpected foreground write ID %0h", fg_w.id));
      end else begin
        w = exp_w[fg_w.id[5:0]];
        check(fg_w.addr == w.addr, $sformatf("write address %0h, expected %0h", fg_w.addr, w.addr));
        check(fg_w.strb == w.strb, $sformatf("write strobes %0h, expected %0h", fg_w.strb, w.strb));
        for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
          if (w.strb[byte_idx]) begin
            check(fg_w.data[byte_idx*8+:8] == w.data[byte_idx*8+:8], "write data");
          end
        end
        check(fg_w.last && (fg_w.len == 1'b0), "write is one beat");
        exp_w.delete(fg_w.id[5:0]);
        b_queue.push_back('{due: cycle + $urandom_range(b_lat_min, b_lat_max), id: fg_w.id,
                          resp: ($urandom_range(0, 99) < write_err_pct) ? RESP_SLVERR : RESP_OKAY
                          });
      end
    end

    // Writes finished
    if (wdone_valid) begin
      uid = wait_by_tag.exists(int'(wdone.wtag)) ? wait_by_tag[int'(wdone.wtag)] : -1;
      if (uid >= 0) wait_by_tag.delete(int'(wdone.wtag));
      if (uid < 0) begin
        fail($sformatf("write done for idle tag %0d", wdone.wtag));
      end else begin
        if (wdone.error) begin
          write_errors_seen++;
          err_expected.push_back('{valid: 1'b1, kind: ERR_FG_WRITE,
                                 addr: addr_t'({ops[uid].page, ops[uid].line, 6'b0})});
        end
        check(wdone.error == ops[uid].failed, "write done error flag");
        write_finished(uid, wdone.error);
      end
    end

    // Fill requests
    if (fill_ar_valid && fill_ar_ready) begin
      m = int'(fill_ar.id[2:0]);
      page = page_t'((fill_ar.addr - META_BASE) >> 7);
      check(fill_ar.id[7:3] == 5'b11000, "fill ID class");
      check(fill_ar.len == 1'b1, "fill is two beats");
      check(fill_ar.addr[6:0] == '0, "fill address aligned");
      check(!(fill_active.exists(m) && fill_active[m]), "fill on a busy MSHR");
      foreach (fill_active[k]) begin
        check(!(fill_active[k] && (fill_page[k] == page)), $sformatf("two fills for page %0h", page
              ));
      end
      check(!(wb_pending.exists(page) && wb_pending[page]), $sformatf(
            "fill of page %0h before its write-back completed", page));
      check(!(resident.exists(page) && resident[page]), "fill of a resident page");
      fill_page[m]   = page;
      fill_active[m] = 1'b1;
      fill_queue.push_back('{due: cycle + $urandom_range(fill_lat_min, fill_lat_max), mshr: m,
                           page: page,
                           error: fill_error_page.exists(page) || fill_error_always.exists(page)});
      if (fill_error_page.exists(page)) fill_error_page.delete(page);
    end

    // Write-back bursts
    if (wb_w_valid && wb_w_ready) begin
      check(wb_w.id[7:3] == 5'b11000, "write-back ID class");
      check(wb_w.len == 1'b1 && wb_w.strb == '1, "write-back is two full beats");
      check(wb_w.last == (wb_beat_index == 1), "write-back last beat");
      if (wb_beat_index == 0) begin
        wb_low_beat   = wb_w.data;
        wb_beat_index = 1;
      end else begin
        wb_beat_index = 0;
        page = page_t'((wb_w.addr - META_BASE) >> 7);
        entry = {wb_w.data, wb_low_beat};
        error = wb_error_next || (wb_fail_always.exists(page) && wb_fail_always[page]);

        // A resident entry is written back, and the entry can change between its read and
        // this beat, so it is compared only when the model has been still for a while
        check(resident.exists(page) && resident[page], $sformatf(
              "write-back of page %0h that is not resident", page));
        if (!(page_writes.exists(
                page
            ) && page_writes[page] > 0) && !lock_granted_page(
                page
            ) && !(lock_active.exists(
                page
            ) && lock_active[page]) && !(model_cycle.exists(
                page
            ) && (cycle - model_cycle[page] < 32))) begin
          check(entry == get_model(page), $sformatf(
                "write-back of page %0h differs from the model", page));
          if (!error && (entry == get_model(page))) model_dirty[page] = 1'b0;
        end
        foreach (parked[i]) begin
          if ((ops[parked[i]].reason == PARK_WAY_FREE) && (ops[parked[i]].page[$clog2(
                  META_ENTRIES/4
              )-1:0] == page[$clog2(
                  META_ENTRIES/4
              )-1:0])) begin
            cover_hit("dirty way written back for a miss");
            break;
          end
        end
        retried = wb_failed.exists(page) && wb_failed[page];
        if (retried) cover_hit("failed write-back tried again");
        wb_failed[page] = error;

        // Outside a FLUSH only the automatic retry writes a failed entry. It runs while the
        // block is enabled, once in META_ENTRIES cycles at most, beats delayed by a few cycles.
        if (retried && !flush_active) begin
          check(enable || (cycle - enable_off_cycle < 8), $sformatf(
                "automatic retry of page %0h while the block is disabled", page));
          check((retries_seen == 0) || (cycle - last_retry_cycle >= META_ENTRIES / 2), $sformatf(
                "automatic retry of page %0h %0d cycles after the previous one",
                page,
                cycle - last_retry_cycle
                ));
          last_retry_cycle = cycle;
          retries_seen++;
          cover_hit("automatic retry");
        end

        // A failed write-back leaves DRAM as it was
        if (!error) begin
          mem[entry_addr(page)] = entry[DATA_W-1:0];
          mem[entry_addr(page)+64] = entry[ENTRY_BITS-1:DATA_W];
        end
        wb_slot_page[int'(wb_w.id[2:0])] = page;
        wb_pending[page] = 1'b1;
        wb_seen++;
        b_queue.push_back('{due: cycle + wb_b_lat, id: wb_w.id,
                          resp: error ? RESP_SLVERR : RESP_OKAY});
        if (error) begin
          // An automatic retry that fails again makes no report, and one taken just before a
          // FLUSH started may still be on its way
          if (!retried || (flush_active && (cycle - flush_start_cycle > 8))) begin
            err_expected.push_back('{valid: 1'b1, kind: ERR_WRITEBACK, addr: entry_addr(page)});
          end else if (flush_active) begin
            err_optional.push_back('{valid: 1'b1, kind: ERR_WRITEBACK, addr: entry_addr(page)});
          end
          wb_error_next = 1'b0;
        end
      end
    end

    // Evictions
    if (evict_valid) begin
      check(resident.exists(evict_page) && resident[evict_page], $sformatf(
            "eviction of page %0h that is not resident", evict_page));
      check(evict_header == get_model(evict_page).header, "evicted header differs from the model");
      check(!(page_writes.exists(evict_page) && page_writes[evict_page] > 0),
            "page with writes in flight evicted");
      check(!lock_granted_page(evict_page), "locked page evicted");
      check(!(wb_pending.exists(evict_page) && wb_pending[evict_page]), $sformatf(
            "page %0h evicted while its write-back runs", evict_page));
      check(dram_entry(evict_page) == get_model(evict_page), $sformatf(
            "page %0h evicted with its DRAM entry behind the model", evict_page));
      check(!(owed_page.exists(evict_page) && (owed_page[evict_page] > 0)), $sformatf(
            "page %0h evicted before every operation woken by its fill looked it up again",
            evict_page));
      resident[evict_page] = 1'b0;
    end

    // Events: fills installed and MSHRs freed
    if (wake.mshr_free) begin
      foreach (fill_done_wait[k]) fill_done_wait[k] = 1'b0;
    end
    if (wake.fill) begin
      m = int'(wake.fill_mshr);
      check(fill_active.exists(m) && fill_active[m], "fill event for an idle MSHR");
      if (fill_active.exists(m) && fill_active[m]) begin
        page = fill_page[m];
        fill_active[m] = 1'b0;
        fill_done_wait[m] = 1'b1;
        if (wake.fill_error) begin
          fill_errors_seen++;
          err_expected.push_back('{valid: 1'b1, kind: ERR_FILL, addr: entry_addr(page)});
        end else begin
          resident[page] = 1'b1;
          model_dirty[page] = 1'b0;

          // Send a read of another page of the set right behind each fill there
          if (miss_on_fill && (set_of(page) == miss_on_fill_set)) begin
            void'(issue_read(make_page(miss_on_fill_next, miss_on_fill_set), 6'd0, 1'b0));
            miss_on_fill_next = (miss_on_fill_next == 159) ? 141 : miss_on_fill_next + 1;
          end
        end
        foreach (parked[i]) begin
          if ((ops[parked[i]].reason == PARK_MSHR_FILL) && (ops[parked[i]].mshr == m)) begin
            check(ops[parked[i]].page == page, $sformatf(
                  "operation on page %0h parked on the fill of page %0h", ops[parked[i]].page, page
                  ));
          end
        end
      end
    end

    // Write-back responses are dealt in drive(); unlocks and grants here
    if (lock_gnt_valid && lock_gnt_error) begin
      // A refused lock: the fill of the page failed, and nothing is locked
      page = lock_page_of[lock_gnt_slot];
      check(lock_want_granted_check(lock_gnt_slot), "refusal for a slot that asked for no lock");
      check(fill_error_always.exists(page), $sformatf(
            "lock of page %0h refused without a failing fill", page));
      check(!lock_refused[lock_gnt_slot], "second refusal of one lock request");
      check(fill_errors_seen > fill_errors_at_request[lock_gnt_slot], $sformatf(
            "lock of page %0h refused before a fill of it failed", page));
      lock_active[page] = 1'b0;
      lock_refused[lock_gnt_slot] = 1'b1;
      refusals++;
    end else if (lock_gnt_valid) begin
      check(lock_want_granted_check(lock_gnt_slot), "grant for a slot that asked for no lock");
      page = lock_page_of[lock_gnt_slot];
      check(lock_gnt_entry == get_model(page), $sformatf("locked entry of page %0h differs", page));
      check(!(page_writes.exists(page) && (page_writes[page] > 0)), $sformatf(
            "lock of page %0h granted with writes in flight", page));
      lock_granted[lock_gnt_slot]  = 1'b1;
      lock_entry_of[lock_gnt_slot] = lock_gnt_entry;
    end
    if (unlock_valid && unlock_ready) begin
      page = unlock_page;
      lock_active[page] = 1'b0;
      unlock_cycle[page] = cycle;
      lock_granted[unlock_slot] = 1'b0;
      if (unlock_write) begin
        model[page] = unlock_entry;
        model_dirty[page] = 1'b1;
        model_cycle[page] = cycle;
      end
      unlock_want = 1'b0;
    end
    if (lock_req_valid && lock_req_ready) begin
      lock_active[lock_req_page] = 1'b1;
      lock_refused[lock_req_slot] = 1'b0;
      fill_errors_at_request[lock_req_slot] = fill_errors_seen;
      lock_want = 1'b0;
    end
    if (unpack_valid && unpack_ready) begin
      check(unpack_expected.exists(unpack_page) && unpack_expected[unpack_page], $sformatf(
            "unpack of page %0h that no write needs", unpack_page));
      unpack_expected[unpack_page] = 1'b0;
      unpack_jobs.push_back(unpack_page);
      unpacks_seen++;
    end

    // Error reports, every element of every cycle
    foreach (err[source]) begin
      if (err[source].valid) begin
        m = -1;
        foreach (err_expected[i]) begin
          if ((m < 0) && (err_expected[i].kind == err[source].kind)
              && (err_expected[i].addr == err[source].addr)) begin
            m = i;
          end
        end
        if (m < 0) begin
          foreach (err_optional[i]) begin
            if ((m < 0) && (err_optional[i].kind == err[source].kind)
                && (err_optional[i].addr == err[source].addr)) begin
              m = i;
            end
          end
          if (m < 0) begin
            fail($sformatf(
                 "unexpected error report kind %0d address %0h", err[source].kind, err[source].addr
                 ));
          end else begin
            err_optional.delete(m);
          end
        end else begin
          err_expected.delete(m);
        end
        if (err_valid_prev[source]) cover_hit("error reports of one source back to back");
      end
      err_valid_prev[source] = err[source].valid;
    end
    if (($countones({err[3].valid, err[2].valid, err[1].valid, err[0].valid})) > 1) begin
      cover_hit("error reports of two sources in one cycle");
    end

    // A hot page is a resident packed page
    if (hot_valid) begin
      check(resident.exists(hot_page) && resident[hot_page] && (get_model(hot_page
            ).header.state == PAGE_PACKED), "hot pulse for a page that is not resident and packed");
      cover_hit("hot page");
    end

    if (hit) hit_count++;
    if (miss) miss_count++;
    if (grow) grow_count++;
    if (flush_done) begin
      flush_seen = 1'b1;
      flush_active = 1'b0;
      flush_error_seen = flush_error;
    end
    if (inval_done) begin
      inval_seen = 1'b1;
      foreach (wb_pending[page]) begin
        check(!wb_pending[page], $sformatf(
              "invalidate ended before the write-back of page %0h answered", page));
      end
      foreach (resident[page]) resident[page] = 1'b0;
    end

    // Parked operations whose event fired
    for (int i = parked.size() - 1; i >= 0; i--) begin
      uid = parked[i];
      if ((ops[uid].reason == PARK_MSHR_FILL) && wake.fill && wake.fill_error
          && (wake.fill_mshr == 3'(ops[uid].mshr))) begin
        parked.delete(i);
        fail_parked(uid);
      end else if (event_now(ops[uid]) || ((ops[uid].reason == PARK_CHUNK) && chunk_avail)) begin
        parked.delete(i);
        wake_op(uid);
      end
    end

    // Woken operations whose delay has passed look up again, the oldest first
    for (int i = delayed.size() - 1; i >= 0; i--) begin
      if (delayed[i].due <= cycle) begin
        replay(delayed[i].uid);
        delayed.delete(i);
      end
    end

    // Probe answers follow the model when the page is resident
    if (resident.exists(
            probe_page
        ) && resident[probe_page] && !is_locked(
            probe_page
        ) && !recently_unlocked(
            probe_page
        )) begin
      check((probe_base_valid == get_model(probe_page
            ).header.base_valid) && (probe_base_idx == get_model(probe_page).header.base_idx),
            "probe of a resident page");
    end else if (!(resident.exists(probe_page) && resident[probe_page])) begin
      check(!probe_base_valid && (probe_base_idx == '0), "probe of a page that is not resident");
    end

    chunk_avail_prev = chunk_avail;
    unpack_busy_prev = unpack_valid && !unpack_ready;
    unpack_page_prev = unpack_page;
    wake_prev = wake;
  endtask

  function automatic bit lock_want_granted_check(logic slot);
    return lock_active.exists(lock_page_of[slot]) && lock_active[lock_page_of[slot]] &&
        !lock_granted[slot];
  endfunction

  // Drive the inputs for the next cycle
  task automatic drive();
    int uid;
    int pick;
    entry_t entry;

    if (!rst_n) begin
      lk_valid <= 1'b0;
      wr_valid <= 1'b0;
      fill_r_valid <= 1'b0;
      b_valid <= 1'b0;
      lock_req_valid <= 1'b0;
      unlock_valid <= 1'b0;
      return;
    end

    // Lookups, held until accepted
    if (!(lk_valid && !lk_ready)) begin
      if ((lk_queue.size() > 0) && (force_lookup || ($urandom_range(0, 99) < 85))) begin
        if (force_lookup) check_first_accept = 1'b1;
        force_lookup = 1'b0;
        uid = lk_queue[0];
        lk_presented = uid;
        lk_valid <= 1'b1;
        lk <= '{
            kind: ops[uid].kind,
            tag: tag_t'(ops[uid].tag),
            page: ops[uid].page,
            line: ops[uid].line
        };
      end else begin
        lk_valid <= 1'b0;
      end
    end
    if (!(wr_valid && !wr_ready)) begin
      if ((wr_queue.size() > 0) && ($urandom_range(0, 99) < 85)) begin
        uid = wr_queue[0];
        wr_presented = uid;
        if (!ops[uid].bad_base) begin
          entry = get_model(ops[uid].page);
          ops[uid].base_valid = entry.header.base_valid;
          ops[uid].base_idx = entry.header.base_idx;
        end
        wr_valid <= 1'b1;
        wr <= '{
            src: SRC_FG,
            tag: tag_t'(ops[uid].tag),
            page: ops[uid].page,
            line: ops[uid].line,
            code: ops[uid].code,
            data: ops[uid].data,
            raw: ops[uid].raw,
            base_valid: ops[uid].base_valid,
            base_idx: ops[uid].base_idx
        };
      end else begin
        wr_valid <= 1'b0;
      end
    end

    // Downstream ready with backpressure
    fg_ar_ready <= ($urandom_range(0, 99) < ready_pct);
    fg_w_ready <= ($urandom_range(0, 99) < ready_pct);
    fill_ar_ready <= ($urandom_range(0, 99) < ready_pct);
    wb_w_ready <= ($urandom_range(0, 99) < ready_pct);
    unpack_ready <= !unpack_hold && ($urandom_range(0, 99) < 50);
    epoch <= $urandom_range(0, 1);
    probe_page <= (model.num() > 0) ? pick_model_page() : '0;

    // Chunk supply
    case (chunk_mode)
      0: chunk_avail <= 1'b1;
      1: chunk_avail <= 1'b0;
      default: if ($urandom_range(0, 15) == 0) chunk_avail <= !chunk_avail;
    endcase
    if (chunk_take) chunk <= new_chunk_value();

    // Fill data, two beats back to back
    fill_r_valid <= 1'b0;
    if (fill_r_valid && !fill_r.last) begin
      fill_r_valid <= 1'b1;
      fill_r.last  <= 1'b1;
      entry = dram_entry(fill_page[int'(fill_r.id[2:0])]);
      fill_r.data <= entry[ENTRY_BITS-1:DATA_W];
      fill_r.resp <= fill_queue_error_of(int'(fill_r.id[2:0])) ? RESP_SLVERR : RESP_OKAY;
    end else begin
      pick = -1;
      foreach (fill_queue[i]) if ((pick < 0) && (fill_queue[i].due <= cycle)) pick = i;
      if (pick >= 0) begin
        fill_error_mark[fill_queue[pick].mshr] = fill_queue[pick].error;
        fill_r_valid <= 1'b1;
        fill_r.id <= DNID_FILL_BASE | id_t'(fill_queue[pick].mshr);
        fill_r.last <= 1'b0;
        entry = dram_entry(fill_queue[pick].page);
        fill_r.data <= entry[DATA_W-1:0];
        fill_r.resp <= RESP_OKAY;
        fill_r.ctx  <= '0;
        fill_queue.delete(pick);
      end
    end

    // One write response per cycle
    b_valid <= 1'b0;
    pick = -1;
    foreach (b_queue[i]) begin
      if ((pick < 0) && (b_queue[i].due <= cycle)
          && !(hold_fg_b && (b_queue[i].id[7:6] == 2'b10))) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      b_valid <= 1'b1;
      b <= '{id: b_queue[pick].id, resp: b_queue[pick].resp};
      if (b_queue[pick].id[7:6] == 2'b10)
        mark_write_error(b_queue[pick].id[5:0], b_queue[pick].resp);
      else if (wb_slot_page.exists(int'(b_queue[pick].id[2:0]))) begin
        wb_pending[wb_slot_page[int'(b_queue[pick].id[2:0])]]   = 1'b0;
        wb_end_cycle[wb_slot_page[int'(b_queue[pick].id[2:0])]] = cycle;
      end
      b_queue.delete(pick);
    end

    // Lock requests and unlocks
    if (!(lock_req_valid && !lock_req_ready)) begin
      lock_req_valid <= lock_want;
      lock_req_slot  <= 1'(lock_want_slot);
      lock_req_page  <= lock_want_page;
      if (lock_want) lock_page_of[lock_want_slot] = lock_want_page;
    end
    if (!(unlock_valid && !unlock_ready)) begin
      unlock_valid <= unlock_want;
      unlock_slot  <= 1'(unlock_want_slot);
      unlock_page  <= lock_page_of[unlock_want_slot];
      unlock_write <= unlock_want_write;
      unlock_entry <= unlock_want_entry;
    end
  endtask

  function automatic bit fill_queue_error_of(int m);
    return fill_error_mark.exists(m) && fill_error_mark[m];
  endfunction

  function automatic void mark_write_error(logic [5:0] wtag, logic [1:0] resp);
    if (wait_by_tag.exists(int'(wtag))) ops[wait_by_tag[int'(wtag)]].failed = resp[1];
  endfunction

  function automatic page_t pick_model_page();
    page_t pages[$];
    foreach (model[page]) pages.push_back(page);
    return pages[$urandom_range(0, pages.size()-1)];
  endfunction

  //--------------------------------------------------------------------------
  // Scenario helpers

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every operation and response has settled
  task automatic quiesce(string what);
    int idle;
    int limit;
    idle  = 0;
    limit = 0;
    while (idle < 60) begin
      @(posedge clk);
      limit++;
      if (stub_idle()) begin
        idle++;
      end else begin
        idle = 0;
      end
      if (limit > 60000) begin
        fail($sformatf(
             "%s: no quiescence (queued %0d/%0d, lookup %0d, parked %0d, B %0d)",
             what,
             lk_queue.size(),
             wr_queue.size(),
             inflight.size(),
             parked.size(),
             b_queue.size()
             ));
        foreach (parked[i]) begin
          $display("  parked uid %0d page %0h line %0d write %0d reason %0d mshr %0d", parked[i],
                   ops[parked[i]].page, ops[parked[i]].line, ops[parked[i]].is_write,
                   ops[parked[i]].reason, ops[parked[i]].mshr);
        end
        break;
      end
    end
    // Check that no way stays reserved once no miss waits for it
    check(u_dut.u_entries.reserved_r == '0,
          $sformatf("%s: way reserved with no miss waiting: %0h", what, u_dut.u_entries.reserved_r));
    $display("%0d entries, cycle %0d: %s settled, %0d checks, %0d errors", META_ENTRIES, cycle,
             what, checks, errors);
  endtask

  function automatic bit all_writes_done();
    return wait_by_tag.num() == 0;
  endfunction

  function automatic bit stub_idle();
    return (lk_queue.size() == 0) && (wr_queue.size() == 0) && (inflight.size() == 0)
        && (parked.size() == 0) && (delayed.size() == 0) && (b_queue.size() == 0)
        && (fill_queue.size() == 0) && (exp_w.num() == 0) && !unlock_want && !lock_want
        && (unpack_jobs.size() == 0) && !unpack_valid && all_writes_done();
  endfunction

  // Read every line of a page
  task automatic read_page(page_t page);
    for (int line = 0; line < PAGE_LINES; line++) begin
      while (!issue_read(page, line_t'(line), 1'b0)) @(posedge clk);
    end
  endtask

  task automatic write_line(page_t page, line_t line, logic [3:0] code);
    while (!issue_write(page, line, code, 1'b0)) @(posedge clk);
  endtask

  // Lock a page through one slot and wait for the grant
  task automatic lock_page(int slot, page_t page);
    int resets;
    lock_want_slot = slot;
    lock_want_page = page;
    resets = reset_count;
    lock_want = 1'b1;
    while (lock_want && (resets == reset_count)) @(posedge clk);
    while (!lock_granted[slot] && !lock_refused[slot] && (resets == reset_count)) @(posedge clk);
  endtask

  task automatic unlock_page_task(int slot, bit write, entry_t entry);
    int resets;
    unlock_want_slot = slot;
    unlock_want_write = write;
    unlock_want_entry = entry;
    resets = reset_count;
    unlock_want = 1'b1;
    while (unlock_want && (resets == reset_count)) @(posedge clk);
  endtask

  // Migration stand-in: unpack pages that writes asked for
  initial begin
    page_t page;
    entry_t entry;
    int resets;
    forever begin
      @(posedge clk);
      if ((unpack_jobs.size() > 0) && !lock_want && !unlock_want && !lock_granted[1] && rst_n) begin
        resets = reset_count;
        page   = unpack_jobs[0];
        lock_page(1, page);
        if (lock_refused[1]) begin
          void'(unpack_jobs.pop_front());
          continue;
        end
        if (resets == reset_count) begin
          entry = build_unpacked(lock_entry_of[1]);
          wait_cycles($urandom_range(1, 20));
        end
        if (resets == reset_count) unlock_page_task(1, 1'b1, entry);
        if (resets == reset_count) void'(unpack_jobs.pop_front());
      end
    end
  end

  //--------------------------------------------------------------------------
  // Scenarios

  page_t pages[$];

  task automatic setup_pages();
    entry_t entry;
    page_t  page;
    // Four sets, six pages each, with every kind of layout
    for (int set = 0; set < 4; set++) begin
      for (int tag = 1; tag <= 6; tag++) begin
        page = make_page(tag + 16 * set, set);
        case ((tag + set) % 4)
          0: entry = build_unpacked(build_packed(1'b0, '0, 0, 1'b0));
          1: entry = build_packed(1'b0, '0, 60, 1'b1);
          2: entry = build_packed(1'b1, BASE_IDX_W'(set + 3), 80, 1'b0);
          default: entry = build_packed(1'b0, '0, 30, 1'b0);
        endcase
        store_entry(page, entry);
        pages.push_back(page);
      end
    end
  endtask

  task automatic scenario_reads();
    $display("%0d entries, cycle %0d: reads of every line, hits and misses", META_ENTRIES, cycle);
    for (int i = 0; i < 8; i++) read_page(pages[i]);
    quiesce("reads");
    // Again, now mostly hits
    for (int i = 0; i < 8; i++) read_page(pages[i]);
    for (int i = 0; i < 40; i++)
      void'(issue_read(pages[$urandom_range(0, 7)], line_t'($urandom), 1'b1));
    quiesce("reads again");
  endtask

  // Writes of every code over packed and unpacked pages
  task automatic scenario_writes();
    page_t page;
    $display("%0d entries, cycle %0d: writes in place, at the bump, with skips and new chunks",
             META_ENTRIES, cycle);
    chunk_mode = 0;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 300; i++) begin
        page = pages[$urandom_range(0, 11)];
        write_line(page, line_t'($urandom), random_code(get_model(page).header.base_valid));
        if ($urandom_range(0, 3) == 0) void'(issue_read(page, line_t'($urandom), 1'b0));
      end
      quiesce($sformatf("write round %0d", round));
    end
  endtask

  task automatic scenario_stale_base();
    page_t page;
    $display("%0d entries, cycle %0d: writes with a stale base replay", META_ENTRIES, cycle);
    for (int i = 0; i < 20; i++) begin
      page = pages[$urandom_range(0, 11)];
      while (!issue_write(page, line_t'($urandom), CODE_REPEAT, 1'b1)) @(posedge clk);
    end
    quiesce("stale base");
  endtask

  // No chunk, then chunks again
  task automatic scenario_no_chunk();
    page_t  page;
    entry_t entry;
    $display("%0d entries, cycle %0d: growing writes without a free chunk", META_ENTRIES, cycle);
    page  = make_page(40, 5);
    entry = '0;
    store_entry(page, entry);
    pages.push_back(page);
    chunk_mode = 1;
    for (int line = 0; line < 8; line++) write_line(page, line_t'(line), CODE_RAW);
    wait_cycles(300);
    check(park_count[PARK_CHUNK] > 0, "no write parked for a chunk");
    chunk_mode = 0;
    quiesce("no chunk");
    chunk_mode = 2;
  endtask

  // Fill a packed page until it must be unpacked
  task automatic scenario_full_page();
    page_t page;
    $display("%0d entries, cycle %0d: a full page is unpacked for a growing write", META_ENTRIES,
             cycle);
    page = make_page(41, 6);
    store_entry(page, '0);
    pages.push_back(page);
    chunk_mode = 0;
    for (int line = 0; line < PAGE_LINES; line++) write_line(page, line_t'(line), CODE_RAW);
    quiesce("full page, raw lines");
    for (int line = 0; line < PAGE_LINES; line++) write_line(page, line_t'(line), CODE_REPEAT);
    quiesce("full page, shrink");
    for (int line = 0; line < PAGE_LINES; line++) write_line(page, line_t'(line), CODE_B8D4);
    quiesce("full page, grow");
    check(unpacks_seen > 0, "no unpack requested for a full page");
    check(get_model(page).header.state == PAGE_UNPACKED, "full page was not unpacked");
    read_page(page);
    quiesce("full page, read back");
  endtask

  // A full page whose unpack request is not taken holds up no lookup, write or lock of other
  // pages, and a write to a second full page looks its line up again until the port is free
  task automatic scenario_unpack_waits();
    page_t  full_page   [2];
    page_t  other;
    page_t  lock_target;
    entry_t entry;
    int     waited;
    int     replays;
    bit     pending;
    $display("%0d entries, cycle %0d: an unpack request left waiting", META_ENTRIES, cycle);
    for (int index = 0; index < 2; index++) begin
      full_page[index] = make_page(102 + index, 27 + index);
      entry = '0;
      entry.header.state = PAGE_PACKED;
      entry.header.chunks = 4'd8;
      entry.header.bump = BUMP_W'(PAGE_GRANULES);
      entry.header.dead = DEAD_W'(PAGE_GRANULES - PAGE_LINES);
      for (int chunk = 0; chunk < PAGE_CHUNKS; chunk++) entry.ptr[chunk] = new_chunk_value();
      for (int line = 0; line < PAGE_LINES; line++) begin
        entry.field[line] = '{code: CODE_REPEAT, offset: OFFSET_W'(4 * line)};
      end
      store_entry(full_page[index], entry);
      pages.push_back(full_page[index]);
    end
    other = pages[3];
    lock_target = pages[5];
    chunk_mode = 0;
    read_page(other);
    read_page(lock_target);
    read_page(full_page[1]);
    quiesce("pages resident");

    // Leave the first full page's request untaken
    replays = park_count[PARK_REPLAY];
    unpack_hold = 1'b1;
    write_line(full_page[0], 6'd0, CODE_RAW);
    for (waited = 0; (waited < 200) && !unpack_valid; waited++) @(posedge clk);
    check(unpack_valid && (unpack_page == full_page[0]), "no unpack request for the full page");
    write_line(full_page[1], 6'd1, CODE_RAW);
    for (int line = 0; line < 8; line++) write_line(other, line_t'(line), CODE_B8D1);

    // Writes to another page finish, and a lock of a third page is granted
    pending = 1'b1;
    for (waited = 0; (waited < 2000) && pending; waited++) begin
      @(posedge clk);
      pending = 1'b0;
      for (int line = 0; line < 8; line++) begin
        if (line_busy.exists(line_key(other, line_t'(line)))) pending = 1'b1;
      end
    end
    check(!pending, "writes to another page held behind an untaken unpack request");
    lock_want_slot = 0;
    lock_want_page = lock_target;
    lock_want = 1'b1;
    for (waited = 0; (waited < 2000) && !lock_granted[0]; waited++) @(posedge clk);
    check(lock_granted[0], "lock held behind an untaken unpack request");
    check(unpack_valid && (unpack_page == full_page[0]), "unpack request lost while held");
    check(park_count[PARK_REPLAY] > replays, "write to the second full page was not replayed");
    unpack_hold = 1'b0;
    while (!lock_granted[0]) @(posedge clk);
    unlock_page_task(0, 1'b0, '0);
    quiesce("unpack request left waiting");
    for (int index = 0; index < 2; index++) begin
      check(get_model(full_page[index]).header.state == PAGE_UNPACKED, $sformatf(
            "full page %0h was not unpacked", full_page[index]));
    end
  endtask

  // A page operation that rewrites a full page drops the unpack request still waiting for the
  // port, and the woken write finds the room the operation made without asking again
  task automatic scenario_unpack_dropped();
    page_t  page;
    entry_t entry;
    int     waited;
    int     unpacks_before;
    $display("%0d entries, cycle %0d: an unpack request dropped by a rewrite of its page",
             META_ENTRIES, cycle);
    page = make_page(104, 29);
    entry = '0;
    entry.header.state = PAGE_PACKED;
    entry.header.chunks = 4'd8;
    entry.header.bump = BUMP_W'(PAGE_GRANULES);
    entry.header.dead = DEAD_W'(PAGE_GRANULES - PAGE_LINES);
    for (int chunk = 0; chunk < PAGE_CHUNKS; chunk++) entry.ptr[chunk] = new_chunk_value();
    for (int line = 0; line < PAGE_LINES; line++) begin
      entry.field[line] = '{code: CODE_REPEAT, offset: OFFSET_W'(4 * line)};
    end
    store_entry(page, entry);
    pages.push_back(page);
    chunk_mode = 0;
    read_page(page);
    quiesce("full page resident");

    // Hold the request in the port while the page is locked and rewritten with room
    unpacks_before = unpacks_seen;
    unpack_hold = 1'b1;
    write_line(page, 6'd0, CODE_RAW);
    for (waited = 0; (waited < 200) && !unpack_valid; waited++) @(posedge clk);
    check(unpack_valid && (unpack_page == page), "no unpack request for the full page");
    lock_page(0, page);
    check(lock_granted[0], "lock of the full page refused");
    entry = lock_entry_of[0];
    entry.header.bump = BUMP_W'(PAGE_LINES);
    entry.header.dead = '0;
    for (int line = 0; line < PAGE_LINES; line++) entry.field[line].offset = OFFSET_W'(line);
    unlock_page_task(0, 1'b1, entry);
    unpack_expected[page] = 1'b0;
    @(posedge clk);
    check(!(unpack_valid && (unpack_page == page)),
          "unpack request kept after its page was rewritten");
    unpack_hold = 1'b0;
    quiesce("unpack request dropped");
    check(unpacks_seen == unpacks_before, "unpack of a page that a rewrite gave room");
    entry = get_model(page);
    check((entry.header.state == PAGE_PACKED) && (entry.field[0].offset == OFFSET_W'(PAGE_LINES)),
          "write not placed at the bump of the rewritten page");
  endtask

  // Misses to one page merge, and more pages than MSHRs
  task automatic scenario_mshrs();
    $display("%0d entries, cycle %0d: MSHR merging and more missing pages than MSHRs",
             META_ENTRIES, cycle);
    fill_lat_min = 150;
    fill_lat_max = 200;
    for (int i = 0; i < 12; i++) void'(issue_read(make_page(60, 10), line_t'(i), 1'b0));
    for (int set = 0; set < 12; set++) begin
      void'(issue_read(make_page(61, 12 + set), line_t'(set), 1'b0));
      void'(issue_read(make_page(61, 12 + set), line_t'(set + 1), 1'b0));
    end
    wait_cycles(100);
    check(park_count[PARK_MSHR_FREE] > 0, "no lookup parked for a free MSHR");
    fill_lat_min = 5;
    fill_lat_max = 40;
    quiesce("MSHRs");
  endtask

  // Four pinned ways in a set
  task automatic scenario_pinned();
    page_t page;
    $display("%0d entries, cycle %0d: every way of a set pinned", META_ENTRIES, cycle);
    hold_fg_b = 1'b1;
    for (int tag = 0; tag < 4; tag++) begin
      page = make_page(70 + tag, 20);
      store_entry(page, build_unpacked('0));
      write_line(page, 6'd1, CODE_RAW);
    end
    wait_cycles(400);
    void'(issue_read(make_page(75, 20), 6'd0, 1'b0));
    wait_cycles(200);
    check(park_count[PARK_WAY_FREE] > 0, "no lookup parked for a free way");
    hold_fg_b = 1'b0;
    quiesce("pinned ways");
  endtask

  // Dirty victims, and a fill that waits for the write-back of its page
  task automatic scenario_victims();
    page_t page;
    $display("%0d entries, cycle %0d: dirty victims and a refill behind a write-back",
             META_ENTRIES, cycle);
    wb_b_lat = 300;
    page = make_page(80, 21);
    store_entry(page, build_packed(1'b0, '0, 40, 1'b0));
    write_line(page, 6'd3, CODE_RAW);
    quiesce("dirty page");
    for (int tag = 0; tag < 4; tag++) read_page(make_page(81 + tag, 21));
    wait_cycles(60);
    void'(issue_read(page, 6'd3, 1'b0));
    quiesce("refill behind write-back");
    wb_b_lat = 20;
  endtask

  // Failed write-backs keep the entry resident and dirty until one succeeds
  task automatic scenario_failed_writeback();
    page_t page;
    $display("%0d entries, cycle %0d: failed write-backs, once and then persistent", META_ENTRIES,
             cycle);
    page = make_page(82, 23);
    store_entry(page, build_packed(1'b0, '0, 30, 1'b0));
    write_line(page, 6'd5, CODE_RAW);
    quiesce("page to write back");

    // One failure: FLUSH ends with its error, and the entry stays dirty
    wb_error_next = 1'b1;
    run_flush();
    check(flush_error_seen, "FLUSH with a failed write-back ended without its error");
    check(resident.exists(page) && resident[page],
          "page left the cache after its failed write-back");

    // Other pages of the set come and go while the entry is tried again
    for (int tag = 0; tag < 6; tag++) read_page(make_page(83 + tag, 23));
    quiesce("set traffic after a failed write-back");
    run_flush();
    check(!flush_error_seen, "FLUSH after a good write-back ended with its error");
    check(dram_entry(page) == get_model(page), "entry in DRAM after a good write-back");

    // Persistent failure: the way stays put while the set's other ways are replaced
    write_line(page, 6'd6, CODE_RAW);
    quiesce("second write to the page");
    wb_fail_always[page] = 1'b1;
    run_flush();
    check(flush_error_seen, "FLUSH with a persistent write-back failure ended without its error");
    for (int tag = 0; tag < 6; tag++) read_page(make_page(83 + tag, 23));
    read_page(page);
    quiesce("set traffic with a persistent failure");
    check(resident.exists(page) && resident[page], "page with a failing write-back left the cache");
    wb_fail_always.delete(page);
    run_flush();
    check(!flush_error_seen, "FLUSH once the write-back works ended with its error");
    check(dram_entry(page) == get_model(page), "entry in DRAM once the write-back works");
  endtask

  // Automatic retries run only while the block is enabled, and stop for an invalidate, which
  // drops the failed entry and waits for every write-back response first
  task automatic scenario_retry_gating();
    page_t page;
    int seen;
    int written;
    $display("%0d entries, cycle %0d: automatic retries, disabled and invalidated", META_ENTRIES,
             cycle);
    page = make_page(100, 26);
    store_entry(page, build_packed(1'b0, '0, 30, 1'b0));
    write_line(page, 6'd7, CODE_RAW);
    quiesce("page whose write-back keeps failing");
    wb_fail_always[page] = 1'b1;
    run_flush();
    check(flush_error_seen, "FLUSH with a failing write-back ended without its error");

    // Retries while enabled
    seen = retries_seen;
    wait_cycles(3 * META_ENTRIES + 40);
    check(retries_seen >= seen + 2, $sformatf(
          "%0d automatic retries in three intervals while enabled", retries_seen - seen));

    // None while disabled, and again once enabled
    enable <= 1'b0;
    enable_off_cycle = cycle;
    wait_cycles(8);
    seen = retries_seen;
    wait_cycles(3 * META_ENTRIES);
    check(retries_seen == seen, $sformatf(
          "%0d automatic retries while disabled", retries_seen - seen));
    enable <= 1'b1;
    wait_cycles(META_ENTRIES + 40);
    check(retries_seen > seen, "no automatic retry once enabled again");

    // An invalidate right behind a retry waits for its response and drops the entry
    seen = retries_seen;
    while (retries_seen == seen) @(posedge clk);
    inval_seen = 1'b0;
    inval_req <= 1'b1;
    @(posedge clk);
    inval_req <= 1'b0;
    while (!inval_seen) @(posedge clk);
    written = wb_seen;
    wait_cycles(3 * META_ENTRIES);
    check(wb_seen == written, "write-back after an invalidate");
    wb_fail_always.delete(page);
    store_entry(page, dram_entry(page));
    quiesce("invalidate of a failed entry");
  endtask

  // Automatic retries go on while writes keep changing the failed entry, and once the
  // write-back works the entry in DRAM is the last one written
  task automatic scenario_retry_under_writes();
    page_t page;
    int seen;
    int start;
    $display("%0d entries, cycle %0d: automatic retries under writes to the failed entry",
             META_ENTRIES, cycle);
    page = make_page(104, 31);
    store_entry(page, build_packed(1'b0, '0, 30, 1'b0));
    write_line(page, 6'd9, CODE_RAW);
    quiesce("page whose retries meet writes");
    wb_fail_always[page] = 1'b1;
    run_flush();
    check(flush_error_seen, "FLUSH with a failing write-back ended without its error");

    // Write the page without a pause over three retry intervals
    seen  = retries_seen;
    start = cycle;
    while (cycle - start < 3 * META_ENTRIES + 40) begin
      write_line(page, line_t'($urandom), random_code(get_model(page).header.base_valid));
    end
    quiesce("writes during automatic retries");
    check(retries_seen >= seen + 2, $sformatf(
          "%0d automatic retries in three intervals of writes to the entry", retries_seen - seen));

    // Once the write-back works, FLUSH writes the last entry
    wb_fail_always.delete(page);
    run_flush();
    check(!flush_error_seen, "FLUSH once the write-back works ended with its error");
    check(dram_entry(page) == get_model(page), "entry in DRAM after retries under writes");
  endtask

  task automatic run_flush();
    flush_seen = 1'b0;
    @(posedge clk);
    flush_req <= 1'b1;
    flush_active = 1'b1;
    flush_start_cycle = cycle;
    @(posedge clk);
    flush_req <= 1'b0;
    while (!flush_seen) @(posedge clk);
    quiesce("flush");
  endtask

  task automatic scenario_errors();
    page_t page;
    $display("%0d entries, cycle %0d: fill errors and failed writes", META_ENTRIES, cycle);
    page = make_page(90, 22);
    store_entry(page, build_packed(1'b0, '0, 50, 1'b0));
    fill_error_page[page] = 1'b1;
    for (int i = 0; i < 4; i++) void'(issue_read(page, line_t'(i), 1'b0));
    quiesce("fill error");
    check(fill_errors_seen > 0, "no fill error seen");
    read_page(page);
    quiesce("read after fill error");
    write_err_pct = 30;
    for (int i = 0; i < 60; i++)
      write_line(pages[$urandom_range(0, 11)], line_t'($urandom), CODE_B8D1);
    quiesce("failed writes");
    write_err_pct = 0;
    check(write_errors_seen > 0, "no failed write seen");
    for (int i = 0; i < 12; i++) read_page(pages[i]);
    quiesce("read after failed writes");
    wb_error_next = 1'b1;
  endtask

  // Lock while writes hold pins
  task automatic scenario_locks();
    page_t  page;
    entry_t entry;
    $display("%0d entries, cycle %0d: locks with pins draining", META_ENTRIES, cycle);
    page = pages[1];
    b_lat_min = 100;
    b_lat_max = 150;
    for (int line = 0; line < 6; line++) write_line(page, line_t'(line), CODE_RAW);
    for (int i = 0; (i < 200) && !(page_writes.exists(page) && (page_writes[page] > 0)); i++) begin
      @(posedge clk);
    end
    check(page_writes.exists(page) && (page_writes[page] > 0),
          "lock requested with no write pinned");
    lock_page(0, page);
    for (int line = 8; line < 12; line++) void'(issue_read(page, line_t'(line), 1'b0));
    wait_cycles(50);
    entry = get_model(page);
    unlock_page_task(0, 1'b1, build_unpacked(entry));
    b_lat_min = 2;
    b_lat_max = 30;
    quiesce("lock");
    read_page(page);
    lock_page(0, pages[2]);
    wait_cycles(20);
    unlock_page_task(0, 1'b0, '0);
    quiesce("lock without write");
  endtask

  // A lock whose fill fails every time is refused once per request, while other pages and the
  // other lock slot go on working
  task automatic scenario_lock_refused();
    page_t page;
    int refusals_before;
    $display("%0d entries, cycle %0d: locks refused by a fill that always fails", META_ENTRIES,
             cycle);
    page = make_page(95, 23);
    store_entry(page, build_packed(1'b0, '0, 50, 1'b0));
    fill_error_always[page] = 1'b1;
    for (int round = 0; round < 3; round++) begin
      refusals_before = refusals;
      lock_page(1, pages[3+round]);
      check(lock_granted[1], "lock of a working page not granted");
      for (int i = 0; i < 40; i++) begin
        void'(issue_read(pages[$urandom_range(0, 11)], line_t'($urandom), 1'b0));
      end
      if (round == 1) begin
        for (int i = 0; i < 4; i++) void'(issue_read(page, line_t'(i), 1'b0));
      end
      lock_page(0, page);
      check(lock_refused[0] && !lock_granted[0], $sformatf(
            "lock of page %0h, whose fill always fails, was not refused", page));
      cover_hit("lock refused");
      wait_cycles(60);
      check(refusals == refusals_before + 1, $sformatf(
            "one lock request answered by %0d refusals", refusals - refusals_before));
      check(lock_granted[1], "lock of the other slot lost during a refusal");
      unlock_page_task(1, 1'b0, '0);
      quiesce($sformatf("refused lock, round %0d", round));
    end

    // Once the entry reads again, the lock is granted
    fill_error_always.delete(page);
    lock_page(0, page);
    check(lock_granted[0], "lock not granted once the fill works");
    unlock_page_task(0, 1'b0, '0);
    quiesce("lock after the fill works");
  endtask

  // Reports of one source in consecutive cycles, and of several sources at once, all arrive
  task automatic scenario_error_bursts();
    page_t  bad_page;
    page_t  fill_page_bad;
    entry_t entry;
    $display("%0d entries, cycle %0d: error reports in bursts", META_ENTRIES, cycle);
    bad_page = make_page(96, 24);
    entry = build_packed(1'b0, '0, 0, 1'b0);
    for (int line = 0; line < PAGE_LINES; line++) entry.field[line] = '{code: 4'd13, offset: '0};
    store_entry(bad_page, entry);
    read_page(bad_page);
    quiesce("page of invalid codes");
    ready_pct = 100;
    for (int round = 0; round < 6; round++) begin
      fill_page_bad = make_page(97 + round, 25 + round);
      store_entry(fill_page_bad, build_packed(1'b0, '0, 50, 1'b0));
      fill_error_page[fill_page_bad] = 1'b1;
      fill_lat_min = 2;
      fill_lat_max = 4;
      write_err_pct = 50;
      for (int i = 0; i < 8; i++) void'(issue_write(pages[i], line_t'($urandom), CODE_RAW, 1'b0));
      void'(issue_read(fill_page_bad, 6'd0, 1'b0));
      read_page(bad_page);
      quiesce($sformatf("error burst %0d", round));
    end
    write_err_pct = 0;
    fill_lat_min = 5;
    fill_lat_max = 40;
    ready_pct = 80;
  endtask

  // Random traffic with backpressure, errors and chunk shortages
  task automatic scenario_random(int count);
    page_t page;
    int pick;
    $display("%0d entries, cycle %0d: random traffic, %0d operations", META_ENTRIES, cycle, count);
    chunk_mode = 2;
    write_err_pct = 2;
    for (int i = 0; i < count; i++) begin
      page = pages[$urandom_range(0, pages.size()-1)];
      pick = $urandom_range(0, 9);
      if (pick < 5) begin
        void'(issue_read(page, line_t'($urandom), pick == 0));
      end else begin
        void'(issue_write(
            page,
            line_t'($urandom),
            random_code(
                get_model(page).header.base_valid
            ),
            $urandom_range(
                0, 30) == 0
        ));
      end
      if ($urandom_range(0, 2) == 0) @(posedge clk);
    end
    write_err_pct = 0;
    chunk_mode = 0;
    quiesce("random traffic");
  endtask

  // Drop every operation and response of the stub, as the block's reset does
  function automatic void reset_stub();
    reset_count++;
    lk_queue.delete();
    wr_queue.delete();
    inflight.delete();
    parked.delete();
    exp_w.delete();
    wait_by_tag.delete();
    ar_seen.delete();
    b_queue.delete();
    fill_queue.delete();
    chunks_taken.delete();
    line_busy.delete();
    page_writes.delete();
    lock_active.delete();
    unpack_expected.delete();
    unpack_jobs.delete();
    fill_active.delete();
    fill_done_wait.delete();
    owed_mshr.delete();
    owed_page.delete();
    owed_by_mshr.delete();
    owed_page_end.delete();
    owed_mshr_end.delete();
    delayed.delete();
    fill_error_mark.delete();
    wb_pending.delete();
    wb_failed.delete();
    wb_slot_page.delete();
    resident.delete();
    model_dirty.delete();
    err_expected.delete();
    err_optional.delete();
    way_miss_seen.delete();
    way_waiter.delete();
    way_wait_end.delete();
    flush_active = 1'b0;
    retries_seen = 0;
    read_tags.delete();
    write_tags.delete();
    for (int i = 0; i < READ_TAGS; i++) read_tags.push_back(i);
    for (int i = 0; i < WRITE_TAGS; i++) write_tags.push_back(i);
    lock_want = 1'b0;
    unlock_want = 1'b0;
    lock_granted = '{1'b0, 1'b0};
    lock_refused = '{1'b0, 1'b0};
    wb_beat_index = 0;
    wake_prev = '0;
    answers = 0;
    hit_count = 0;
    miss_count = 0;
    epoch_count = 0;
    ar_count = 0;
    grow_count = 0;
    chunk_take_count = 0;

    // Cached metadata is lost, the DRAM image stays
    foreach (model[page]) model[page] = dram_entry(page);
  endfunction

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic scenario_reset(int count);
    page_t page;
    $display("%0d entries, cycle %0d: reset in the middle of traffic", META_ENTRIES, cycle);
    chunk_mode = 2;
    for (int i = 0; i < count; i++) begin
      page = pages[$urandom_range(0, pages.size()-1)];
      if ($urandom_range(0, 1) == 0) void'(issue_read(page, line_t'($urandom), 1'b0));
      else
        void'(issue_write(
            page, line_t'($urandom), random_code(get_model(page).header.base_valid), 1'b0
        ));
      if ($urandom_range(0, 1) == 0) @(posedge clk);
    end
    wait_cycles($urandom_range(0, 30));
    @(negedge clk);
    rst_n = 1'b0;
    reset_stub();
    wait_cycles($urandom_range(1, 4));
    void'(issue_read(pages[0], 6'd1, 1'b0));
    force_lookup = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    chunk_mode = 0;
    quiesce("after reset");
    for (int i = 0; i < 6; i++) read_page(pages[i]);
    quiesce("reads after reset");
  endtask

  // Drain the operations of a crowded-set scenario, restore the wake delays, fill latencies and
  // ready rate, and wait for quiescence
  task automatic end_crowded_set(string drained, string quiet, int ready_before);
    drain_or_reset(drained);
    wake_delay_lk = 0;
    wake_delay_wr = 0;
    fill_lat_min = 5;
    fill_lat_max = 40;
    ready_pct = ready_before;
    quiesce(quiet);
  endtask

  // Eight pages of one set miss together. A woken write takes as long to look up again as one
  // through the compressor, and a woken read or read of a partial write a few cycles.
  task automatic scenario_set_contention();
    page_t set_pages[8];
    page_t page;
    longint start;
    int ready_before;
    int pick;
    $display("%0d entries, cycle %0d: misses of eight pages of one set, woken lookups delayed",
             META_ENTRIES, cycle);
    ready_before = ready_pct;
    for (int index = 0; index < 8; index++) begin
      set_pages[index] = make_page(120 + index, 30);
      store_entry(set_pages[index], build_packed(1'b0, '0, 30, 1'b0));
    end
    fill_lat_min = 16;
    fill_lat_max = 16;
    ready_pct = 100;
    chunk_mode = 0;
    wake_delay_lk = 3;
    wake_delay_wr = 12;

    // Keep up to 32 operations in flight, two writes to every read and some of the writes partial
    start = cycle;
    while (cycle - start < 3000) begin
      page = set_pages[$urandom_range(0, 7)];
      if ((WRITE_TAGS - write_tags.size()) + (READ_TAGS - read_tags.size()) < 32) begin
        pick = $urandom_range(0, 9);
        if (pick < 3) void'(issue_read(page, line_t'($urandom), 1'b0));
        else if (pick < 5) void'(issue_read(page, line_t'($urandom), 1'b1));
        else void'(issue_write(page, line_t'($urandom), random_code(1'b0), 1'b0));
      end
      @(posedge clk);
    end

    end_crowded_set("operations on eight pages of one set", "eight pages of one set", ready_before);
  endtask

  // A write misses, and each fill of its set brings a read miss of another page of the set
  // before the woken write looks up again. The write's own fill waits for it.
  task automatic scenario_fill_stolen();
    page_t page;
    int uid;
    int waited;
    int ready_before;
    $display("%0d entries, cycle %0d: a read miss of the set behind every fill", META_ENTRIES,
             cycle);
    page = make_page(140, 31);
    for (int tag = 140; tag < 160; tag++) store_entry(make_page(tag, 31), '0);
    ready_before = ready_pct;
    ready_pct = 100;
    fill_lat_min = 40;
    fill_lat_max = 40;
    wake_delay_lk = 3;
    wake_delay_wr = 12;

    // Fill the other three ways, then miss with the write
    miss_on_fill_set = 31;
    miss_on_fill_next = 144;
    for (int tag = 141; tag < 144; tag++) void'(issue_read(make_page(tag, 31), 6'd0, 1'b0));
    wait_cycles(4);
    miss_on_fill = 1'b1;
    write_line(page, 6'd0, CODE_RAW);
    uid = next_uid;

    // The write ends within a few fills
    for (waited = 0; (waited < 500) && (ops[uid].state != OP_FINISHED); waited++) begin
      @(posedge clk);
    end
    check(ops[uid].state == OP_FINISHED, $sformatf(
          "write to page %0h unanswered after %0d cycles of read misses behind its set's fills",
          page, waited));
    miss_on_fill = 1'b0;
    end_crowded_set("read misses behind every fill", "read misses behind every fill", ready_before);
  endtask

  // Twelve reads at a time go round nineteen pages of one set, and a write to a twentieth page
  // of the set misses among them. The woken reads look up again long before the woken write.
  task automatic scenario_way_starved();
    page_t page;
    int uid;
    int next_tag;
    int ready_before;
    int answered_at;
    longint start;
    $display("%0d entries, cycle %0d: a write among read misses of its set", META_ENTRIES, cycle);
    page = make_page(140, 9);
    for (int tag = 140; tag < 160; tag++) store_entry(make_page(tag, 9), '0);
    ready_before = ready_pct;
    ready_pct = 100;
    fill_lat_min = 40;
    fill_lat_max = 40;
    wake_delay_lk = 3;
    wake_delay_wr = 12;
    uid = -1;
    answered_at = -1;
    next_tag = 141;
    start = cycle;

    // Keep twelve reads in flight, and send the write once the set's ways are taken
    while (cycle - start < 4000) begin
      if (READ_TAGS - read_tags.size() < 12) begin
        void'(issue_read(make_page(next_tag, 9), 6'd0, 1'b0));
        next_tag = (next_tag == 159) ? 141 : next_tag + 1;
      end
      if ((uid < 0) && (cycle - start == 200)) begin
        write_line(page, 6'd0, CODE_RAW);
        uid = next_uid;
      end
      @(posedge clk);
      if ((uid >= 0) && (ops[uid].state == OP_FINISHED)) begin
        answered_at = int'(cycle - start - 200);
        break;
      end
    end

    // The write's set is served after at most one service for each read waiting ahead of it,
    // and a service of one way takes a fill and a wake, about 80 cycles here
    check((answered_at >= 0) && (answered_at <= 1000), $sformatf(
          "write to page %0h answered after %0d cycles among read misses of its set",
          page,
          (answered_at >= 0) ? answered_at : int'(cycle - start - 200)
          ));
    $display("  write answered after %0d cycles, %0d way parks so far", answered_at,
             park_count[PARK_WAY_FREE]);
    end_crowded_set("a write among read misses of its set", "a write among read misses of its set", ready_before);
  endtask

  // Wait for every operation to end, well within the top-level tests' watchdog. Stuck operations
  // are never answered, so the block is reset then.
  task automatic drain_or_reset(string what);
    int waited;
    for (waited = 0; (waited < 20000) && !stub_idle(); waited++) @(posedge clk);
    if (!stub_idle()) begin
      fail($sformatf("%s: operations unanswered after %0d cycles", what, waited));
      foreach (parked[i]) begin
        $display("  parked uid %0d page %0h line %0d write %0d reason %0d mshr %0d", parked[i],
                 ops[parked[i]].page, ops[parked[i]].line, ops[parked[i]].is_write,
                 ops[parked[i]].reason, ops[parked[i]].mshr);
      end
      @(negedge clk);
      rst_n = 1'b0;
      reset_stub();
      wait_cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // Flush writes every dirty entry back, then the DRAM image matches the model
  task automatic scenario_flush();
    $display("%0d entries, cycle %0d: flush", META_ENTRIES, cycle);
    flush_seen = 1'b0;
    @(posedge clk);
    flush_req <= 1'b1;
    flush_active = 1'b1;
    flush_start_cycle = cycle;
    @(posedge clk);
    flush_req <= 1'b0;
    while (!flush_seen) @(posedge clk);
    quiesce("flush");
    foreach (model[page]) begin
      check(dram_entry(page) == model[page], $sformatf("DRAM entry of page %0h after flush", page));
    end
    $display("%0d entries, cycle %0d: invalidate", META_ENTRIES, cycle);
    inval_seen = 1'b0;
    inval_req <= 1'b1;
    @(posedge clk);
    inval_req <= 1'b0;
    while (!inval_seen) @(posedge clk);
    for (int i = 0; i < 6; i++) read_page(pages[i]);
    quiesce("reads after invalidate");
  endtask

  //--------------------------------------------------------------------------
  // Test sequence

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    next_uid = 0;
    next_chunk_value = 32'h0010_0000;
    unpack_chunk_value = 32'h0800_0000;
    errors = 0;
    checks = 0;
    cycle = 0;
    fill_lat_min = 5;
    fill_lat_max = 40;
    b_lat_min = 2;
    b_lat_max = 30;
    wb_b_lat = 20;
    wake_delay_lk = 0;
    wake_delay_wr = 0;
    miss_on_fill = 1'b0;
    miss_on_fill_set = 0;
    miss_on_fill_next = 0;
    ready_pct = 80;
    chunk_mode = 0;
    hold_fg_b = 1'b0;
    unpack_hold = 1'b0;
    write_err_pct = 0;
    wb_error_next = 1'b0;
    lock_want = 1'b0;
    unlock_want = 1'b0;
    lock_granted = '{1'b0, 1'b0};
    wb_beat_index = 0;
    reset_count = 0;
    force_lookup = 1'b0;
    check_first_accept = 1'b0;
    for (int i = 0; i < READ_TAGS; i++) read_tags.push_back(i);
    for (int i = 0; i < WRITE_TAGS; i++) write_tags.push_back(i);
    hot_threshold = 16'd8;
    flush_req = 1'b0;
    inval_req = 1'b0;
    enable = 1'b1;
    flush_active = 1'b0;
    retries_seen = 0;
    enable_off_cycle = 0;
    chunk_avail = 1'b1;
    chunk = new_chunk_value();
    rst_n = 1'b0;
    $display("metadata cache testbench, %0d entries", META_ENTRIES);
    setup_pages();
    wait_cycles(5);

    // No port takes a transfer during reset
    check(!lk_ready && !wr_ready && !lock_req_ready && !unlock_ready, "ready during reset");
    @(negedge clk);
    rst_n = 1'b1;

    scenario_reads();
    scenario_writes();
    scenario_stale_base();
    scenario_no_chunk();
    scenario_full_page();
    scenario_unpack_waits();
    scenario_unpack_dropped();
    scenario_mshrs();
    scenario_pinned();
    scenario_victims();
    scenario_failed_writeback();
    scenario_retry_gating();
    scenario_retry_under_writes();
    scenario_errors();
    scenario_locks();
    scenario_lock_refused();
    scenario_error_bursts();
    scenario_random(3000);
    ready_pct = 50;
    scenario_random(2000);
    ready_pct = 100;
    scenario_random(2000);
    scenario_reset(400);
    scenario_random(1500);
    scenario_reset(50);
    scenario_random(500);
    scenario_set_contention();
    scenario_fill_stolen();
    scenario_way_starved();
    scenario_flush();

    // Counts that follow from the answers
    check(epoch_count == ar_count, "epoch pulses differ from read requests");
    check(hit_count + miss_count == answers, $sformatf(
          "hit %0d + miss %0d, answers %0d", hit_count, miss_count, answers));
    check(grow_count == chunk_take_count, "grow pulses differ from chunks taken");
    check(err_expected.size() == 0, $sformatf(
          "%0d expected error reports missing", err_expected.size()));
    check(ar_seen.size() == 0, $sformatf("%0d read requests without an answer", ar_seen.size()));
    foreach (wb_pending[page])
    check(!wb_pending[page], $sformatf("write-back of page %0h missing", page));

    // Every listed case was reached
    foreach (cover_names[i]) begin
      check(reached.exists(cover_names[i]), $sformatf("case not reached: %s", cover_names[i]));
    end
    foreach (reached[name]) $display("  %s: %0d", name, reached[name]);

    $display("%0d checks, %0d answers, %0d hits, %0d misses, %0d write-backs, %0d unpacks", checks,
             answers, hit_count, miss_count, wb_seen, unpacks_seen);
    $display("parks: fill %0d, free MSHR %0d, way %0d, lock %0d, chunk %0d, replay %0d",
             park_count[PARK_MSHR_FILL], park_count[PARK_MSHR_FREE], park_count[PARK_WAY_FREE],
             park_count[PARK_LOCK], park_count[PARK_CHUNK], park_count[PARK_REPLAY]);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
