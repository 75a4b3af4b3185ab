// Upstream slave environment: stand-in caches, AES engine, DRAM and re-encryption engine

module tb_up_env
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter string NAME = "env"
) (
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned WRITE_TRACKERS = 96;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int unsigned IDS = 4;

  // Address map in line addresses
  localparam logic [PAGE_ADDR_W-1:0] DATA_PAGE0 = 28'h0004000;
  localparam int unsigned PAGES = 64;
  localparam longint DATA_LINE0 = 64'h10_0000;
  localparam longint CTR_LINE0 = 64'h1_0000;
  localparam longint TAG_LINE0 = 64'h1_1000;
  localparam longint TREE_LINE0 = 64'h1_2000;
  localparam longint TREE_LINES = 8;
  localparam longint BYPASS_LINE0 = 64'h2_0000;

  localparam int CLASS_PROT = 0;
  localparam int CLASS_BYPASS = 1;
  localparam int CLASS_SLVERR = 2;
  localparam int CLASS_DECERR = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;

  always #1 clk = ~clk;

  assign o_errors = errors;

  // Report one error with the environment's name
  task automatic fail(string text);
    errors++;
    $display("ERROR: [%s] cycle %0d: %s", NAME, cyc, text);
    if (errors > 20) begin
      $display("ERROR: [%s] too many errors", NAME);
      $finish;
    end
  endtask

  // DUT ports
  mee_cfg_t cfg;
  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  data_t wdata;
  strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  data_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic ctr_req_valid;
  ctr_req_t ctr_req;
  logic ctr_req_ready;
  logic ctr_rsp_valid;
  ctr_rsp_t ctr_rsp;
  logic tag_req_valid;
  tag_req_t tag_req;
  logic tag_req_ready;
  logic tag_rsp_valid;
  tag_rsp_t tag_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic aes_req_ready;
  logic aes_rsp_valid;
  aes_rsp_t aes_rsp;
  logic dn_rd_valid;
  dn_rd_req_t dn_rd;
  logic dn_rd_ready;
  logic dn_early_valid;
  dn_early_t dn_early;
  logic dn_rsp_valid;
  dn_rd_rsp_t dn_rsp;
  logic dn_wr_valid;
  dn_wr_req_t dn_wr;
  logic dn_wr_ready;
  logic dn_sig_valid;
  dn_sig_t dn_sig;
  logic dn_b_valid;
  dn_b_t dn_b;
  logic rekey_req_valid;
  rekey_req_t rekey_req;
  logic rekey_req_ready;
  rekey_lock_t [REKEY_SLOTS-1:0] rekey_lock;
  logic [REKEY_SLOTS-1:0] rekey_drained;
  logic rekey_done_valid;
  rekey_done_t rekey_done;
  err_rpt_t err_rd;
  err_rpt_t err_wr;
  logic evt_read;
  logic evt_write;
  logic evt_bypass;
  logic idle;

  imc_mee_up_axi #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_up_awid(awid),
    .i_up_awaddr(awaddr),
    .i_up_awlen(awlen),
    .i_up_awsize(awsize),
    .i_up_awburst(awburst),
    .i_up_awvalid(awvalid),
    .o_up_awready(awready),
    .i_up_wdata(wdata),
    .i_up_wstrb(wstrb),
    .i_up_wlast(wlast),
    .i_up_wvalid(wvalid),
    .o_up_wready(wready),
    .o_up_bid(bid),
    .o_up_bresp(bresp),
    .o_up_bvalid(bvalid),
    .i_up_bready(bready),
    .i_up_arid(arid),
    .i_up_araddr(araddr),
    .i_up_arlen(arlen),
    .i_up_arsize(arsize),
    .i_up_arburst(arburst),
    .i_up_arvalid(arvalid),
    .o_up_arready(arready),
    .o_up_rid(rid),
    .o_up_rdata(rdata),
    .o_up_rresp(rresp),
    .o_up_rlast(rlast),
    .o_up_rvalid(rvalid),
    .i_up_rready(rready),
    .o_ctr_req_valid(ctr_req_valid),
    .o_ctr_req(ctr_req),
    .i_ctr_req_ready(ctr_req_ready),
    .i_ctr_rsp_valid(ctr_rsp_valid),
    .i_ctr_rsp(ctr_rsp),
    .o_tag_req_valid(tag_req_valid),
    .o_tag_req(tag_req),
    .i_tag_req_ready(tag_req_ready),
    .i_tag_rsp_valid(tag_rsp_valid),
    .i_tag_rsp(tag_rsp),
    .o_aes_req_valid(aes_req_valid),
    .o_aes_req(aes_req),
    .i_aes_req_ready(aes_req_ready),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid),
    .o_dn_rd(dn_rd),
    .i_dn_rd_ready(dn_rd_ready),
    .i_dn_early_valid(dn_early_valid),
    .i_dn_early(dn_early),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid),
    .o_dn_wr(dn_wr),
    .i_dn_wr_ready(dn_wr_ready),
    .i_dn_sig_valid(dn_sig_valid),
    .i_dn_sig(dn_sig),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .o_rekey_req_valid(rekey_req_valid),
    .o_rekey_req(rekey_req),
    .i_rekey_req_ready(rekey_req_ready),
    .i_rekey_lock(rekey_lock),
    .o_rekey_drained(rekey_drained),
    .i_rekey_done_valid(rekey_done_valid),
    .i_rekey_done(rekey_done),
    .o_err_rd(err_rd),
    .o_err_wr(err_wr),
    .o_evt_read(evt_read),
    .o_evt_write(evt_write),
    .o_evt_bypass(evt_bypass),
    .o_idle(idle)
  );

  // Stand-in cryptography: keystream and mask from address and counter, hash of a line
  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic data_t keystream(longint line, logic [NONCE_W-1:0] nonce);
    data_t ks;
    for (int w = 0; w < 8; w++) begin
      ks[64*w+:64] = mix(mix(64'(line) ^ (64'(w) << 56)) ^ nonce[63:0] ^ (64'(nonce[71:64]) << 40));
    end
    return ks;
  endfunction

  function automatic mac_t mask_of(longint line, logic [NONCE_W-1:0] nonce);
    return mix(mix(64'(line) ^ 64'hA5A5_0000_0000_0000) ^ nonce[63:0] ^ (64'(nonce[71:64]) << 48));
  endfunction

  function automatic mac_t hash_of(data_t data);
    logic [63:0] h;
    h = 64'h1234_5678_9ABC_DEF0;
    for (int w = 0; w < 8; w++) h = mix(h ^ data[64*w+:64]);
    return h;
  endfunction

  function automatic logic [NONCE_W-1:0] nonce_of(line_ctr_t ctr);
    return {2'b0, ctr};
  endfunction

  // Test knobs
  int ctr_ready_pct = 100;
  int ctr_miss_pct = 0;
  int tag_ready_pct = 100;
  int tag_miss_pct = 0;
  int aes_ready_pct = 100;
  int dn_rd_ready_pct = 100;
  int dn_wr_ready_pct = 100;
  int dn_lat_min = 40;
  int dn_lat_max = 40;
  int r_ready_pct = 100;
  int b_ready_pct = 100;
  int up_gap_pct = 0;
  int rk_ready_pct = 70;
  int rk_ok = 1;
  bit strict_writes = 1'b1;
  bit w_hold = 1'b0;
  longint lockdown_cycle = -1;

  // Region of a line, written independently of the design
  function automatic int region(longint line);
    longint pages;
    pages = longint'(cfg.data_pages);
    if (!cfg.enable || cfg.lockdown) return CLASS_SLVERR;
    if ((line >= CTR_LINE0 && line < CTR_LINE0 + pages)
        || (line >= TAG_LINE0 && line < TAG_LINE0 + 8 * pages)
        || (line >= TREE_LINE0 && line < TREE_LINE0 + TREE_LINES)) begin
      return CLASS_SLVERR;
    end
    if (line >= DATA_LINE0 && line < DATA_LINE0 + 64 * pages) return CLASS_PROT;
    return cfg.bypass_en ? CLASS_BYPASS : CLASS_DECERR;
  endfunction

  function automatic rline_t rline_of(longint line);
    return rline_t'(line - DATA_LINE0);
  endfunction

  function automatic longint line_of_rline(rline_t rl);
    return DATA_LINE0 + longint'(rl);
  endfunction

  // Line operations expected to complete, for the event counts
  int ops_read = 0;
  int ops_write = 0;
  int ops_bypass = 0;

  // Reference memory, in acceptance order
  data_t model_m[longint];
  data_t model_bypass_m[longint];

  // DRAM and cache contents
  data_t dram_m[longint];
  data_t dram_bypass_m[longint];
  line_ctr_t ctr_m[longint];
  mac_t tag_m[longint];

  // Fault injection by line
  bit rd_error_line[longint];
  bit b_error_line[longint];
  bit ctr_fail_line[longint];
  bit tag_fail_line[longint];

  function automatic data_t model_line(longint line);
    return model_m.exists(line) ? model_m[line] : '0;
  endfunction

  function automatic data_t bypass_line(longint line);
    return model_bypass_m.exists(line) ? model_bypass_m[line] : '0;
  endfunction

  function automatic line_ctr_t ctr_line(longint line);
    return ctr_m.exists(line) ? ctr_m[line] : '0;
  endfunction

  // Expected R beats and B answers per ID
  typedef struct {
    data_t data;
    logic [1:0] resp;
    bit last;
    bit lenient;
    longint line;
    bit first;
  } rbeat_t;

  typedef struct {
    logic [1:0] resp;
    bit lenient;
  } bexp_t;

  rbeat_t rexp[IDS][$];
  bexp_t  bexp[IDS][$];

  // Expected line writes downstream, in order per line
  typedef struct {
    data_t data;
    strb_t strb;
  } wexp_t;

  wexp_t wexp[longint][$];
  line_ctr_t inc_q[longint][$];

  // Bursts waiting to be sent
  typedef struct {
    int id;
    longint addr;
    int len;
    int size;
    int burst;
    bit expect_fail;
    longint serial;
  } burst_t;

  burst_t ar_q[$];
  burst_t aw_q[$];
  data_t wd_store[longint];
  strb_t ws_store[longint];
  longint serial_next = 0;

  typedef struct {
    data_t data;
    strb_t strb;
    bit last;
  } wbeat_t;

  wbeat_t w_q[$];

  // Beat address by the AXI4 formulas
  function automatic longint beat_addr(longint addr, int len, int size, int burst, int i);
    longint bytes;
    longint total;
    longint lower;
    longint a;
    bytes = longint'(1) << size;
    if (burst == 0) return addr;
    if (burst == 2) begin
      total = bytes * (len + 1);
      lower = (addr / total) * total;
      a = addr + i * bytes;
      if (a >= lower + total) a = a - total;
      return a;
    end
    if (i == 0) return addr;
    return ((addr / bytes) * bytes + i * bytes) & ((longint'(1) << ADDR_W) - 1);
  endfunction

  // Byte lanes of a beat inside its line
  function automatic strb_t lanes(longint a, int size);
    strb_t s;
    int lo;
    int hi;
    lo = int'(a & 63);
    hi = int'(((a >> size) << size) & 63) + (1 << size) - 1;
    s  = '0;
    for (int b = lo; b <= hi && b < 64; b++) s[b] = 1'b1;
    return s;
  endfunction

  function automatic logic [1:0] class_resp(int c);
    if (c == CLASS_SLVERR) return 2'b10;
    if (c == CLASS_DECERR) return 2'b11;
    return 2'b00;
  endfunction

  // Take a read burst at its handshake: expected beats from the model
  task automatic accept_read(burst_t b);
    longint prev_line;
    prev_line = -1;
    if ($test$plusargs("debug")) begin
      $display("[%s] %0d AR id %0d addr %0h len %0d size %0d burst %0d", NAME, cyc, b.id, b.addr,
               b.len, b.size, b.burst);
    end
    for (int i = 0; i <= b.len; i++) begin
      longint line;
      int c;
      rbeat_t e;
      line = beat_addr(b.addr, b.len, b.size, b.burst, i) >> 6;
      c = region(line);
      e.data = '0;
      e.resp = class_resp(c);
      if (c == CLASS_PROT) e.data = model_line(line);
      if (c == CLASS_BYPASS) e.data = bypass_line(line);
      if (b.expect_fail) begin
        e.data = '0;
        e.resp = 2'b10;
      end
      e.last = (i == b.len);
      e.lenient = (lockdown_cycle >= 0);
      e.line = line;
      e.first = (line != prev_line);
      rexp[b.id].push_back(e);
      if (line != prev_line) begin
        if (c == CLASS_PROT) ops_read++;
        if (c == CLASS_BYPASS) ops_bypass++;
      end
      prev_line = line;
    end
  endtask

  // Take a write burst at its handshake: apply it to the model line by line
  task automatic accept_write(burst_t b);
    logic [1:0] worst;
    int i;
    bexp_t e;
    if ($test$plusargs("debug")) begin
      $display("[%s] %0d AW id %0d addr %0h len %0d size %0d burst %0d", NAME, cyc, b.id, b.addr,
               b.len, b.size, b.burst);
    end
    worst = 2'b00;
    i = 0;
    while (i <= b.len) begin
      longint line;
      int c;
      data_t merged;
      strb_t strb_union;
      line = beat_addr(b.addr, b.len, b.size, b.burst, i) >> 6;
      c = region(line);
      merged = (c == CLASS_PROT) ? model_line(line) : '0;
      strb_union = '0;
      while (i <= b.len && (beat_addr(
          b.addr, b.len, b.size, b.burst, i
      ) >> 6) == line) begin
        data_t d;
        strb_t s;
        d = wd_store[(b.serial<<8)|i];
        s = ws_store[(b.serial<<8)|i];
        for (int k = 0; k < 64; k++) begin
          if (s[k]) merged[8*k+:8] = d[8*k+:8];
        end
        strb_union |= s;
        i++;
      end
      if (class_resp(c) > worst) worst = class_resp(c);
      if (c == CLASS_PROT) ops_write++;
      if (c == CLASS_BYPASS) ops_bypass++;
      if (c == CLASS_PROT && !b.expect_fail) begin
        wexp_t w;
        model_m[line] = merged;
        w.data = merged;
        w.strb = '1;
        if (strict_writes) wexp[line].push_back(w);
      end
      if (c == CLASS_BYPASS && !b.expect_fail) begin
        wexp_t w;
        data_t old;
        old = bypass_line(line);
        for (int k = 0; k < 64; k++) begin
          if (strb_union[k]) old[8*k+:8] = merged[8*k+:8];
        end
        model_bypass_m[line] = old;
        w.data = merged;
        w.strb = strb_union;
        if (strict_writes) wexp[line].push_back(w);
      end
    end
    e.resp = b.expect_fail ? 2'b10 : worst;
    e.lenient = (lockdown_cycle >= 0);
    bexp[b.id].push_back(e);
  endtask

  // Queue a burst, with its W beats for a write
  task automatic queue_burst(bit write, int id, longint addr, int len, int size, int burst,
                             int partial_pct, bit expect_fail);
    burst_t b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.expect_fail = expect_fail;
    b.serial = serial_next++;
    if (write) begin
      for (int i = 0; i <= len; i++) begin
        wbeat_t w;
        longint a;
        strb_t  l;
        a = beat_addr(addr, len, size, burst, i);
        l = lanes(a, size);
        for (int k = 0; k < 16; k++) w.data[32*k+:32] = $urandom;
        w.strb = l;
        if ($urandom_range(99) < partial_pct) begin
          strb_t keep;
          for (int k = 0; k < 16; k++) keep[4*k+:4] = 4'($urandom);
          w.strb = l & keep;
        end
        w.last = (i == len);
        wd_store[(b.serial<<8)|i] = w.data;
        ws_store[(b.serial<<8)|i] = w.strb;
        w_q.push_back(w);
      end
      aw_q.push_back(b);
    end else begin
      ar_q.push_back(b);
    end
  endtask

  // Scheduled answers by the cycle they are driven in
  ctr_rsp_t ctr_at[longint];
  tag_rsp_t tag_at[longint];
  longint tag_line_at[longint];
  bit tag_hit_at[longint];
  aes_rsp_t aes_at[longint];
  dn_rd_rsp_t rsp_at[longint];
  longint rsp_line_at[longint];
  dn_sig_t sig_at[longint];
  dn_b_t b_at[longint];
  longint b_line_at[longint];

  // Outstanding requests by line, for the ordering checks
  longint last_sig_due = 0;
  int dn_rd_open[longint];
  int dn_reads_line[longint];
  int dn_writes_line[longint];
  int dn_wr_open[longint];
  int tag_rd_open[longint];
  int open_total = 0;

  function automatic longint free_slot_ctr(longint due);
    while (ctr_at.exists(due)) due++;
    return due;
  endfunction

  function automatic longint free_slot_tag(longint due);
    while (tag_at.exists(due)) due++;
    return due;
  endfunction

  function automatic longint free_slot_rsp(longint due);
    while (rsp_at.exists(due)) due++;
    return due;
  endfunction

  function automatic longint free_slot_sig(longint due);
    while (sig_at.exists(due)) due++;
    return due;
  endfunction

  function automatic longint free_slot_b(longint due);
    while (b_at.exists(due)) due++;
    return due;
  endfunction

  function automatic int count_of(int counts[longint], longint key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // Re-encryption engine
  int rk_state = 0;
  longint rk_page;
  longint rk_lock_cycle;
  longint rk_wait;
  longint rk_pending[$];

  // Operations whose counter lookup was taken and whose tag read was not
  bit lookup_taken[longint];

  // Tag writes owed by the unit for line writes that have left
  int tw_owed[longint];
  int rk_count = 0;

  // W bursts completed and B answers seen
  longint wlast_count = 0;
  longint b_count = 0;

  // Answers held by RREADY or BREADY low, and AWs taken while W is held back
  longint r_held_cycles = 0;
  longint b_held_cycles = 0;
  longint aw_without_w = 0;

  // Measurements
  longint lat_ar = -1;
  longint lat_dnr = -1;
  longint lat_rsp = -1;
  longint lat_r = -1;
  bit lat_armed = 1'b0;
  longint lines_done = 0;
  int tag_reports = 0;
  int read_reports = 0;
  int write_reports = 0;
  longint last_report_addr = 0;
  int dn_reads_total = 0;
  int dn_writes_total = 0;
  int rekey_dones = 0;
  int evt_reads = 0;
  int evt_writes = 0;
  int evt_bypasses = 0;

  // Trace of one line's traffic, for debugging
  longint trace_line = -1;
  initial begin
    if (!$value$plusargs("trace=%h", trace_line)) trace_line = -1;
  end

  always @(posedge clk) begin
    if (rst_n && trace_line >= 0) begin
      if (ctr_req_valid && ctr_req_ready && line_of_rline(
              {ctr_req.page, ctr_req.line}
          ) == trace_line)
        $display("[%s] %0d ctr req op %0h kind %0d", NAME, cyc, ctr_req.op, ctr_req.kind);
      if (ctr_rsp_valid)
        $display(
            "[%s] %0d ctr rsp op %0h st %0d ctr %0h",
            NAME,
            cyc,
            ctr_rsp.op,
            ctr_rsp.status,
            ctr_rsp.ctr
        );
      if (tag_req_valid && tag_req_ready && line_of_rline(tag_req.line) == trace_line)
        $display("[%s] %0d tag req %0h kind %0d", NAME, cyc, tag_req.tag, tag_req.kind);
      if (tag_rsp_valid) $display("[%s] %0d tag rsp %0h", NAME, cyc, tag_rsp.tag);
      if (dn_rd_valid && dn_rd_ready && (longint'(dn_rd.addr) >> 6) == trace_line)
        $display("[%s] %0d dn rd %0h", NAME, cyc, dn_rd.tag);
      if (dn_rsp_valid) $display("[%s] %0d dn rsp %0h", NAME, cyc, dn_rsp.tag);
      if (dn_wr_valid && dn_wr_ready && (longint'(dn_wr.addr) >> 6) == trace_line)
        $display("[%s] %0d dn wr %0h", NAME, cyc, dn_wr.tag);
      if (dn_b_valid) $display("[%s] %0d dn b %0h", NAME, cyc, dn_b.tag);
      if (aes_req_valid && aes_req_ready && longint'(aes_req.where) == trace_line)
        $display("[%s] %0d aes %0h nonce %0h", NAME, cyc, aes_req.tag, aes_req.nonce);
      if (rvalid && rready)
        $display("[%s] %0d R id %0d resp %0d last %0d", NAME, cyc, rid, rresp, rlast);
      if (bvalid && bready) $display("[%s] %0d B id %0d resp %0d", NAME, cyc, bid, bresp);
      if (rekey_req_valid && rekey_req_ready)
        $display("[%s] %0d rekey req %0h page %0h", NAME, cyc, rekey_req.op, rekey_req.page);
      if (rekey_done_valid)
        $display("[%s] %0d rekey done ok %0d page %0h", NAME, cyc, rekey_done.ok, rekey_done.page);
    end
  end

  // Cycle in which the R beat and the B on the channel were first offered
  longint r_offered = -1;
  longint b_offered = -1;

  always @(posedge clk) begin
    if (!rvalid || rready) r_offered <= -1;
    else if (r_offered < 0) r_offered <= cyc;
    if (!bvalid || bready) b_offered <= -1;
    else if (b_offered < 0) b_offered <= cyc;
  end

  // Cycle in which the counter request and the line write on the channel were first offered
  longint ctr_offered = -1;
  longint dn_wr_offered = -1;

  always @(posedge clk) begin
    if (!ctr_req_valid || ctr_req_ready) ctr_offered <= -1;
    else if (ctr_offered < 0) ctr_offered <= cyc;
    if (!dn_wr_valid || dn_wr_ready) dn_wr_offered <= -1;
    else if (dn_wr_offered < 0) dn_wr_offered <= cyc;
  end

  // Check that every request channel holds an offered request, unchanged, until it is taken
  bit ctr_waiting = 1'b0;
  bit tag_waiting = 1'b0;
  bit dn_rd_waiting = 1'b0;
  bit dn_wr_waiting = 1'b0;
  bit rekey_waiting = 1'b0;
  ctr_req_t ctr_req_held;
  tag_req_t tag_req_held;
  dn_rd_req_t dn_rd_held;
  dn_wr_req_t dn_wr_held;
  rekey_req_t rekey_req_held;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctr_waiting && !(ctr_req_valid && ctr_req === ctr_req_held))
        fail("counter request changed while waiting");
      if (tag_waiting && !(tag_req_valid && tag_req === tag_req_held))
        fail("tag request changed while waiting");
      if (dn_rd_waiting && !(dn_rd_valid && dn_rd === dn_rd_held))
        fail("DRAM read changed while waiting");
      if (dn_wr_waiting && !(dn_wr_valid && dn_wr === dn_wr_held))
        fail("line write changed while waiting");
      if (rekey_waiting && !(rekey_req_valid && rekey_req === rekey_req_held))
        fail("re-encryption request changed while waiting");
    end
    ctr_waiting <= rst_n && ctr_req_valid && !ctr_req_ready;
    tag_waiting <= rst_n && tag_req_valid && !tag_req_ready;
    dn_rd_waiting <= rst_n && dn_rd_valid && !dn_rd_ready;
    dn_wr_waiting <= rst_n && dn_wr_valid && !dn_wr_ready;
    rekey_waiting <= rst_n && rekey_req_valid && !rekey_req_ready;
    ctr_req_held <= ctr_req;
    tag_req_held <= tag_req;
    dn_rd_held <= dn_rd;
    dn_wr_held <= dn_wr;
    rekey_req_held <= rekey_req;
  end

  // An answer first offered two cycles after lockdown must be an error
  function automatic bit after_lockdown(longint offered);
    return lockdown_cycle >= 0 && ((offered < 0 ? cyc : offered) >= lockdown_cycle + 2);
  endfunction

  // Idle rule: idle covers work for the caches, the AES engine and DRAM, and no answer that
  // waits for the fabric. While every new line gets an error, idle once set stays set, and
  // idle is clear while the unit has a request offered or an answer owed to it.
  bit errors_only_r = 1'b0;
  bit idle_r = 1'b0;
  longint idle_kept_checks = 0;
  longint idle_busy_checks = 0;

  function automatic bit requests_open();
    return ctr_req_valid || tag_req_valid || aes_req_valid || dn_rd_valid || dn_wr_valid
        || rekey_req_valid || ctr_rsp_valid || tag_rsp_valid || aes_rsp_valid || dn_early_valid
        || dn_rsp_valid || dn_sig_valid || dn_b_valid || ctr_at.size() != 0 || tag_at.size() != 0
        || aes_at.size() != 0 || rsp_at.size() != 0 || sig_at.size() != 0 || b_at.size() != 0;
  endfunction

  // Check idle against the rule, on this cycle's values before the stand-ins move on
  task automatic check_idle();
    bit errors_only;
    errors_only = !cfg.enable || cfg.lockdown;
    if (errors_only && errors_only_r && idle_r) begin
      idle_kept_checks++;
      if (!idle) fail("idle dropped while every new line gets an error");
    end
    if (requests_open()) begin
      idle_busy_checks++;
      if (idle) fail("idle with a request offered or an answer owed to the unit");
    end
    errors_only_r = errors_only;
    idle_r = idle;
  endtask

  // One clock of every stand-in unit; handshakes of this cycle, then the next cycle's drive
  always @(posedge clk) begin
    longint nxt;
    nxt = cyc + 1;
    if (rst_n) begin
      check_idle();

      // Upstream writes first: an AW and an AR of one cycle count the AW first
      if (awvalid && awready) begin
        accept_write(aw_q[0]);
        void'(aw_q.pop_front());
        if (w_hold) aw_without_w++;
      end
      if (rvalid && !rready) r_held_cycles++;
      if (bvalid && !bready) b_held_cycles++;
      if (arvalid && arready) begin
        accept_read(ar_q[0]);
        if (lat_armed && lat_ar < 0) lat_ar = cyc;
        void'(ar_q.pop_front());
      end
      if (wvalid && wready) begin
        if (wlast) wlast_count++;
        void'(w_q.pop_front());
      end

      // R and B against the model
      if (rvalid && rready) begin
        rbeat_t e;
        if (lat_armed && lat_r < 0) lat_r = cyc;
        if (rexp[rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with none expected", rid));
        end else begin
          e = rexp[rid].pop_front();
          if (rlast !== e.last)
            fail($sformatf("RLAST %0b, expected %0b, ID %0d", rlast, e.last, rid));
          if ((e.lenient || lockdown_cycle >= 0) && rresp == 2'b10 && rdata == '0) begin
          end else if (rresp !== e.resp || rdata !== e.data) begin
            fail($sformatf(
                 "R ID %0d line %0h resp %0d expected %0d, data %s (%0h, expected %0h)",
                 rid,
                 e.line,
                 rresp,
                 e.resp,
                 (rdata === e.data) ? "matches" : "differs",
                 rdata[63:0],
                 e.data[63:0]
                 ));
          end
          if (rresp == 2'b10 && rdata != '0) fail("SLVERR beat with nonzero data");
          if (e.first && after_lockdown(r_offered) && (rresp < 2'b10 || rdata != '0)) begin
            fail($sformatf("line %0h answered with OKAY after lockdown", e.line));
          end
          if (rlast) lines_done++;
        end
      end
      if (bvalid && bready) begin
        bexp_t e;
        b_count++;
        if (b_count > wlast_count) fail("B ahead of the last W beat of its burst");
        if (bexp[bid].size() == 0) begin
          fail($sformatf("B for ID %0d with none expected", bid));
        end else begin
          e = bexp[bid].pop_front();
          if (!((e.lenient || lockdown_cycle >= 0) && bresp == 2'b10) && bresp !== e.resp) begin
            fail($sformatf("B ID %0d resp %0d expected %0d", bid, bresp, e.resp));
          end
          if (after_lockdown(b_offered) && bresp < 2'b10)
            fail("B answered with OKAY after lockdown");
          lines_done++;
        end
      end

      // Reports and events
      if (err_rd.valid) begin
        last_report_addr = longint'(err_rd.addr);
        if (err_rd.kind == ERR_DATA_TAG) tag_reports++;
        else if (err_rd.kind == ERR_READ) read_reports++;
        else fail("unexpected read-side report kind");
      end
      if (err_wr.valid) begin
        write_reports++;
        last_report_addr = longint'(err_wr.addr);
        if (err_wr.kind != ERR_WRITE) fail("unexpected write-side report kind");
      end
      if (evt_read) evt_reads++;
      if (evt_write) evt_writes++;
      if (evt_bypass) evt_bypasses++;

      // Counter cache: requests of one leaf take effect in acceptance order
      if (ctr_req_valid && ctr_req_ready) begin
        longint   line;
        ctr_rsp_t r;
        longint   due;
        line = line_of_rline({ctr_req.page, ctr_req.line});
        // A request offered before the lock stays on the channel until it is taken
        if (rk_state != 0 && longint'(ctr_req.page) == rk_page
            && (ctr_offered < 0 ? cyc : ctr_offered) > rk_lock_cycle) begin
          fail($sformatf("counter access to page %0d under re-encryption", rk_page));
        end
        if (ctr_req.kind == CTR_LOOKUP) lookup_taken[longint'(ctr_req.op)] = 1'b1;
        r.op = ctr_req.op;
        r.ctr = ctr_line(line);
        r.status = CTR_OK;
        due = free_slot_ctr(cyc + 2);
        if (ctr_req.kind == CTR_INC) begin
          if (r.ctr.minor == minor_t'(MINOR_MAX)) begin
            r.status = CTR_OVERFLOW;
          end else begin
            r.ctr.minor = r.ctr.minor + 1'b1;
            ctr_m[line] = r.ctr;
            if (strict_writes) inc_q[line].push_back(r.ctr);
          end
          ctr_at[due] = r;
        end else if (ctr_fail_line.exists(line)) begin
          r.status = CTR_FAIL_TAG;
          ctr_at[due] = r;
        end else if ($urandom_range(99) < ctr_miss_pct) begin
          ctr_rsp_t m;
          m = r;
          m.status = CTR_MISS;
          ctr_at[due] = m;
          ctr_at[free_slot_ctr(due+$urandom_range(60, 5))] = r;
        end else begin
          ctr_at[due] = r;
        end
      end

      // Tag cache: a missing block answers with the value at its fill
      if (tag_req_valid && tag_req_ready) begin
        longint line;
        line = line_of_rline(tag_req.line);
        if (tag_req.kind == TAG_WRITE) begin
          if (count_of(tag_rd_open, line) != 0) begin
            fail($sformatf("tag write of line %0h before an older read holds its tag", line));
          end
          tag_m[line] = tag_req.mac;
          tw_owed[line] = count_of(tw_owed, line) - 1;
        end else begin
          longint due;
          tag_rsp_t r;
          bit hit;
          if (!lookup_taken.exists(longint'(op_t'(tag_req.tag))))
            fail($sformatf("tag read of line %0h ahead of its counter lookup", line));
          lookup_taken.delete(longint'(op_t'(tag_req.tag)));
          hit = ($urandom_range(99) >= tag_miss_pct);
          due = free_slot_tag(hit ? cyc + 2 : cyc + $urandom_range(80, 10));
          r.tag = tag_req.tag;
          r.status = tag_fail_line.exists(line) ? TAG_FAIL_READ : TAG_OK;
          r.mac = tag_m.exists(line) ? tag_m[line] : '0;
          tag_at[due] = r;
          tag_line_at[due] = line;
          tag_hit_at[due] = hit;
          tag_rd_open[line] = count_of(tag_rd_open, line) + 1;
        end
      end

      // AES engine: exactly AES_LAT cycles
      if (aes_req_valid && aes_req_ready) begin
        aes_rsp_t r;
        if (aes_req.kind != AES_DATA) fail("keystream request of the wrong kind");
        r.src = AES_SRC_UP;
        r.tag = aes_req.tag;
        r.keystream = keystream(longint'(aes_req.where), aes_req.nonce);
        r.mask = mask_of(longint'(aes_req.where), aes_req.nonce);
        aes_at[cyc+AES_LAT] = r;
      end

      // DRAM reads
      if (dn_rd_valid && dn_rd_ready) begin
        longint line;
        longint due;
        dn_rd_rsp_t r;
        line = longint'(dn_rd.addr) >> 6;
        if (dn_rd.addr[5:0] != '0) fail("unaligned DRAM read");
        if (count_of(dn_wr_open, line) != 0)
          fail($sformatf("DRAM read of line %0h passes a write", line));
        if (lat_armed && lat_dnr < 0) lat_dnr = cyc;
        r.src   = DN_SRC_UP;
        r.tag   = dn_rd.tag;
        r.error = rd_error_line.exists(line);
        if (dn_rd.kind == DN_PLAIN) begin
          r.data = dram_bypass_m.exists(line) ? dram_bypass_m[line] : '0;
          r.hash = '0;
        end else begin
          if (dn_rd.kind != DN_DATA) fail("DRAM read of the wrong kind");
          r.data = dram_m.exists(line) ? dram_m[line] : '0;
          r.hash = hash_of(r.data);
        end
        due = free_slot_rsp(cyc + $urandom_range(dn_lat_max, dn_lat_min));
        rsp_at[due] = r;
        rsp_line_at[due] = line;
        dn_rd_open[line] = count_of(dn_rd_open, line) + 1;
        dn_reads_line[line] = count_of(dn_reads_line, line) + 1;
        dn_reads_total++;
      end

      // DRAM writes, with their data tag ahead of the B
      if (dn_wr_valid && dn_wr_ready) begin
        longint line;
        longint sig_due;
        longint b_due;
        dn_b_t  b;
        line = longint'(dn_wr.addr) >> 6;
        dn_writes_total++;
        dn_writes_line[line] = count_of(dn_writes_line, line) + 1;
        if (lockdown_cycle >= 0 && (dn_wr_offered < 0 ? cyc : dn_wr_offered) > lockdown_cycle)
          fail("line write leaves after lockdown");
        if (dn_wr.addr[5:0] != '0) fail("unaligned DRAM write");
        if (count_of(dn_rd_open, line) != 0)
          fail($sformatf("DRAM write of line %0h passes a read", line));
        if (dn_wr.tag[7] != 1'b1) fail("line write without a write tag");
        // The sign unit answers in write order
        sig_due = free_slot_sig(cyc + 2 + $urandom_range(4));
        if (sig_due <= last_sig_due) sig_due = free_slot_sig(last_sig_due + 1);
        last_sig_due = sig_due;
        b_due = free_slot_b(sig_due + 1 + $urandom_range(6));
        if (dn_wr.kind == DN_PLAIN) begin
          data_t old;
          old = dram_bypass_m.exists(line) ? dram_bypass_m[line] : '0;
          for (int k = 0; k < 64; k++) begin
            if (dn_wr.strb[k]) old[8*k+:8] = dn_wr.data[8*k+:8];
          end
          dram_bypass_m[line] = old;
          if (strict_writes) begin
            if (!wexp.exists(line) || wexp[line].size() == 0) begin
              fail($sformatf("bypass write of line %0h not expected", line));
            end else begin
              wexp_t w;
              w = wexp[line].pop_front();
              if (dn_wr.strb !== w.strb) fail("bypass write strobes differ");
              for (int k = 0; k < 64; k++) begin
                if (w.strb[k] && dn_wr.data[8*k+:8] !== w.data[8*k+:8]) begin
                  fail($sformatf("bypass write data of line %0h differs", line));
                  break;
                end
              end
            end
          end
        end else begin
          dn_sig_t s;
          if (dn_wr.kind != DN_DATA) fail("line write of the wrong kind");
          if (dn_wr.strb !== '1) fail("protected line write without full strobes");
          if (!b_error_line.exists(line)) dram_m[line] = dn_wr.data;
          s.src = DN_SRC_UP;
          s.tag = dn_wr.tag;
          s.mac = hash_of(dn_wr.data) ^ dn_wr.mask;
          sig_at[sig_due] = s;
          tw_owed[line] = count_of(tw_owed, line) + 1;
          if (strict_writes) begin
            if (!wexp.exists(
                    line
                ) || !inc_q.exists(
                    line
                ) || wexp[line].size() == 0 || inc_q[line].size() == 0) begin
              fail($sformatf(
                   "line write of %0h not expected (%0d model writes, %0d increments)",
                   line,
                   wexp.exists(
                       line
                   ) ? wexp[line].size() : 0,
                   inc_q.exists(
                       line
                   ) ? inc_q[line].size() : 0
                   ));
            end else begin
              wexp_t w;
              line_ctr_t c;
              w = wexp[line].pop_front();
              c = inc_q[line].pop_front();
              if (dn_wr.data !== (w.data ^ keystream(line, nonce_of(c)))) begin
                fail($sformatf("ciphertext of line %0h differs from the model", line));
              end
              if (dn_wr.mask !== mask_of(line, nonce_of(c))) fail("data tag mask differs");
            end
          end
        end
        b.src = DN_SRC_UP;
        b.tag = dn_wr.tag;
        b.error = b_error_line.exists(line);
        b.unsent = 1'b0;
        b_at[b_due] = b;
        b_line_at[b_due] = line;
        dn_wr_open[line] = count_of(dn_wr_open, line) + 1;
      end

      // Re-encryption requests
      if (rekey_req_valid && rekey_req_ready) begin
        if (!rekey_req.op.write) fail("re-encryption requested by a read");
        rk_pending.push_back(longint'(rekey_req.page));
      end

      // Note the first DRAM answer of a latency run
      if (dn_rsp_valid) begin
        if (lat_armed && lat_rsp < 0) lat_rsp = cyc;
      end
    end

    // Drive the next cycle
    if (!rst_n) begin
      awvalid <= 1'b0;
      arvalid <= 1'b0;
      wvalid <= 1'b0;
      rready <= 1'b0;
      bready <= 1'b0;
      ctr_req_ready <= 1'b0;
      tag_req_ready <= 1'b0;
      aes_req_ready <= 1'b0;
      dn_rd_ready <= 1'b0;
      dn_wr_ready <= 1'b0;
      rekey_req_ready <= 1'b0;
      ctr_rsp_valid <= 1'b0;
      tag_rsp_valid <= 1'b0;
      aes_rsp_valid <= 1'b0;
      dn_early_valid <= 1'b0;
      dn_rsp_valid <= 1'b0;
      dn_sig_valid <= 1'b0;
      dn_b_valid <= 1'b0;
      rekey_lock <= '0;
      rekey_done_valid <= 1'b0;
    end else begin
      bit aw_free;
      bit ar_free;
      bit w_free;
      aw_free = !awvalid || awready;
      ar_free = !arvalid || arready;
      w_free  = !wvalid || wready;
      if (aw_free) begin
        awvalid <= 1'b0;
        if (aw_q.size() > 0 && $urandom_range(99) >= up_gap_pct) begin
          awvalid <= 1'b1;
          awid <= ID_W'(aw_q[0].id);
          awaddr <= ADDR_W'(aw_q[0].addr);
          awlen <= 8'(aw_q[0].len);
          awsize <= 3'(aw_q[0].size);
          awburst <= 2'(aw_q[0].burst);
        end
      end
      if (ar_free) begin
        arvalid <= 1'b0;
        if (ar_q.size() > 0 && $urandom_range(99) >= up_gap_pct) begin
          arvalid <= 1'b1;
          arid <= ID_W'(ar_q[0].id);
          araddr <= ADDR_W'(ar_q[0].addr);
          arlen <= 8'(ar_q[0].len);
          arsize <= 3'(ar_q[0].size);
          arburst <= 2'(ar_q[0].burst);
        end
      end
      if (w_free) begin
        wvalid <= 1'b0;
        if (w_q.size() > 0 && !w_hold && $urandom_range(99) >= up_gap_pct) begin
          wvalid <= 1'b1;
          wdata  <= w_q[0].data;
          wstrb  <= w_q[0].strb;
          wlast  <= w_q[0].last;
        end
      end
      rready <= ($urandom_range(99) < r_ready_pct);
      bready <= ($urandom_range(99) < b_ready_pct);
      ctr_req_ready <= ($urandom_range(99) < ctr_ready_pct);
      tag_req_ready <= ($urandom_range(99) < tag_ready_pct);
      aes_req_ready <= ($urandom_range(99) < aes_ready_pct);
      dn_rd_ready <= ($urandom_range(99) < dn_rd_ready_pct);
      dn_wr_ready <= ($urandom_range(99) < dn_wr_ready_pct);
      rekey_req_ready <= ($urandom_range(99) < rk_ready_pct);

      // Counter answers
      ctr_rsp_valid <= 1'b0;
      if (ctr_at.exists(nxt)) begin
        ctr_rsp_valid <= 1'b1;
        ctr_rsp <= ctr_at[nxt];
        ctr_at.delete(nxt);
      end

      // Tag answers
      tag_rsp_valid <= 1'b0;
      if (tag_at.exists(nxt)) begin
        tag_rsp_t r;
        longint   line;
        r = tag_at[nxt];
        line = tag_line_at[nxt];
        if (!tag_hit_at[nxt]) r.mac = tag_m.exists(line) ? tag_m[line] : '0;
        tag_rsp_valid <= 1'b1;
        tag_rsp <= r;
        tag_rd_open[line] = tag_rd_open[line] - 1;
        tag_at.delete(nxt);
      end

      // AES answers
      aes_rsp_valid <= 1'b0;
      if (aes_at.exists(nxt)) begin
        aes_rsp_valid <= 1'b1;
        aes_rsp <= aes_at[nxt];
        aes_at.delete(nxt);
      end

      // DRAM answers and their early notice
      dn_early_valid <= 1'b0;
      if (rsp_at.exists(nxt + RD_EARLY)) begin
        dn_early_valid <= 1'b1;
        dn_early.src   <= DN_SRC_UP;
        dn_early.tag   <= rsp_at[nxt+RD_EARLY].tag;
      end
      dn_rsp_valid <= 1'b0;
      if (rsp_at.exists(nxt)) begin
        dn_rsp_valid <= 1'b1;
        dn_rsp <= rsp_at[nxt];
        dn_rd_open[rsp_line_at[nxt]] = dn_rd_open[rsp_line_at[nxt]] - 1;
        rsp_at.delete(nxt);
      end
      dn_sig_valid <= 1'b0;
      if (sig_at.exists(nxt)) begin
        dn_sig_valid <= 1'b1;
        dn_sig <= sig_at[nxt];
        sig_at.delete(nxt);
      end
      dn_b_valid <= 1'b0;
      if (b_at.exists(nxt)) begin
        dn_b_valid <= 1'b1;
        dn_b <= b_at[nxt];
        dn_wr_open[b_line_at[nxt]] = dn_wr_open[b_line_at[nxt]] - 1;
        b_at.delete(nxt);
      end

      // Re-encryption engine in one slot
      rekey_done_valid <= 1'b0;
      case (rk_state)
        0: begin
          if (rk_pending.size() > 0) begin
            rk_page = rk_pending.pop_front();
            rekey_lock[0].valid <= 1'b1;
            rekey_lock[0].page  <= page_t'(rk_page);
            rk_lock_cycle = nxt;
            rk_state = (rk_ok != 0) ? 1 : 3;
          end
        end
        1: begin
          if (rekey_drained[0]) begin
            for (int m = 0; m < 64; m++) begin
              longint line;
              line = DATA_LINE0 + rk_page * 64 + m;
              if (count_of(dn_rd_open, line) != 0 || count_of(dn_wr_open, line) != 0) begin
                fail($sformatf("drained with DRAM access of line %0h open", line));
              end
              if (count_of(tag_rd_open, line) != 0 || count_of(tw_owed, line) != 0) begin
                fail($sformatf("drained with a tag read or tag write of line %0h owed", line));
              end
            end
            rk_wait  = nxt + $urandom_range(20, 4);
            rk_state = 2;
          end
        end
        2: begin
          if (nxt >= rk_wait) begin
            // Re-encrypt the page under (major + 1, 0) from the DRAM image
            line_ctr_t old;
            line_ctr_t fresh;
            for (int m = 0; m < 64; m++) begin
              longint line;
              data_t  plain;
              line = DATA_LINE0 + rk_page * 64 + m;
              old = ctr_line(line);
              plain = (old == '0) ?
                  '0 : ((dram_m.exists(line) ? dram_m[line] : '0) ^ keystream(line, nonce_of(old)));
              fresh.major = old.major + 1;
              fresh.minor = '0;
              ctr_m[line] = fresh;
              dram_m[line] = plain ^ keystream(line, nonce_of(fresh));
              tag_m[line] = hash_of(dram_m[line]) ^ mask_of(line, nonce_of(fresh));
            end
            rekey_done_valid <= 1'b1;
            rekey_done.slot <= 1'b0;
            rekey_done.ok <= 1'b1;
            rekey_done.page <= page_t'(rk_page);
            rekey_lock[0].valid <= 1'b0;
            rk_count++;
            rk_state = 0;
          end
        end
        default: begin
          rekey_done_valid <= 1'b1;
          rekey_done.slot <= 1'b0;
          rekey_done.ok <= 1'b0;
          rekey_done.page <= page_t'(rk_page);
          rekey_lock[0].valid <= 1'b0;
          rk_count++;
          rk_state = 0;
        end
      endcase
    end
    cyc <= cyc + 1;
  end

  // Stop the run when no R or B completes for a long time while bursts are owed. The bound
  // is far above the slowest answer under stress and re-encryption, and far below the
  // runner's wall-clock limit.
  localparam int unsigned STALL_CYCLES = 20000;
  int unsigned stall_cycles = 0;

  always @(posedge clk) begin
    bit owed;
    owed = ar_q.size() != 0 || aw_q.size() != 0;
    for (int id = 0; id < IDS; id++) owed |= rexp[id].size() != 0 || bexp[id].size() != 0;
    if (!rst_n || !owed || (rvalid && rready) || (bvalid && bready)) begin
      stall_cycles <= 0;
    end else if (stall_cycles >= STALL_CYCLES) begin
      fail($sformatf("no R or B for %0d cycles with bursts owed", STALL_CYCLES));
      $fatal(1, "[%s] cycle watchdog expired at cycle %0d", NAME, cyc);
    end else begin
      stall_cycles <= stall_cycles + 1;
    end
  end

  // R beats and B answers still owed to the fabric
  function automatic bit answers_owed();
    for (int id = 0; id < IDS; id++) begin
      if (rexp[id].size() != 0 || bexp[id].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Wait until every queue and answer has drained
  task automatic wait_idle(string what);
    longint start;
    int quiet;
    start = cyc;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (idle && ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0
          && ctr_at.size() == 0 && tag_at.size() == 0 && aes_at.size() == 0
          && rsp_at.size() == 0 && sig_at.size() == 0 && b_at.size() == 0 && rk_state == 0
          && !awvalid && !arvalid && !answers_owed()) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cyc - start > WATCHDOG_CYCLES) begin
        fail($sformatf("%s did not finish", what));
        for (int id = 0; id < IDS; id++) begin
          if (rexp[id].size() != 0)
            fail($sformatf("%s: %0d R beats missing for ID %0d", what, rexp[id].size(), id));
          if (bexp[id].size() != 0)
            fail($sformatf("%s: %0d B missing for ID %0d", what, bexp[id].size(), id));
        end
        return;
      end
    end
    foreach (wexp[line]) begin
      if (wexp[line].size() != 0 && lockdown_cycle < 0) begin
        fail($sformatf("%s: line write of %0h missing", what, line));
      end
    end

    // Check every line write that got its B without error also wrote its tag
    foreach (tw_owed[line]) begin
      if (tw_owed[line] != 0 && lockdown_cycle < 0 && !b_error_line.exists(line)) begin
        fail($sformatf("%s: %0d tag writes of line %0h missing", what, tw_owed[line], line));
      end
    end
    wexp.delete();
    inc_q.delete();
  endtask

  // Address of a random line: hot protected lines, bypass lines or metadata
  function automatic longint pick_line(int prot_pct, int meta_pct, int hot_pages, int hot_lines);
    int roll;
    roll = $urandom_range(99);
    if (roll < prot_pct) begin
      return DATA_LINE0 + $urandom_range(hot_pages - 1) * 64 + $urandom_range(hot_lines - 1);
    end
    if (roll < prot_pct + meta_pct) begin
      case ($urandom_range(
          2
      ))
        0: return CTR_LINE0 + $urandom_range(PAGES - 1);
        1: return TAG_LINE0 + $urandom_range(8 * PAGES - 1);
        default: return TREE_LINE0 + $urandom_range(TREE_LINES - 1);
      endcase
    end
    return BYPASS_LINE0 + $urandom_range(31);
  endfunction

  // Random bursts of every kind
  task automatic random_bursts(int count, int write_pct, int partial_pct, int prot_pct,
                               int meta_pct, int hot_pages, int hot_lines);
    for (int n = 0; n < count; n++) begin
      longint line;
      longint addr;
      int size;
      int len;
      int burst;
      int roll;
      line = pick_line(prot_pct, meta_pct, hot_pages, hot_lines);
      roll = $urandom_range(99);
      size = ($urandom_range(99) < 70) ? 6 : $urandom_range(5);
      if (roll < 60) begin
        burst = 1;
        len = (size == 6) ? (($urandom_range(9) == 0) ? $urandom_range(15) : $urandom_range(3)) :
            $urandom_range(15);
        addr = line * 64 + (($urandom_range(99) < 30) ? $urandom_range(63) : 0);
        if ($urandom_range(9) == 0) addr = (line | 63) * 64 - 64 * $urandom_range(1);
      end else if (roll < 80) begin
        burst = 2;
        len   = (1 << $urandom_range(1, 4)) - 1;
        addr  = ((line * 64 + $urandom_range(63)) >> size) << size;
      end else begin
        burst = 0;
        len   = $urandom_range(3);
        addr  = ((line * 64 + $urandom_range(63)) >> size) << size;
      end
      queue_burst($urandom_range(99) < write_pct, $urandom_range(IDS - 1), addr, len, size, burst,
                  partial_pct, 1'b0);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3)) @(posedge clk);
      end
    end
  endtask

  // One full or partial single-line burst
  task automatic line_burst(bit write, longint line, bit partial, bit expect_fail);
    queue_burst(write, $urandom_range(IDS - 1), line * 64, 0, 6, 1, partial ? 100 : 0, expect_fail);
  endtask

  task automatic set_stress();
    ctr_ready_pct = 75;
    ctr_miss_pct = 30;
    tag_ready_pct = 75;
    tag_miss_pct = 30;
    aes_ready_pct = 80;
    dn_rd_ready_pct = 75;
    dn_wr_ready_pct = 75;
    dn_lat_min = 3;
    dn_lat_max = 70;
    r_ready_pct = 70;
    b_ready_pct = 70;
    up_gap_pct = 20;
  endtask

  task automatic set_clean(int latency);
    ctr_ready_pct = 100;
    ctr_miss_pct = 0;
    tag_ready_pct = 100;
    tag_miss_pct = 0;
    aes_ready_pct = 100;
    dn_rd_ready_pct = 100;
    dn_wr_ready_pct = 100;
    dn_lat_min = latency;
    dn_lat_max = latency;
    r_ready_pct = 100;
    b_ready_pct = 100;
    up_gap_pct = 0;
  endtask

  // Check the event pulses against the line operations accepted
  task automatic check_events(string what);
    if (evt_reads != ops_read || evt_writes != ops_write || evt_bypasses != ops_bypass) begin
      fail($sformatf(
           "%s: events read %0d write %0d bypass %0d, expected %0d %0d %0d",
           what,
           evt_reads,
           evt_writes,
           evt_bypasses,
           ops_read,
           ops_write,
           ops_bypass
           ));
    end
    evt_reads = 0;
    evt_writes = 0;
    evt_bypasses = 0;
    ops_read = 0;
    ops_write = 0;
    ops_bypass = 0;
  endtask

  // Sustained line rate over a window in the middle of a run, on lines written before
  localparam int unsigned RATE_LINES = 1024;

  task automatic measure_rate(string what, int count, int write_pct, int partial_pct, real target);
    longint start_cycle;
    longint start_lines;
    real rate;
    for (int n = 0; n < count; n++) begin
      longint line;
      line = DATA_LINE0 + $urandom_range(RATE_LINES - 1);
      queue_burst($urandom_range(99) < write_pct, $urandom_range(IDS - 1), line * 64, 0, 6, 1,
                  partial_pct, 1'b0);
    end
    repeat (400) @(posedge clk);
    start_cycle = cyc;
    start_lines = lines_done;
    repeat (1500) @(posedge clk);
    rate = real'(lines_done - start_lines) / real'(cyc - start_cycle);
    // The targets hold for the default build; the smallest build reports its figure
    if (READ_TRACKERS == 96) begin
      $display("[%s] %s: %0.3f lines per cycle (target %0.2f)", NAME, what, rate, target);
      if (rate < target) fail($sformatf("%s below target", what));
    end else begin
      $display("[%s] %s: %0.3f lines per cycle (no target for %0d read trackers)", NAME, what,
               rate, READ_TRACKERS);
    end
    if (ar_q.size() == 0 && aw_q.size() == 0)
      fail($sformatf("%s: traffic ran out before the window closed", what));
    wait_idle(what);
  endtask

  // Wait for the next AR or AW handshake
  task automatic wait_handshake(bit write);
    do @(posedge clk); while (!(write ? (awvalid && awready) : (arvalid && arready)));
  endtask

  // Idle stays clear from the cycle after the handshake until DRAM answers the line
  task automatic expect_work_until_dram(string what, bit write);
    int cycles;
    wait_handshake(write);
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (idle) begin
        fail($sformatf("%s: idle %0d cycles after the handshake, before DRAM", what, cycles));
        break;
      end
      if (write ? dn_b_valid : dn_rsp_valid) break;
      if (cycles > 5000) begin
        fail($sformatf("%s: no DRAM answer", what));
        break;
      end
    end
    $display("[%s] %s: idle clear for %0d cycles up to the DRAM answer", NAME, what, cycles);
  endtask

  // Once only the upstream answer waits, idle is set and stays set while the answer is held
  task automatic expect_idle_while_held(string what, bit write);
    repeat (20) @(posedge clk);
    repeat (200) begin
      @(posedge clk);
      if (!(write ? bvalid : rvalid)) begin
        fail($sformatf("%s: answer not held on the channel", what));
        break;
      end
      if (!idle) begin
        fail($sformatf("%s: idle clear while only the upstream answer waits", what));
        break;
      end
    end
  endtask

  // Change the configuration while the engine is disabled, as the registers allow
  task automatic reconfigure(bit bypass_en, int pages);
    cfg.enable <= 1'b0;
    repeat (4) @(posedge clk);
    cfg.bypass_en  <= bypass_en;
    cfg.data_pages <= PAGES_W'(pages);
    repeat (4) @(posedge clk);
    cfg.enable <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Queue a write while the engine is disabled, so it gets SLVERR at split
  task automatic refused_write(longint line);
    cfg.enable <= 1'b0;
    repeat (4) @(posedge clk);
    line_burst(1'b1, line, 1'b0, 1'b0);
    wait_handshake(1'b1);
    repeat (4) @(posedge clk);
    cfg.enable <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Read and partly write a line behind a refused write whose W beats are held back, then
  // read it again once the W beats are in
  task automatic behind_held_write(longint line);
    line_burst(1'b0, line, 1'b0, 1'b0);
    wait_handshake(1'b0);
    repeat (100) @(posedge clk);
    line_burst(1'b1, line, 1'b1, 1'b0);
    wait_handshake(1'b1);
    repeat (20) @(posedge clk);
    line_burst(1'b0, line, 1'b0, 1'b0);
    wait_handshake(1'b0);
    repeat (20) @(posedge clk);
    w_hold = 1'b0;
  endtask

  // Idle stays set for a number of cycles
  task automatic expect_idle_for(string what, int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (!idle) begin
        fail($sformatf("%s: idle clear", what));
        break;
      end
    end
  endtask

  // Reset for one clock edge. The reset changes just after clock edges, as a reset flop drives
  // it, and the fabric's master and every unit around the slave are reset with it. ENABLE clears
  // with the reset and is set again some cycles later. Memory starts again from INIT's image, so
  // every model is cleared.
  task automatic short_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    cfg.enable <= 1'b0;
    @(negedge clk);
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    for (int id = 0; id < IDS; id++) begin
      rexp[id].delete();
      bexp[id].delete();
    end
    wexp.delete();
    inc_q.delete();
    ctr_at.delete();
    tag_at.delete();
    tag_line_at.delete();
    tag_hit_at.delete();
    aes_at.delete();
    rsp_at.delete();
    rsp_line_at.delete();
    sig_at.delete();
    b_at.delete();
    b_line_at.delete();
    dn_rd_open.delete();
    dn_wr_open.delete();
    tag_rd_open.delete();
    lookup_taken.delete();
    tw_owed.delete();
    rk_state = 0;
    rk_pending.delete();
    model_m.delete();
    model_bypass_m.delete();
    dram_m.delete();
    dram_bypass_m.delete();
    ctr_m.delete();
    tag_m.delete();
    wlast_count = 0;
    b_count = 0;
    ops_read = 0;
    ops_write = 0;
    ops_bypass = 0;
    evt_reads = 0;
    evt_writes = 0;
    evt_bypasses = 0;
    repeat (8) @(posedge clk);
    cfg.enable <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Test sequence
  initial begin
    line_ctr_t ctr_start;
    longint hot;
    int reports;
    int reads_seen;
    longint kept_start;
    o_done = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.bypass_en = 1'b1;
    cfg.data_base = DATA_PAGE0;
    cfg.data_pages = PAGES_W'(PAGES);
    cfg.ctr_base = line_addr_t'(CTR_LINE0);
    cfg.tag_base = line_addr_t'(TAG_LINE0);
    cfg.tree_base = line_addr_t'(TREE_LINE0);
    cfg.tree_levels = 3'd1;
    cfg.level_base[1] = line_addr_t'(TREE_LINE0);
    cfg.level_nodes[0] = PAGES_W'(PAGES);
    cfg.level_nodes[1] = PAGES_W'(TREE_LINES);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Random bursts of every kind under misses and backpressure
    $display("[%s] random traffic", NAME);
    set_stress();
    random_bursts(1500, 40, 30, 70, 10, 4, 16);
    wait_idle("random traffic");
    check_events("random traffic");

    // Hot lines: many writes and reads to few lines, with re-encryptions
    $display("[%s] hot lines", NAME);
    random_bursts(800, 60, 30, 100, 0, 1, 4);
    wait_idle("hot lines");
    $display("[%s] re-encryptions so far: %0d", NAME, rk_count);
    if (rk_count == 0) fail("hot lines caused no re-encryption");
    check_events("hot lines");

    // Hot lines again with tag writes held back, so a drain meets owed tag writes
    $display("[%s] hot lines with slow tag writes", NAME);
    tag_ready_pct = 10;
    random_bursts(400, 60, 30, 100, 0, 1, 4);
    wait_idle("hot lines with slow tag writes");
    tag_ready_pct = 75;
    check_events("hot lines with slow tag writes");

    // Added read latency on a hit in both caches
    $display("[%s] hit latency", NAME);
    set_clean(40);
    line_burst(1'b1, DATA_LINE0 + 200, 1'b0, 1'b0);
    wait_idle("hit latency setup");
    lat_ar = -1;
    lat_dnr = -1;
    lat_rsp = -1;
    lat_r = -1;
    lat_armed = 1'b1;
    line_burst(1'b0, DATA_LINE0 + 200, 1'b0, 1'b0);
    wait_idle("hit latency");
    lat_armed = 1'b0;
    $display("[%s] hit latency: %0d cycles added (AR to R %0d, DRAM %0d)", NAME,
             (lat_r - lat_ar) - (lat_rsp - lat_dnr), lat_r - lat_ar, lat_rsp - lat_dnr);
    if ((lat_r - lat_ar) - (lat_rsp - lat_dnr) > 6) fail("hit latency above 6 cycles");

    // Forwarding: reads and partial writes behind a pending write read no DRAM
    $display("[%s] forwarding", NAME);
    set_clean(60);
    hot = DATA_LINE0 + 300;
    dn_reads_line.delete();
    line_burst(1'b1, hot, 1'b0, 1'b0);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    line_burst(1'b1, hot, 1'b1, 1'b0);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("forwarding");
    if (count_of(dn_reads_line, hot) != 0) fail("forwarded operations read DRAM");
    line_burst(1'b1, hot, 1'b1, 1'b0);
    wait_idle("read-modify-write");
    if (count_of(dn_reads_line, hot) != 1) fail("partial write did not read its line once");

    // A partial write to a never-written line merges into zeros without DRAM
    hot = DATA_LINE0 + 10 * 64 + 5;
    line_burst(1'b1, hot, 1'b1, 1'b0);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("merge into zeros");
    if (count_of(dn_reads_line, hot) != 0) fail("never-written line read from DRAM");

    // WRAP bursts whose window ends on a 16-line boundary stay inside the window
    $display("[%s] wrap bursts", NAME);
    set_clean(30);
    hot = DATA_LINE0 + 64 * 40;
    queue_burst(1'b1, 1, (hot + 15) * 64, 15, 6, 2, 0, 1'b0);
    queue_burst(1'b0, 1, (hot + 15) * 64, 15, 6, 2, 0, 1'b0);
    queue_burst(1'b1, 2, (hot + 31) * 64 + 32, 15, 5, 2, 30, 1'b0);
    queue_burst(1'b0, 2, (hot + 16) * 64, 15, 6, 2, 0, 1'b0);
    queue_burst(1'b1, 3, (hot + 47) * 64, 7, 6, 2, 30, 1'b0);
    queue_burst(1'b0, 3, (hot + 47) * 64, 7, 6, 2, 0, 1'b0);
    wait_idle("wrap bursts");

    // A read that misses its tag block, then a write of its line at once
    $display("[%s] tag write order", NAME);
    for (int lat = 10; lat <= 70; lat += 20) begin
      set_clean(40);
      tag_miss_pct = 100;
      hot = DATA_LINE0 + 400 + lat;
      line_burst(1'b1, hot, 1'b0, 1'b0);
      wait_idle("tag order setup");
      line_burst(1'b0, hot, 1'b0, 1'b0);
      line_burst(1'b1, hot, 1'b0, 1'b0);
      line_burst(1'b0, hot, 1'b0, 1'b0);
      wait_idle("tag order");
    end
    tag_miss_pct = 0;

    // Tamper: a flipped bit fails the line, and a partial write over it changes nothing
    $display("[%s] tamper", NAME);
    set_clean(30);
    hot = DATA_LINE0 + 64 * 20 + 7;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("tamper setup");
    dram_m[hot][77] = !dram_m[hot][77];
    reports = tag_reports;
    line_burst(1'b0, hot, 1'b0, 1'b1);
    wait_idle("tampered read");
    if (tag_reports != reports + 1 || last_report_addr != hot * 64)
      fail("tampered read not reported");
    ctr_start = ctr_line(hot);
    dn_writes_line.delete();
    strict_writes = 1'b0;
    line_burst(1'b1, hot, 1'b1, 1'b1);
    wait_idle("partial write over a tampered line");
    strict_writes = 1'b1;
    if (ctr_line(hot) != ctr_start) fail("failed partial write changed the counter");
    if (count_of(dn_writes_line, hot) != 0) fail("failed partial write reached DRAM");
    if (tag_reports != reports + 2) fail("failed partial write not reported");
    line_burst(1'b1, hot, 1'b0, 1'b0);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("rewrite of a tampered line");

    // Failures of the caches and DRAM
    $display("[%s] failures", NAME);
    hot = DATA_LINE0 + 64 * 21 + 3;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("failure setup");
    rd_error_line[hot] = 1'b1;
    reports = read_reports;
    line_burst(1'b0, hot, 1'b0, 1'b1);
    wait_idle("DRAM read error");
    rd_error_line.delete();
    if (read_reports != reports + 1 || last_report_addr != hot * 64)
      fail("DRAM read error not reported");
    reports = tag_reports + read_reports + write_reports;
    ctr_fail_line[hot] = 1'b1;
    line_burst(1'b0, hot, 1'b0, 1'b1);
    wait_idle("counter failure");
    ctr_fail_line.delete();
    tag_fail_line[hot] = 1'b1;
    line_burst(1'b0, hot, 1'b0, 1'b1);
    wait_idle("tag failure");
    tag_fail_line.delete();
    if (tag_reports + read_reports + write_reports != reports)
      fail("cache failure reported by the unit");
    strict_writes = 1'b0;
    b_error_line[hot] = 1'b1;
    reports = write_reports;
    line_burst(1'b1, hot, 1'b0, 1'b1);
    wait_idle("DRAM write error");
    b_error_line.delete();
    if (write_reports != reports + 1 || last_report_addr != hot * 64)
      fail("DRAM write error not reported");
    line_burst(1'b0, hot, 1'b0, 1'b1);
    wait_idle("read after a write error");
    strict_writes = 1'b1;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("rewrite after a write error");

    // Refused writes: a write that gets an error at split changes nothing, so the reads
    // and partial writes behind it see the line as it was
    $display("[%s] refused writes", NAME);
    set_clean(60);
    hot = DATA_LINE0 + 64 * 22 + 4;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("refused write setup");
    w_hold = 1'b1;
    refused_write(hot);
    behind_held_write(hot);
    wait_idle("read and partial write behind a refused write");

    // Refuse a write while an older read of the line waits for DRAM
    dn_lat_min = 1500;
    dn_lat_max = 1500;
    line_burst(1'b0, hot, 1'b0, 1'b0);
    do @(posedge clk); while (!(dn_rd_valid && dn_rd_ready));
    @(posedge clk);
    dn_lat_min = 60;
    dn_lat_max = 60;
    refused_write(hot);
    line_burst(1'b1, hot, 1'b1, 1'b0);
    wait_handshake(1'b1);
    if (count_of(dn_rd_open, hot) == 0) fail("slow read answered before the partial write");
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("partial write behind a refused write and a slow read");

    // Give a write outside every region DECERR, then bring its line into the data region
    hot = DATA_LINE0 + 64 * (PAGES - 1) + 9;
    reconfigure(1'b0, PAGES - 1);
    w_hold = 1'b1;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_handshake(1'b1);
    repeat (4) @(posedge clk);
    reconfigure(1'b1, PAGES);
    behind_held_write(hot);
    wait_idle("reads and partial write behind a DECERR write");
    check_events("refused writes");

    // Re-encryption: overflow, park and replay; then a refused re-encryption
    $display("[%s] re-encryption", NAME);
    set_stress();
    hot = DATA_LINE0 + 64 * 30 + 9;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("re-encryption setup");
    ctr_start = ctr_line(hot);
    ctr_start.minor = 6'd61;
    ctr_m[hot] = ctr_start;
    dram_m[hot] = model_line(hot) ^ keystream(hot, nonce_of(ctr_start));
    tag_m[hot] = hash_of(dram_m[hot]) ^ mask_of(hot, nonce_of(ctr_start));
    reports = rk_count;
    for (int n = 0; n < 4; n++) begin
      line_burst(1'b1, hot, n[0], 1'b0);
      line_burst(1'b0, hot - 1 + n, 1'b0, 1'b0);
    end
    wait_idle("re-encryption");
    if (rk_count != reports + 1) fail("overflow did not re-encrypt once");
    if (ctr_line(hot).major != ctr_start.major + 1 || ctr_line(hot).minor != 6'd2)
      fail("counter after re-encryption");
    rk_ok = 0;
    hot   = DATA_LINE0 + 64 * 31 + 2;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("refused re-encryption setup");
    ctr_start = ctr_line(hot);
    ctr_start.minor = 6'd63;
    ctr_m[hot] = ctr_start;
    dram_m[hot] = model_line(hot) ^ keystream(hot, nonce_of(ctr_start));
    tag_m[hot] = hash_of(dram_m[hot]) ^ mask_of(hot, nonce_of(ctr_start));
    strict_writes = 1'b0;
    line_burst(1'b1, hot, 1'b0, 1'b1);
    line_burst(1'b0, hot, 1'b0, 1'b0);
    wait_idle("refused re-encryption");
    strict_writes = 1'b1;
    rk_ok = 1;
    if (ctr_line(hot) != ctr_start) fail("refused re-encryption changed the counter");

    // Regions without bypass, and a disabled engine
    $display("[%s] regions", NAME);
    cfg.bypass_en = 1'b0;
    random_bursts(150, 40, 20, 50, 10, 2, 8);
    wait_idle("regions without bypass");
    cfg.bypass_en = 1'b1;
    cfg.enable = 1'b0;
    random_bursts(50, 40, 20, 50, 10, 2, 8);
    wait_idle("disabled engine");
    cfg.enable = 1'b1;
    check_events("regions");

    // Throughput at the targets, with every line written first so reads go to DRAM
    set_clean(80);
    for (int n = 0; n < RATE_LINES; n++) line_burst(1'b1, DATA_LINE0 + n, 1'b0, 1'b0);
    wait_idle("throughput setup");
    dn_rd_ready_pct = 90;
    dn_wr_ready_pct = 90;
    measure_rate("throughput, 2:1 reads to full writes", 4000, 33, 0, 0.9);
    measure_rate("throughput, partial writes", 2500, 100, 100, 0.45);

    // Idle: work in flight keeps it clear, answers held by the fabric do not
    $display("[%s] idle", NAME);
    set_clean(200);
    hot = DATA_LINE0 + 64 * 50 + 1;
    line_burst(1'b1, hot, 1'b0, 1'b0);
    wait_idle("idle setup");
    r_ready_pct = 0;
    b_ready_pct = 0;
    line_burst(1'b0, hot, 1'b0, 1'b0);
    expect_work_until_dram("protected read", 1'b0);
    expect_idle_while_held("protected read, RREADY low", 1'b0);
    line_burst(1'b1, hot, 1'b0, 1'b0);
    expect_work_until_dram("protected write", 1'b1);
    expect_idle_while_held("protected write, BREADY low", 1'b1);
    r_ready_pct = 100;
    b_ready_pct = 100;
    wait_idle("held answers");

    // A protected AW whose W beats are held back is work in flight
    w_hold = 1'b1;
    line_burst(1'b1, hot + 1, 1'b0, 1'b0);
    wait_handshake(1'b1);
    repeat (300) begin
      @(posedge clk);
      if (idle) begin
        fail("idle with a protected write waiting for its W beats");
        break;
      end
    end
    w_hold = 1'b0;
    wait_idle("held W beats");

    // Disabled: every access gets SLVERR, with RREADY and BREADY low and AWs without W
    cfg.enable <= 1'b0;
    wait_idle("disabled");
    kept_start = idle_kept_checks;
    r_held_cycles = 0;
    b_held_cycles = 0;
    aw_without_w = 0;
    r_ready_pct = 0;
    b_ready_pct = 0;
    random_bursts(40, 50, 20, 60, 20, 4, 16);
    expect_idle_for("error traffic, RREADY and BREADY low", 800);
    r_ready_pct = 100;
    b_ready_pct = 100;
    wait_idle("error traffic with answers held");
    w_hold = 1'b1;
    random_bursts(40, 70, 20, 60, 20, 4, 16);
    expect_idle_for("error traffic, AWs without W", 800);
    w_hold = 1'b0;
    wait_idle("error traffic with W held");
    $display("[%s] error traffic: R held %0d cycles, B held %0d cycles, %0d AWs without W", NAME,
             r_held_cycles, b_held_cycles, aw_without_w);
    if (r_held_cycles < 500 || b_held_cycles < 500 || aw_without_w == 0)
      fail("error traffic did not hold R, B or W");
    if (idle_kept_checks - kept_start < 1500) fail("idle kept too few cycles under error traffic");

    // ENABLE toggled under traffic of single-line bursts, which the unit classifies at the
    // handshake as the model does
    set_stress();
    for (int round = 0; round < 30; round++) begin
      for (int n = 0; n < 6; n++) begin
        line_burst($urandom_range(1), pick_line(70, 15, 4, 16), $urandom_range(1), 1'b0);
      end
      repeat ($urandom_range(120, 5)) @(posedge clk);
      cfg.enable <= !cfg.enable;
    end
    cfg.enable <= 1'b1;
    wait_idle("ENABLE toggled");
    check_events("idle");
    $display("[%s] idle checks: %0d cycles kept with errors only, %0d with requests open", NAME,
             idle_kept_checks, idle_busy_checks);
    if (idle_kept_checks < 2000 || idle_busy_checks < 10000) fail("idle rule checked too little");

    // Resets of one edge under traffic, on spread and on hot lines, then traffic to check
    $display("[%s] resets of one edge under traffic", NAME);
    set_stress();
    for (int round = 0; round < 8; round++) begin
      if (round[1]) begin
        aes_ready_pct = 50;
        dn_rd_ready_pct = 30;
        dn_wr_ready_pct = 30;
        r_ready_pct = 30;
        b_ready_pct = 30;
      end
      fork
        random_bursts(400, 50, 30, 90, 5, round[0] ? 1 : 4, round[0] ? 4 : 16);
      join_none
      repeat ($urandom_range(100, 600)) @(posedge clk);
      disable fork;
      short_reset();
      set_stress();
    end

    // A write error answered at the reset edge
    begin
      int waited;
      bit due_now;
      set_clean(30);
      hot = DATA_LINE0 + 64 * 25 + 5;
      b_error_line[hot] = 1'b1;
      strict_writes = 1'b0;
      line_burst(1'b1, hot, 1'b0, 1'b1);
      due_now = 1'b0;
      for (waited = 0; waited < 1000 && !due_now; waited++) begin
        @(negedge clk);
        foreach (b_at[due]) if (due == cyc + 1 && b_at[due].error) due_now = 1'b1;
      end
      if (!due_now) fail("no write error answered for the reset");
      short_reset();
      b_error_line.delete();
      strict_writes = 1'b1;
    end

    // A re-encryption request waiting at the reset edge
    begin
      int waited;
      hot = DATA_LINE0 + 64 * 33 + 2;
      line_burst(1'b1, hot, 1'b0, 1'b0);
      wait_idle("re-encryption request setup");
      ctr_start = ctr_line(hot);
      ctr_start.minor = 6'd63;
      ctr_m[hot] = ctr_start;
      dram_m[hot] = model_line(hot) ^ keystream(hot, nonce_of(ctr_start));
      tag_m[hot] = hash_of(dram_m[hot]) ^ mask_of(hot, nonce_of(ctr_start));
      rk_ready_pct = 0;
      line_burst(1'b1, hot, 1'b0, 1'b0);
      for (waited = 0; waited < 1000 && !rekey_req_valid; waited++) @(negedge clk);
      if (!rekey_req_valid) fail("no re-encryption request for the reset");
      short_reset();
      rk_ready_pct = 70;
    end
    set_stress();
    random_bursts(300, 40, 30, 70, 10, 4, 16);
    wait_idle("traffic after resets of one edge");
    check_events("resets of one edge");

    // Lockdown with operations in flight
    $display("[%s] lockdown", NAME);
    set_stress();
    random_bursts(300, 40, 30, 80, 5, 4, 16);
    repeat (50) @(posedge clk);
    // Drive the lockdown like a register output, clear of the clock edge
    cfg.lockdown <= 1'b1;
    lockdown_cycle = cyc;
    random_bursts(40, 40, 30, 80, 5, 4, 16);
    wait_idle("lockdown");

    $display("[%s] done: %0d DRAM reads, %0d DRAM writes, %0d re-encryptions, %0d errors", NAME,
             dn_reads_total, dn_writes_total, rk_count, errors);
    o_done = 1'b1;
  end

endmodule
