// Tag cache testbench for one build

module tb_tag #(
  parameter int unsigned ENTRIES = 512,
  parameter string NAME = "default"
) (
  output logic o_done,
  output int   o_errors
);
  import imc_mee_pkg::*;

  localparam int unsigned MSHRS = 8;
  localparam int unsigned PORTS = 2;
  localparam int unsigned SETS = ENTRIES / 4;
  localparam int unsigned BLOCKS = 4 * ENTRIES;
  localparam int unsigned LINES = 8 * BLOCKS;
  localparam int unsigned MAX_READS = 48;
  localparam int unsigned FAIL_WINDOW = 16;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam line_addr_t TAG_BASE = 34'h0_3456_0000;

  typedef struct {
    rline_t line;
    mac_t value;
    bit known;
    int unsigned accepted;
  } read_t;

  typedef struct {
    int unsigned due;
    req_tag_t tag;
    addr_t addr;
    bit error;
  } dram_read_t;

  typedef struct {
    int unsigned due;
    req_tag_t tag;
    addr_t addr;
    data_t data;
    bit error;
  } dram_write_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  mee_cfg_t cfg;
  logic [PORTS-1:0] req_valid;
  tag_req_t req[PORTS];
  logic req_ready;
  logic rk_req_ready;
  logic rsp_valid;
  tag_rsp_t rsp;
  logic rk_rsp_valid;
  tag_rsp_t rk_rsp;
  logic dn_rd_valid;
  dn_rd_req_t dn_rd;
  logic dn_rd_ready;
  logic dn_rsp_valid;
  dn_rd_rsp_t dn_rsp;
  logic dn_wr_valid;
  dn_wr_req_t dn_wr;
  logic dn_wr_ready;
  logic dn_b_valid;
  dn_b_t dn_b;
  logic init_clear;
  logic flush_start;
  logic flush_done;
  logic flush_error;
  err_rpt_t err_rd;
  err_rpt_t err_wr;
  logic evt_miss;
  logic idle;

  imc_mee_tag_cache #(
    .ENTRIES(ENTRIES),
    .MSHRS  (MSHRS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_req_valid(req_valid[0]),
    .i_req(req[0]),
    .o_req_ready(req_ready),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .i_rk_req_valid(req_valid[1]),
    .i_rk_req(req[1]),
    .o_rk_req_ready(rk_req_ready),
    .o_rk_rsp_valid(rk_rsp_valid),
    .o_rk_rsp(rk_rsp),
    .o_dn_rd_valid(dn_rd_valid),
    .o_dn_rd(dn_rd),
    .i_dn_rd_ready(dn_rd_ready),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid),
    .o_dn_wr(dn_wr),
    .i_dn_wr_ready(dn_wr_ready),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .i_init_clear(init_clear),
    .i_flush_start(flush_start),
    .o_flush_done(flush_done),
    .o_flush_error(flush_error),
    .o_err_rd(err_rd),
    .o_err_wr(err_wr),
    .o_evt_miss(evt_miss),
    .o_idle(idle)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(negedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
  end

  // DRAM: tag blocks start from a fixed pattern, writes land at their B
  data_t dram[int unsigned];
  dram_read_t dram_reads[$];
  dram_write_t dram_writes[$];
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;
  int read_error_percent;
  int write_error_percent;
  int ready_percent;
  int noise_percent;

  function automatic mac_t initial_tag(int unsigned block, int unsigned slot);
    logic [63:0] value;
    value = {32'(block) ^ 32'h5a5a_0f0f, 29'(block * 8 + slot), 3'(slot)};
    value = value ^ (value << 13) ^ 64'h9e37_79b9_7f4a_7c15;
    return value;
  endfunction

  function automatic int unsigned block_of_addr(addr_t addr);
    return int'(addr[ADDR_W-1:6] - TAG_BASE);
  endfunction

  function automatic data_t dram_block(int unsigned block);
    data_t data;
    if (dram.exists(block)) return dram[block];
    for (int slot = 0; slot < 8; slot++) data[64*slot+:64] = initial_tag(block, slot);
    return data;
  endfunction

  // Expected model: the value of every line at its last accepted write
  mac_t model_value[int unsigned];
  bit model_unknown[int unsigned];
  int last_fill_error[int unsigned];
  int unsigned read_count;
  int unsigned write_count;
  int unsigned fail_count;
  int unsigned miss_count;
  int unsigned fill_reads;
  int unsigned write_backs;
  int unsigned read_errors;
  int unsigned write_errors;
  int unsigned copies_taken;
  int unsigned merges;

  function automatic mac_t model_read(rline_t line, output bit known);
    int unsigned index;
    index = int'(line);
    known = !(model_unknown.exists(index) && model_unknown[index]);
    if (model_value.exists(index)) return model_value[index];
    return initial_tag(index / 8, index % 8);
  endfunction

  function automatic void model_write(rline_t line, mac_t value);
    int unsigned index;
    int unsigned block;
    index = int'(line);
    block = index / 8;
    model_value[index] = value;
    model_unknown[index] = last_fill_error.exists(block) &&
        (last_fill_error[block] + FAIL_WINDOW >= cycle);
  endfunction

  function automatic void model_block_unknown(int unsigned block);
    for (int slot = 0; slot < 8; slot++) model_unknown[block*8+slot] = 1'b1;
  endfunction

  // Requests: reads hold a tag until answered
  read_t reads[PORTS][int unsigned];
  int read_percent;
  int valid_percent;
  int unsigned window_base;
  int unsigned window_blocks;
  bit resident_lines;
  int unsigned resident_answers;
  int unsigned accepts_while_asked;
  int unsigned cycles_asked;
  bit [PORTS-1:0] port_on;
  bit check_latency;
  logic [PORTS-1:0] req_taken_next;

  function automatic rline_t pick_line();
    int unsigned block;
    if (resident_lines) block = $urandom_range(SETS - 1) * 1;
    else block = (window_base + $urandom_range(window_blocks - 1)) % BLOCKS;
    return rline_t'(block * 8 + $urandom_range(7));
  endfunction

  function automatic bit free_read_tag(int port, output req_tag_t tag);
    if (reads[port].num() >= MAX_READS) return 1'b0;
    for (int attempt = 0; attempt < 64; attempt++) begin
      tag = req_tag_t'($urandom());
      if (!reads[port].exists(int'(tag))) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_requests();
    for (int port = 0; port < PORTS; port++) begin
      if (!req_valid[port] && port_on[port] && $urandom_range(99) < valid_percent) begin
        tag_req_t request;
        req_tag_t tag;
        request.line = pick_line();
        request.mac  = {$urandom(), $urandom()};
        if ($urandom_range(99) < read_percent && free_read_tag(port, tag)) begin
          request.kind = TAG_READ;
          request.tag  = tag;
        end else begin
          request.kind = TAG_WRITE;
          request.tag  = req_tag_t'($urandom());
        end
        req[port] = request;
        req_valid[port] = 1'b1;
      end
    end
  endtask

  // Check one answer against the read it belongs to
  task automatic check_answer(int port, tag_rsp_t answer);
    read_t pending;
    int unsigned block;
    if (!reads[port].exists(int'(answer.tag))) begin
      $error("%s cycle %0d: port %0d answer for tag %h with no read waiting", NAME, cycle, port,
             answer.tag);
      errors++;
      return;
    end
    pending = reads[port][int'(answer.tag)];
    reads[port].delete(int'(answer.tag));
    block = int'(pending.line) / 8;
    if (answer.status == TAG_FAIL_READ) begin
      fail_count++;
      if (!(last_fill_error.exists(
              block
          ) && last_fill_error[block] + FAIL_WINDOW >= pending.accepted)) begin
        $error(
            "%s cycle %0d: read of line %h accepted at %0d failed without a fill error (last %0d)",
            NAME, cycle, pending.line, pending.accepted, last_fill_error.exists(block
            ) ? last_fill_error[block] : -1);
        errors++;
      end
      if (answer.mac !== '0) begin
        $error("%s cycle %0d: failed read carries data %h", NAME, cycle, answer.mac);
        errors++;
      end
    end else if (answer.status != TAG_OK) begin
      $error("%s cycle %0d: answer status %0d", NAME, cycle, answer.status);
      errors++;
    end else if (pending.known && answer.mac !== pending.value) begin
      $error("%s cycle %0d: line %h read %h, expected %h (accepted at %0d)", NAME, cycle,
             pending.line, answer.mac, pending.value, pending.accepted);
      errors++;
    end
    if (check_latency) begin
      resident_answers++;
      if (cycle != pending.accepted + 2) begin
        $error("%s cycle %0d: resident read answered %0d cycles after acceptance", NAME, cycle,
               cycle - pending.accepted);
        errors++;
      end
    end
  endtask

  // DRAM handshakes and answers
  logic dn_rd_seen;
  dn_rd_req_t dn_rd_last;
  logic dn_wr_seen;
  dn_wr_req_t dn_wr_last;
  addr_t expected_err_rd[$];
  addr_t expected_err_wr[$];
  bit rsp_driven;
  dram_read_t rsp_read;
  bit b_driven;
  dram_write_t b_write;

  function automatic bit address_ok(addr_t addr);
    return addr[5:0] == 0 && addr[ADDR_W-1:6] >= TAG_BASE
           && addr[ADDR_W-1:6] < TAG_BASE + LINE_ADDR_W'(BLOCKS);
  endfunction

  task automatic drive_dram();
    int pick;
    dn_rd_ready = ($urandom_range(99) < ready_percent);
    dn_wr_ready = ($urandom_range(99) < ready_percent);

    // A due read answers, oldest first or at random
    rsp_driven = 1'b0;
    dn_rsp_valid = 1'b0;
    dn_rsp = '0;
    pick = -1;
    foreach (dram_reads[index]) begin
      if (dram_reads[index].due <= cycle && (pick < 0 || $urandom_range(1) == 0)) pick = index;
    end
    if (pick >= 0) begin
      rsp_read = dram_reads[pick];
      dram_reads.delete(pick);
      rsp_driven = 1'b1;
      dn_rsp_valid = 1'b1;
      dn_rsp.src = DN_SRC_TAG;
      dn_rsp.tag = rsp_read.tag;
      dn_rsp.error = rsp_read.error;
      dn_rsp.data = rsp_read.error ? data_t'({16{$urandom()}}) :
          dram_block(block_of_addr(rsp_read.addr));
      dn_rsp.hash = {$urandom(), $urandom()};
    end else if ($urandom_range(99) < noise_percent) begin
      dn_rsp_valid = 1'b1;
      dn_rsp.src   = dn_src_e'($urandom_range(2) == 2 ? 3 : $urandom_range(1));
      dn_rsp.tag   = req_tag_t'($urandom());
      dn_rsp.data  = {16{$urandom()}};
      dn_rsp.error = $urandom_range(1);
    end

    // A due write answers its B
    b_driven = 1'b0;
    dn_b_valid = 1'b0;
    dn_b = '0;
    pick = -1;
    // Writes to one address keep their order, as writes of one AXI ID do
    foreach (dram_writes[index]) begin
      bit older_same;
      older_same = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (dram_writes[older].addr == dram_writes[index].addr) older_same = 1'b1;
      end
      if (dram_writes[index].due <= cycle && !older_same && (pick < 0 || $urandom_range(
              1
          ) == 0)) begin
        pick = index;
      end
    end
    if (pick >= 0) begin
      b_write = dram_writes[pick];
      dram_writes.delete(pick);
      b_driven   = 1'b1;
      dn_b_valid = 1'b1;
      dn_b.src   = DN_SRC_TAG;
      dn_b.tag   = b_write.tag;
      dn_b.error = b_write.error;
    end else if ($urandom_range(99) < noise_percent) begin
      dn_b_valid = 1'b1;
      dn_b.src   = dn_src_e'($urandom_range(2) == 2 ? 3 : $urandom_range(1));
      dn_b.tag   = req_tag_t'($urandom());
      dn_b.error = $urandom_range(1);
    end
  endtask

  // Sample every handshake just before the rising edge
  task automatic sample ();
    logic [PORTS-1:0] taken;
    cycle++;
    if (evt_miss) miss_count++;

    // Cases the traffic must reach, counted inside the cache
    if (u_dut.alloc && u_dut.copy_found) copies_taken++;
    if (u_dut.s1_act && u_dut.case_mshr) merges++;

    // Answers
    if (rsp_valid) check_answer(0, rsp);
    if (rk_rsp_valid) check_answer(1, rk_rsp);

    // Requests, applied to the model in acceptance order
    taken = req_valid & {rk_req_ready, req_ready};
    if (req_ready && rk_req_ready) begin
      $error("%s cycle %0d: both ports ready", NAME, cycle);
      errors++;
    end
    if (req_valid[0] && port_on[0]) begin
      cycles_asked++;
      if (taken[0]) accepts_while_asked++;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (taken[port]) begin
        if (req[port].kind == TAG_READ) begin
          read_t entry;
          entry.line = req[port].line;
          entry.value = model_read(req[port].line, entry.known);
          entry.accepted = cycle;
          reads[port][int'(req[port].tag)] = entry;
          read_count++;
        end else begin
          model_write(req[port].line, req[port].mac);
          write_count++;
        end
      end
    end

    // Fill reads
    if (dn_rd_seen && !(dn_rd_valid && dn_rd == dn_rd_last)) begin
      $error("%s cycle %0d: fill read withdrawn or changed while waiting", NAME, cycle);
      errors++;
    end
    dn_rd_seen = dn_rd_valid && !dn_rd_ready;
    dn_rd_last = dn_rd;
    if (dn_rd_valid && dn_rd_ready) begin
      dram_read_t entry;
      if (dn_rd.kind != DN_TAGBLK || !address_ok(dn_rd.addr)) begin
        $error("%s cycle %0d: fill read kind %0d at %h", NAME, cycle, dn_rd.kind, dn_rd.addr);
        errors++;
      end
      foreach (dram_writes[index]) begin
        if (dram_writes[index].addr == dn_rd.addr) begin
          $error("%s cycle %0d: fill read of %h while its write-back awaits its B", NAME, cycle,
                 dn_rd.addr);
          errors++;
        end
      end
      if (b_driven && b_write.addr == dn_rd.addr) begin
        $error("%s cycle %0d: fill read of %h in the cycle of its write-back's B", NAME, cycle,
               dn_rd.addr);
        errors++;
      end
      entry.due   = cycle + $urandom_range(read_latency_max, read_latency_min);
      entry.tag   = dn_rd.tag;
      entry.addr  = dn_rd.addr;
      entry.error = ($urandom_range(99) < read_error_percent);
      dram_reads.push_back(entry);
      fill_reads++;
    end

    // Write-backs
    if (dn_wr_seen && !(dn_wr_valid && dn_wr == dn_wr_last)) begin
      $error("%s cycle %0d: write-back withdrawn or changed while waiting", NAME, cycle);
      errors++;
    end
    dn_wr_seen = dn_wr_valid && !dn_wr_ready;
    dn_wr_last = dn_wr;
    if (dn_wr_valid && dn_wr_ready) begin
      dram_write_t entry;
      if (dn_wr.kind != DN_TAGBLK || !address_ok(dn_wr.addr) || dn_wr.strb !== '1) begin
        $error("%s cycle %0d: write-back kind %0d at %h strobes %h", NAME, cycle, dn_wr.kind,
               dn_wr.addr, dn_wr.strb);
        errors++;
      end
      foreach (dram_reads[index]) begin
        if (dram_reads[index].addr == dn_wr.addr) begin
          $error("%s cycle %0d: write-back of %h while its fill is outstanding", NAME, cycle,
                 dn_wr.addr);
          errors++;
        end
      end
      entry.due   = cycle + $urandom_range(write_latency_max, write_latency_min);
      entry.tag   = dn_wr.tag;
      entry.addr  = dn_wr.addr;
      entry.data  = dn_wr.data;
      entry.error = ($urandom_range(99) < write_error_percent);
      dram_writes.push_back(entry);
      write_backs++;
    end

    // Answers given in this cycle take effect
    if (rsp_driven && rsp_read.error) begin
      int unsigned block;
      block = block_of_addr(rsp_read.addr);
      last_fill_error[block] = cycle;
      model_block_unknown(block);
      expected_err_rd.push_back(rsp_read.addr);
      read_errors++;
    end
    if (b_driven) begin
      if (b_write.error) begin
        model_block_unknown(block_of_addr(b_write.addr));
        expected_err_wr.push_back(b_write.addr);
        write_errors++;
      end else begin
        dram[block_of_addr(b_write.addr)] = b_write.data;
      end
    end

    // Reports
    if (err_rd.valid) begin
      if (expected_err_rd.size() == 0 || err_rd.kind != ERR_READ
          || err_rd.addr != expected_err_rd[0]) begin
        $error("%s cycle %0d: read report kind %0d at %h", NAME, cycle, err_rd.kind, err_rd.addr);
        errors++;
      end
      if (expected_err_rd.size() != 0) void'(expected_err_rd.pop_front());
    end
    if (err_wr.valid) begin
      if (expected_err_wr.size() == 0 || err_wr.kind != ERR_WRITE
          || err_wr.addr != expected_err_wr[0]) begin
        $error("%s cycle %0d: write report kind %0d at %h", NAME, cycle, err_wr.kind, err_wr.addr);
        errors++;
      end
      if (expected_err_wr.size() != 0) void'(expected_err_wr.pop_front());
    end

    // Requests leave the port after the edge
    req_taken_next = taken;
  endtask

  // One cycle, entered just after a falling edge
  task automatic step();
    req_valid &= ~req_taken_next;
    req_taken_next = '0;
    drive_requests();
    drive_dram();
    #0.5;
    sample ();
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Stop asking and let every read, fill and write-back finish
  task automatic quiesce();
    int unsigned start;
    port_on = '0;
    start   = cycle;
    while (req_valid != 0 || reads[0].num() != 0 || reads[1].num() != 0
           || dram_reads.size() != 0 || dram_writes.size() != 0 || !idle) begin
      step();
      if (cycle - start > 20000) begin
        $error("%s: no quiet after 20000 cycles: %0d and %0d reads, %0d fills, %0d writes, idle %b",
               NAME, reads[0].num(), reads[1].num(), dram_reads.size(), dram_writes.size(), idle);
        errors++;
        return;
      end
    end
    run(4);
  endtask

  // FLUSH and wait for its done pulse
  task automatic flush(output bit failed);
    int unsigned start;
    flush_start = 1'b1;
    step();
    flush_start = 1'b0;
    start = cycle;
    while (!flush_done) begin
      step();
      if (cycle - start > 40000) $fatal(1, "%s: FLUSH never finished", NAME);
    end
    failed = flush_error;
    $display("[%0d] %s: FLUSH done in %0d cycles, error %b", cycle, NAME, cycle - start,
             flush_error);
  endtask

  // After a quiet FLUSH, DRAM holds every line the model knows
  task automatic check_dram_image();
    int unsigned checked;
    checked = 0;
    if (dram_writes.size() != 0) begin
      $error("%s: FLUSH done with %0d write-backs awaiting their B", NAME, dram_writes.size());
      errors++;
    end
    foreach (model_value[index]) begin
      bit   known;
      mac_t expected;
      mac_t stored;
      expected = model_read(rline_t'(index), known);
      stored   = dram_block(index / 8) [64*(index%8)+:64];
      if (known) begin
        checked++;
        if (stored !== expected) begin
          $error("%s: after FLUSH line %h holds %h in DRAM, expected %h", NAME, index, stored,
                 expected);
          errors++;
        end
      end
    end
    $display("[%0d] %s: DRAM image checked on %0d written lines", cycle, NAME, checked);
  endtask

  // Take DRAM as the reference for every line, once the cache has dropped its own
  task automatic model_from_dram();
    model_value.delete();
    model_unknown.delete();
    foreach (dram[block]) begin
      for (int slot = 0; slot < 8; slot++) model_value[block*8+slot] = dram[block][64*slot+:64];
    end
  endtask

  // Reset for one clock edge under traffic. The reset changes just after clock edges, as a reset
  // flop drives it. The cache loses its lines, the requesters and the DRAM model drop what they
  // hold, and DRAM is the reference again.
  task automatic short_reset_in_traffic();
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    repeat (2) step();
    req_valid = '0;
    req_taken_next = '0;
    reads[0].delete();
    reads[1].delete();
    dram_reads.delete();
    dram_writes.delete();
    expected_err_rd.delete();
    expected_err_wr.delete();
    dn_rd_seen = 1'b0;
    dn_wr_seen = 1'b0;
    model_from_dram();
  endtask

  task automatic set_dram(int rd_min, int rd_max, int wr_min, int wr_max, int ready, int rd_err,
                          int wr_err);
    read_latency_min = rd_min;
    read_latency_max = rd_max;
    write_latency_min = wr_min;
    write_latency_max = wr_max;
    ready_percent = ready;
    read_error_percent = rd_err;
    write_error_percent = wr_err;
  endtask

  initial begin
    bit failed;
    int unsigned misses_before;
    o_done = 1'b0;
    o_errors = 0;
    errors = 0;
    cycle = 0;
    cfg = '0;
    cfg.tag_base = TAG_BASE;
    req_valid = '0;
    req[0] = '0;
    req[1] = '0;
    req_taken_next = '0;
    init_clear = 1'b0;
    flush_start = 1'b0;
    dn_rd_seen = 1'b0;
    dn_wr_seen = 1'b0;
    port_on = '0;
    valid_percent = 0;
    read_percent = 50;
    noise_percent = 20;
    resident_lines = 0;
    check_latency = 0;
    window_base = 0;
    window_blocks = 64;
    set_dram(4, 40, 4, 60, 80, 0, 0);
    dn_rd_ready = 1'b0;
    dn_wr_ready = 1'b0;
    dn_rsp_valid = 1'b0;
    dn_b_valid = 1'b0;
    dn_rsp = '0;
    dn_b = '0;

    // Reset, with every output quiet
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (req_ready || rk_req_ready || rsp_valid || rk_rsp_valid || dn_rd_valid || dn_wr_valid) begin
      $error("%s: tag cache output active in reset", NAME);
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    run(2);
    if (!idle) begin
      $error("%s: not idle after reset", NAME);
      errors++;
    end

    // One block per set: after the first pass every read hits and answers in two cycles,
    // and a lookup is taken every cycle
    $display("[%0d] %s: resident blocks, one per set", cycle, NAME);
    resident_lines = 1;
    port_on = '0;
    valid_percent = 100;
    read_percent = 100;
    for (int set = 0; set < SETS; set++) begin
      req[0] = '0;
      req[0].kind = TAG_READ;
      req[0].tag = req_tag_t'(set);
      req[0].line = rline_t'(set * 8);
      req_valid[0] = 1'b1;
      while (req_valid[0]) step();
    end
    quiesce();
    misses_before = miss_count;
    resident_answers = 0;
    accepts_while_asked = 0;
    cycles_asked = 0;
    port_on = 2'b01;
    read_percent = 70;
    check_latency = 1;
    run(3000);
    quiesce();
    check_latency = 0;
    if (miss_count != misses_before || resident_answers < 1000) begin
      $error("%s: %0d misses and %0d answers over resident blocks", NAME,
             miss_count - misses_before, resident_answers);
      errors++;
    end
    if (accepts_while_asked != cycles_asked) begin
      $error("%s: %0d of %0d cycles with a request took one", NAME, accepts_while_asked,
             cycles_asked);
      errors++;
    end
    $display("[%0d] %s: %0d resident reads in two cycles, %0d of %0d cycles accepted", cycle, NAME,
             resident_answers, accepts_while_asked, cycles_asked);
    resident_lines = 0;

    // Random traffic on both ports over four times the capacity, with a drifting hot window
    $display("[%0d] %s: random reads and writes with misses and evictions", cycle, NAME);
    port_on = 2'b11;
    valid_percent = 60;
    read_percent = 55;
    for (int phase = 0; phase < 24; phase++) begin
      window_base   = $urandom_range(BLOCKS - 1);
      window_blocks = (phase % 3 == 0) ? 8 : (phase % 3 == 1) ? ENTRIES / 2 : 2 * ENTRIES;
      run(1500);
    end
    quiesce();
    flush(failed);
    if (failed) begin
      $error("%s: FLUSH failed without a write error", NAME);
      errors++;
    end
    check_dram_image();

    // Write-back behind a fill: fill one set with dirty blocks, then read back the evicted
    // ones while their write-backs wait long for the B
    $display("[%0d] %s: fills behind queued write-backs", cycle, NAME);
    set_dram(4, 40, 300, 400, 100, 0, 0);
    for (int round = 0; round < 6; round++) begin
      int unsigned set;
      if (round == 0) set_dram(4, 40, 5000, 6000, 100, 0, 0);
      set = $urandom_range(SETS - 1);
      for (int way = 0; way < 8; way++) begin
        req[0] = '0;
        req[0].kind = TAG_WRITE;
        req[0].line = rline_t'((set + way * SETS) * 8 + way % 8);
        req[0].mac = {$urandom(), $urandom()};
        req_valid[0] = 1'b1;
        while (req_valid[0]) step();
      end
      run(20);

      // The first round also runs FLUSH while the evictions' write-backs wait for their B,
      // which takes longer than the scan of every entry
      if (round == 0) begin
        flush(failed);
        set_dram(4, 40, 300, 400, 100, 0, 0);
        if (dram_writes.size() != 0) begin
          $error("%s: FLUSH done with %0d queued write-backs awaiting their B", NAME,
                 dram_writes.size());
          errors++;
        end
      end
      for (int way = 0; way < 8; way++) begin
        req_tag_t tag;
        void'(free_read_tag(0, tag));
        req[0] = '0;
        req[0].kind = TAG_READ;
        req[0].tag = tag;
        req[0].line = rline_t'((set + way * SETS) * 8 + way % 8);
        req_valid[0] = 1'b1;
        while (req_valid[0]) step();
      end
      run(10);
    end
    port_on = 2'b11;
    window_blocks = 3 * ENTRIES;
    valid_percent = 50;
    run(3000);
    quiesce();
    set_dram(4, 40, 4, 60, 80, 0, 0);

    // FLUSH under traffic, then a quiet FLUSH that leaves DRAM complete
    $display("[%0d] %s: FLUSH under traffic", cycle, NAME);
    port_on = 2'b11;
    window_blocks = ENTRIES;
    run(500);
    flush(failed);
    run(500);
    quiesce();
    flush(failed);
    check_dram_image();

    // Downstream errors on fills and write-backs
    $display("[%0d] %s: downstream errors", cycle, NAME);
    set_dram(4, 40, 4, 60, 80, 10, 10);
    port_on = 2'b11;
    window_blocks = 2 * ENTRIES;
    run(6000);
    quiesce();
    flush(failed);
    set_dram(4, 40, 4, 60, 80, 0, 0);
    if (read_errors == 0 || write_errors == 0 || fail_count == 0) begin
      $error("%s: %0d fill errors, %0d write errors, %0d failed reads", NAME, read_errors,
             write_errors, fail_count);
      errors++;
    end

    // A FLUSH whose write-back fails ends with its error flag
    begin
      bit flagged;
      flagged = 0;
      for (int attempt = 0; attempt < 5 && !flagged; attempt++) begin
        port_on = 2'b01;
        read_percent = 0;
        window_blocks = ENTRIES / 4;
        run(300);
        quiesce();
        set_dram(4, 40, 4, 60, 80, 0, 100);
        flush(failed);
        set_dram(4, 40, 4, 60, 80, 0, 0);
        flagged = failed;
      end
      if (!flagged) begin
        $error("%s: FLUSH with failing write-backs never raised its error flag", NAME);
        errors++;
      end
      read_percent = 55;
    end

    // INIT clear drops dirty entries without a write-back
    $display("[%0d] %s: INIT clear", cycle, NAME);
    port_on = 2'b01;
    read_percent = 0;
    window_blocks = 16;
    run(300);
    quiesce();
    begin
      int unsigned writes_before;
      writes_before = write_backs;
      init_clear = 1'b1;
      step();
      init_clear = 1'b0;
      run(100);
      if (write_backs != writes_before) begin
        $error("%s: %0d write-backs after INIT clear", NAME, write_backs - writes_before);
        errors++;
      end

      // The dropped writes are gone, so DRAM is the reference again
      model_from_dram();
      misses_before = miss_count;
      port_on = 2'b11;
      read_percent = 60;
      window_blocks = ENTRIES;
      run(3000);
      quiesce();
      if (miss_count == misses_before) begin
        $error("%s: no miss after INIT clear", NAME);
        errors++;
      end
      flush(failed);
      check_dram_image();
    end

    // Resets of one edge under traffic with backpressure, then traffic, FLUSH and the DRAM image
    $display("[%0d] %s: resets of one edge under traffic", cycle, NAME);
    set_dram(4, 40, 4, 60, 25, 0, 0);
    port_on = 2'b11;
    read_percent = 30;
    valid_percent = 80;
    window_blocks = 2 * ENTRIES;
    for (int trial = 0; trial < 10; trial++) begin
      run($urandom_range(200, 600));
      short_reset_in_traffic();
    end
    run(2000);
    quiesce();
    flush(failed);
    check_dram_image();
    set_dram(4, 40, 4, 60, 80, 0, 0);

    if (copies_taken == 0 || merges == 0) begin
      $error("%s: %0d fills from queued write-backs and %0d merges into miss registers", NAME,
             copies_taken, merges);
      errors++;
    end
    if (expected_err_rd.size() != 0 || expected_err_wr.size() != 0) begin
      $error("%s: %0d read and %0d write errors not reported", NAME, expected_err_rd.size(),
             expected_err_wr.size());
      errors++;
    end
    $display("%s: %0d reads (%0d failed), %0d writes, %0d misses, %0d fills, %0d write-backs",
             NAME, read_count, fail_count, write_count, miss_count, fill_reads, write_backs);
    $display("%s: %0d fills from queued write-backs, %0d merges into miss registers", NAME,
             copies_taken, merges);
    $display("%s: %0d fill errors, %0d write errors, %0d errors found", NAME, read_errors,
             write_errors, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
