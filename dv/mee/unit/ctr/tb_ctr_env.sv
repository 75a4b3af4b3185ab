// Counter cache test environment

module tb_ctr_env
  import imc_mee_pkg::*;
#(
  parameter int unsigned ENTRIES = 256,
  parameter string NAME = "ctr"
) (
  input  logic clk,
  input  logic start,
  output logic finished,
  output int   error_count
);

  localparam int unsigned MSHRS = 16;
  localparam int unsigned OPS_IN_FLIGHT = 48;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam logic [63:0] MASK_KEY = 64'h5d1c_7a39_e2b4_0f86;
  localparam logic [63:0] HASH_KEY = 64'h93c4_1e07_6ab2_d5f1;
  localparam line_addr_t CTR_BASE = 34'h0_1000_0000;
  localparam line_addr_t TREE_BASE = 34'h0_2000_0000;

  logic rst_n;
  mee_cfg_t cfg;
  logic req_valid;
  ctr_req_t req;
  logic req_ready;
  logic rsp_valid;
  ctr_rsp_t rsp;
  logic leaf_req_valid;
  ctr_leaf_req_t leaf_req;
  logic leaf_req_ready;
  logic leaf_rsp_valid;
  ctr_leaf_rsp_t leaf_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic aes_req_ready;
  logic aes_rsp_valid;
  aes_rsp_t aes_rsp;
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
  logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] root;
  err_rpt_t err_rd;
  err_rpt_t err_wr;
  logic evt_miss;
  logic idle;

  imc_mee_ctr_cache #(
    .ENTRIES(ENTRIES),
    .MSHRS  (MSHRS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_req_valid(req_valid),
    .i_req(req),
    .o_req_ready(req_ready),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .i_leaf_req_valid(leaf_req_valid),
    .i_leaf_req(leaf_req),
    .o_leaf_req_ready(leaf_req_ready),
    .o_leaf_rsp_valid(leaf_rsp_valid),
    .o_leaf_rsp(leaf_rsp),
    .o_aes_req_valid(aes_req_valid),
    .o_aes_req(aes_req),
    .i_aes_req_ready(aes_req_ready),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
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
    .o_root(root),
    .o_err_rd(err_rd),
    .o_err_wr(err_wr),
    .o_evt_miss(evt_miss),
    .o_idle(idle)
  );

  int errors;
  longint cycle;
  assign error_count = errors;

  always @(posedge clk) cycle <= cycle + 1;

  // Report a mismatch
  function automatic void fail(string text);
    $display("ERROR [%s %0d] %s", NAME, cycle, text);
    errors++;
  endfunction

  // ------------------------------------------------------------------
  // Stand-in crypto: keyed mixing for the node mask and for P_7

  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 31);
    x = x * 64'h7fb5_d329_728e_a185;
    x = x ^ (x >> 27);
    x = x * 64'h81da_def4_bc2d_d44d;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic mac_t node_mask(int level, longint index, logic [55:0] counter);
    return mix(mix(MASK_KEY ^ 64'(counter)) ^ (64'(level) << 56) ^ 64'(index));
  endfunction

  function automatic mac_t body_hash(logic [BODY_W-1:0] body);
    logic [63:0] h;
    h = HASH_KEY;
    for (int word = 0; word < 7; word++) h = mix(h ^ body[64*word+:64]);
    return h;
  endfunction

  // ------------------------------------------------------------------
  // Tree geometry

  int levels;
  longint pages;
  longint level_count[8];
  longint level_base[8];

  task automatic set_geometry(longint data_pages);
    pages = data_pages;
    level_count[0] = data_pages;
    levels = 0;
    while (level_count[levels] > 64) begin
      level_count[levels+1] = (level_count[levels] + 7) / 8;
      levels++;
    end
    level_base[1] = TREE_BASE;
    for (int level = 1; level <= 7; level++) begin
      if (level > levels) level_count[level] = 0;
      if (level > 1) level_base[level] = level_base[level-1] + level_count[level-1];
    end
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.init_done = 1'b1;
    cfg.data_pages = PAGES_W'(data_pages);
    cfg.ctr_base = CTR_BASE;
    cfg.tree_base = TREE_BASE;
    cfg.tree_levels = level_t'(levels);
    for (int level = 1; level <= 7; level++) begin
      cfg.level_base[level] = line_addr_t'(level_base[level]);
    end
    for (int level = 0; level <= 7; level++) cfg.level_nodes[level] = PAGES_W'(level_count[level]);
  endtask

  function automatic line_addr_t node_addr(int level, longint index);
    if (level == 0) return line_addr_t'(CTR_BASE + index);
    return line_addr_t'(level_base[level] + index);
  endfunction

  // Level and index of a node line, or -1
  function automatic int addr_level(line_addr_t addr, output longint index);
    if (addr >= CTR_BASE && addr < CTR_BASE + pages) begin
      index = addr - CTR_BASE;
      return 0;
    end
    for (int level = 1; level <= levels; level++) begin
      if (addr >= level_base[level] && addr < level_base[level] + level_count[level]) begin
        index = addr - level_base[level];
        return level;
      end
    end
    index = 0;
    return -1;
  endfunction

  // ------------------------------------------------------------------
  // DRAM image: lines never written hold INIT's image

  data_t dram[line_addr_t];
  bit read_fail[line_addr_t];
  int reads_of[line_addr_t];

  function automatic data_t node_image(int level, longint index, logic [BODY_W-1:0] body,
                                       logic [55:0] parent_counter);
    return {body_hash(body) ^ node_mask(level, index, parent_counter), body};
  endfunction

  function automatic data_t dram_line(line_addr_t addr);
    longint index;
    int level;
    if (dram.exists(addr)) return dram[addr];
    level = addr_level(addr, index);
    if (level < 0) return '0;
    return node_image(level, index, '0, '0);
  endfunction

  // ------------------------------------------------------------------
  // AES engine: answers exactly AES_LAT cycles after each request

  typedef struct {
    longint due;
    req_tag_t tag;
    mac_t mask;
  } aes_job_t;

  aes_job_t aes_queue[$];
  bit aes_stall;
  bit aes_backpressure = 1;

  always @(posedge clk) begin
    aes_req_ready <= !aes_stall && (!aes_backpressure || $urandom_range(7) != 0);
    aes_rsp_valid <= 1'b0;
    if (!rst_n) begin
      aes_queue.delete();
    end else begin
      if (aes_req_valid && aes_req_ready) begin
        aes_job_t job;
        if (aes_req.kind != AES_NODE) fail("mask request of the data kind");
        if (aes_req.nonce[NONCE_W-1:NODE_CTR_W] != '0) fail("mask nonce above the counter");
        job.due = cycle + AES_LAT;
        job.tag = aes_req.tag;
        job.mask =
            node_mask(int'(aes_req.level), longint'(aes_req.where), aes_req.nonce[NODE_CTR_W-1:0]);
        aes_queue.push_back(job);
      end
      if (aes_queue.size() != 0 && aes_queue[0].due == cycle + 1) begin
        aes_rsp_valid <= 1'b1;
        aes_rsp.src <= AES_SRC_CTR;
        aes_rsp.tag <= aes_queue[0].tag;
        aes_rsp.keystream <= '0;
        aes_rsp.mask <= aes_queue[0].mask;
        void'(aes_queue.pop_front());
      end
    end
  end

  // ------------------------------------------------------------------
  // Downstream reads: random latency, answered in any order

  typedef struct {
    longint due;
    req_tag_t tag;
    line_addr_t addr;
    data_t data;
  } read_job_t;

  read_job_t reads[$];
  int read_latency_min = 20;
  int read_latency_max = 90;
  bit dn_backpressure = 1;
  bit dn_stall;
  int node_reads;

  always @(posedge clk) begin
    dn_rd_ready  <= !dn_stall && (!dn_backpressure || ($urandom_range(3) != 0));
    dn_rsp_valid <= 1'b0;
    if (!rst_n) begin
      reads.delete();
    end else begin
      if (dn_rd_valid && dn_rd_ready) begin
        read_job_t job;
        line_addr_t addr;
        longint index;
        addr = dn_rd.addr[ADDR_W-1:6];
        if (dn_rd.kind != DN_NODE) fail("node read of another kind");
        if (dn_rd.addr[5:0] != '0) fail("node read not line aligned");
        if (addr_level(addr, index) < 0) fail($sformatf("read outside the tree: %h", addr));
        job.due  = cycle + $urandom_range(read_latency_max, read_latency_min);
        job.tag  = dn_rd.tag;
        job.addr = addr;
        job.data = dram_line(addr);
        reads.push_back(job);
        node_reads++;
        reads_of[addr] = reads_of.exists(addr) ? reads_of[addr] + 1 : 1;
      end
      begin
        int pick;
        pick = -1;
        foreach (reads[index]) if (pick < 0 && reads[index].due <= cycle) pick = index;
        if (pick >= 0) begin
          dn_rsp_valid <= 1'b1;
          dn_rsp.src   <= DN_SRC_CTR;
          dn_rsp.tag   <= reads[pick].tag;
          dn_rsp.data  <= reads[pick].data;
          dn_rsp.hash  <= body_hash(reads[pick].data[BODY_W-1:0]);
          dn_rsp.error <= read_fail.exists(reads[pick].addr);
          reads.delete(pick);
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Downstream writes: the line changes when its B is sent, B in order

  typedef struct {
    longint due;
    req_tag_t tag;
    line_addr_t addr;
    data_t data;
    bit error;
  } write_job_t;

  write_job_t writes[$];
  bit written[line_addr_t];
  data_t leaf_sent[line_addr_t];

  // A leaf written again never holds a smaller counter for any line than it did before
  function automatic void check_leaf_order(line_addr_t addr, data_t line);
    data_t previous;
    if (!leaf_sent.exists(addr)) return;
    previous = leaf_sent[addr];
    if (line[63:0] < previous[63:0]) begin
      fail($sformatf("leaf %h written with major %0d after %0d", addr, line[63:0], previous[63:0]));
    end else if (line[63:0] == previous[63:0]) begin
      for (int slot = 0; slot < 64; slot++) begin
        if (line[64+6*slot+:6] < previous[64+6*slot+:6]) begin
          fail($sformatf(
               "leaf %h line %0d written with minor %0d after %0d",
               addr,
               slot,
               line[64+6*slot+:6],
               previous[64+6*slot+:6]
               ));
        end
      end
    end
  endfunction

  function automatic bit leaf_written(line_addr_t addr);
    return written.exists(addr);
  endfunction
  int write_latency_min = 10;
  int write_latency_max = 60;
  bit write_fail[line_addr_t];
  int node_writes;

  always @(posedge clk) begin
    dn_wr_ready <= !dn_stall && (!dn_backpressure || ($urandom_range(3) != 0));
    dn_b_valid  <= 1'b0;
    if (!rst_n) begin
      writes.delete();
    end else begin
      if (dn_wr_valid && dn_wr_ready) begin
        write_job_t job;
        longint index;
        job.addr = dn_wr.addr[ADDR_W-1:6];
        if (dn_wr.kind != DN_NODE) fail("node write of another kind");
        if (dn_wr.strb != '1) fail("node write without full strobes");
        if (addr_level(job.addr, index) < 0)
          fail($sformatf("write outside the tree: %h", job.addr));
        job.due = cycle + $urandom_range(write_latency_max, write_latency_min);
        if (writes.size() != 0 && job.due < writes[$].due) job.due = writes[$].due;
        job.tag   = dn_wr.tag;
        job.data  = {body_hash(dn_wr.data[BODY_W-1:0]) ^ dn_wr.mask, dn_wr.data[BODY_W-1:0]};
        job.error = write_fail.exists(job.addr);
        if (addr_level(job.addr, index) == 0) begin
          check_leaf_order(job.addr, job.data);
          leaf_sent[job.addr] = job.data;
        end
        writes.push_back(job);
        written[job.addr] = 1;
        node_writes++;
      end
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        if (!writes[0].error) dram[writes[0].addr] = writes[0].data;
        dn_b_valid <= 1'b1;
        dn_b.src <= DN_SRC_CTR;
        dn_b.tag <= writes[0].tag;
        dn_b.error <= writes[0].error;
        dn_b.unsent <= 1'b0;
        void'(writes.pop_front());
      end
    end
  end

  // ------------------------------------------------------------------
  // Error reports, each expected by the test that causes it

  err_rpt_t read_reports [$];
  err_rpt_t write_reports[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_rd.valid) read_reports.push_back(err_rd);
      if (err_wr.valid) write_reports.push_back(err_wr);
    end
  end

  // ------------------------------------------------------------------
  // Upstream: expected counters per line, kept at acceptance

  typedef struct {
    logic [63:0] major;
    logic [63:0][5:0] minors;
  } leaf_model_t;

  leaf_model_t model[longint];
  longint bad_pages[longint];
  longint bad_first = 0;
  longint bad_count = 0;
  ctr_status_e bad_status;

  typedef struct {
    bit busy;
    bit inc;
    bit miss_seen;
    ctr_status_e status;
    line_ctr_t ctr;
    longint page;
    int line;
    longint accepted;
  } op_record_t;

  op_record_t ops[256];
  int free_ops[$];
  int in_flight;
  int misses_seen;
  int answers;
  longint direct_latency_max;

  // Counters whose increment has been answered, for the FLUSH checks
  leaf_model_t answered[longint];

  function automatic void note_answered(longint page, int line, line_ctr_t ctr);
    leaf_model_t leaf;
    leaf = answered.exists(page) ? answered[page] : '{major: '0, minors: '0};
    leaf.major = ctr.major;
    leaf.minors[line] = ctr.minor;
    answered[page] = leaf;
  endfunction

  function automatic leaf_model_t model_leaf(longint page);
    leaf_model_t leaf;
    if (model.exists(page)) return model[page];
    leaf.major  = '0;
    leaf.minors = '0;
    return leaf;
  endfunction

  // Predict an answer when the request is taken
  function automatic void predict(int id, longint page, int line, bit inc);
    leaf_model_t leaf;
    leaf = model_leaf(page);
    ops[id].busy = 1;
    ops[id].inc = inc;
    ops[id].miss_seen = 0;
    ops[id].page = page;
    ops[id].line = line;
    ops[id].accepted = cycle;
    ops[id].ctr.major = leaf.major;
    ops[id].ctr.minor = leaf.minors[line];
    if (bad_pages.exists(page) || (page >= bad_first && page < bad_first + bad_count)) begin
      ops[id].status = bad_status;
    end else if (inc && leaf.minors[line] == 6'd63) begin
      ops[id].status = CTR_OVERFLOW;
    end else begin
      ops[id].status = CTR_OK;
      if (inc) begin
        leaf.minors[line] = leaf.minors[line] + 1;
        ops[id].ctr.minor = leaf.minors[line];
        model[page] = leaf;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      int id;
      id = int'(rsp.op);
      answers++;
      if (!ops[id].busy) begin
        fail($sformatf("answer for op %0d that is not pending", id));
      end else if (rsp.status == CTR_MISS) begin
        if (ops[id].inc) fail($sformatf("miss answer for increment op %0d", id));
        if (ops[id].miss_seen) fail($sformatf("second miss answer for op %0d", id));
        ops[id].miss_seen = 1;
        misses_seen++;
      end else begin
        if (rsp.status != ops[id].status) begin
          fail($sformatf(
               "op %0d page %0d: status %s, expected %s",
               id,
               ops[id].page,
               rsp.status.name(),
               ops[id].status.name()
               ));
        end else if (rsp.status == CTR_OK && rsp.ctr != ops[id].ctr) begin
          fail($sformatf(
               "op %0d page %0d: counter %0d.%0d, expected %0d.%0d",
               id,
               ops[id].page,
               rsp.ctr.major,
               rsp.ctr.minor,
               ops[id].ctr.major,
               ops[id].ctr.minor
               ));
        end
        if (rsp.status == CTR_OK && ops[id].inc) note_answered(ops[id].page, ops[id].line, rsp.ctr);
        if (!ops[id].miss_seen && cycle - ops[id].accepted > direct_latency_max) begin
          direct_latency_max = cycle - ops[id].accepted;
        end
        ops[id].busy = 0;
        free_ops.push_back(id);
        in_flight--;
      end
    end
  end

  // Every missed lookup is counted once
  int miss_events;
  always @(posedge clk) if (rst_n && evt_miss) miss_events++;

  // Send one request, holding it until it is taken
  task automatic send(longint page, int line, bit inc);
    int id;
    longint limit;
    limit = cycle + WATCHDOG_CYCLES;
    while ((free_ops.size() == 0 || in_flight >= OPS_IN_FLIGHT) && cycle < limit) @(negedge clk);
    if (free_ops.size() == 0 || in_flight >= OPS_IN_FLIGHT)
      $fatal(1, "[%s %0d] no room for a request, %0d in flight", NAME, cycle, in_flight);
    id = free_ops.pop_front();
    req_valid = 1'b1;
    req.op = op_t'(id);
    req.kind = inc ? CTR_INC : CTR_LOOKUP;
    req.page = page_t'(page);
    req.line = line_t'(line);
    limit = cycle + WATCHDOG_CYCLES;
    while (!req_ready && cycle < limit) @(negedge clk);
    if (!req_ready) $fatal(1, "[%s %0d] request for page %0d never taken", NAME, cycle, page);
    @(posedge clk);
    predict(id, page, line, inc);
    in_flight++;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  // Wait until every request has its final answer
  task automatic wait_answers();
    longint limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (in_flight != 0 && cycle < limit) @(negedge clk);
    if (in_flight != 0) fail($sformatf("%0d requests never answered", in_flight));
  endtask

  // Wait until every request has its final answer and the cache is idle
  task automatic drain();
    longint limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (in_flight != 0 && cycle < limit) @(negedge clk);
    if (in_flight != 0) begin
      fail($sformatf("%0d requests never answered", in_flight));
      for (int id = 0; id < 256; id++) begin
        if (ops[id].busy) begin
          $display("  op %0d page %0d inc %0d accepted %0d", id, ops[id].page, ops[id].inc,
                   ops[id].accepted);
          ops[id].busy = 0;
          free_ops.push_back(id);
        end
      end
      in_flight = 0;
    end
    while (!idle && cycle < limit) @(negedge clk);
    if (!idle) fail("cache not idle after its requests");
  endtask

  // ------------------------------------------------------------------
  // Leaf port

  bit leaf_answered[2];
  ctr_leaf_rsp_t leaf_answer[2];

  always @(posedge clk) begin
    if (rst_n && leaf_rsp_valid) begin
      if (leaf_answered[leaf_rsp.slot]) fail("leaf answer not taken");
      leaf_answered[leaf_rsp.slot] = 1;
      leaf_answer[leaf_rsp.slot]   = leaf_rsp;
    end
  end

  // Send a leaf request, holding it until it is taken
  task automatic leaf_send(bit slot, ctr_leaf_kind_e kind, longint page);
    longint limit;
    leaf_answered[slot] = 0;
    leaf_req_valid = 1'b1;
    leaf_req.slot = slot;
    leaf_req.kind = kind;
    leaf_req.page = page_t'(page);
    limit = cycle + WATCHDOG_CYCLES;
    while (!leaf_req_ready && cycle < limit) @(negedge clk);
    if (!leaf_req_ready)
      $fatal(1, "[%s %0d] leaf request for page %0d never taken", NAME, cycle, page);
    @(negedge clk);
    leaf_req_valid = 1'b0;
  endtask

  // Wait for a slot's answer
  task automatic leaf_wait(bit slot, ctr_leaf_kind_e kind, longint page,
                           output ctr_leaf_rsp_t answer);
    longint limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (!leaf_answered[slot] && cycle < limit) @(negedge clk);
    if (!leaf_answered[slot])
      fail($sformatf("leaf %s of page %0d never answered", kind.name(), page));
    answer = leaf_answer[slot];
    leaf_answered[slot] = 0;
  endtask

  task automatic leaf_op(bit slot, ctr_leaf_kind_e kind, longint page,
                         output ctr_leaf_rsp_t answer);
    leaf_send(slot, kind, page);
    leaf_wait(slot, kind, page, answer);
  endtask

  // ------------------------------------------------------------------
  // FLUSH and the check of the whole image

  task automatic flush(bit expect_error);
    longint limit;
    @(negedge clk);
    flush_start = 1'b1;
    @(negedge clk);
    flush_start = 1'b0;
    limit = cycle + WATCHDOG_CYCLES;
    while (!flush_done && cycle < limit) @(posedge clk);
    if (!flush_done) fail("FLUSH never done");
    else if (flush_error != expect_error) fail($sformatf("FLUSH error flag %0d", flush_error));
    @(negedge clk);
    limit = cycle + WATCHDOG_CYCLES;
    while (writes.size() != 0 && cycle < limit) @(negedge clk);
    if (writes.size() != 0)
      $fatal(1, "[%s %0d] %0d writes never answered", NAME, cycle, writes.size());
  endtask

  // Counter that a node's parent in DRAM, or the root, holds for it
  function automatic logic [55:0] parent_counter(int level, longint index);
    data_t parent;
    if (level == levels) return root[index];
    parent = dram_line(node_addr(level + 1, index >> 3));
    return parent[56*(index%8)+:56];
  endfunction

  // Every written node verifies under its parent, and every leaf holds its model
  task automatic check_image();
    int checked;
    checked = 0;
    foreach (dram[addr]) begin
      longint index;
      int level;
      data_t line;
      level = addr_level(addr, index);
      line  = dram[addr];
      if (line[511:448] != (body_hash(
              line[BODY_W-1:0]
          ) ^ node_mask(
              level, index, parent_counter(level, index)
          ))) begin
        fail($sformatf("node %0d.%0d does not verify under its parent after FLUSH", level, index));
      end
      if (level > 0) begin
        for (int child = 0; child < 8; child++) begin
          longint child_index;
          child_index = index * 8 + child;
          if (child_index < level_count[level-1] && !dram.exists(
                  node_addr(level - 1, child_index)
              ) && line[56*child+:56] != '0) begin
            fail($sformatf("node %0d.%0d counts an unwritten child", level, index));
          end
        end
      end
      checked++;
    end
    for (int index = 0; index < level_count[levels]; index++) begin
      if (!dram.exists(node_addr(levels, index)) && root[index] != '0) begin
        fail($sformatf("root counter %0d set for an unwritten node", index));
      end
    end
    foreach (model[page]) begin
      data_t line;
      leaf_model_t leaf;
      line = dram_line(node_addr(0, page));
      leaf = model[page];
      if (line[63:0] != leaf.major || line[447:64] != leaf.minors) begin
        fail($sformatf("leaf %0d in DRAM differs from the expected counters", page));
      end
    end
    $display("[%s %0d] image checked: %0d nodes written, %0d leaves modelled", NAME, cycle,
             checked, model.size());
  endtask

  // ------------------------------------------------------------------
  // Start from an empty cache and INIT's image

  // Forget DRAM's written nodes and the expected counters, which INIT starts again
  task automatic clear_models();
    dram.delete();
    read_fail.delete();
    write_fail.delete();
    reads_of.delete();
    written.delete();
    leaf_sent.delete();
    model.delete();
    answered.delete();
    bad_pages.delete();
    read_reports.delete();
    write_reports.delete();
  endtask

  task automatic restart(longint data_pages);
    rst_n = 1'b0;
    set_geometry(data_pages);
    clear_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Expect exactly one report of a kind and address on the read side
  task automatic expect_read_report(err_kind_e kind, line_addr_t addr);
    if (read_reports.size() != 1) begin
      fail($sformatf("%0d read-side reports, expected one %s", read_reports.size(), kind.name()));
    end else if (read_reports[0].kind != kind || read_reports[0].addr != {addr, 6'b0}) begin
      fail($sformatf(
           "report %s at %h, expected %s at %h",
           read_reports[0].kind.name(),
           read_reports[0].addr,
           kind.name(),
           {
             addr, 6'b0
           }
           ));
    end
    read_reports.delete();
  endtask

  task automatic expect_no_reports();
    if (read_reports.size() != 0 || write_reports.size() != 0) begin
      fail($sformatf(
           "%0d unexpected error reports, first %s at %h",
           read_reports.size() + write_reports.size(),
           read_reports.size() != 0 ? read_reports[0].kind.name() : write_reports[0].kind.name(),
           read_reports.size() != 0 ? read_reports[0].addr : write_reports[0].addr
           ));
    end
    read_reports.delete();
    write_reports.delete();
  endtask

  // ------------------------------------------------------------------
  // Random traffic over a page pool, hot pages and a stride that shares sets

  task automatic traffic(int count, longint pool, int inc_share);
    for (int n = 0; n < count; n++) begin
      longint page;
      int choice;
      choice = $urandom_range(99);
      if (choice < 30) page = $urandom_range(7);
      else if (choice < 60) page = (longint'($urandom_range(31)) * (ENTRIES / 4)) % pages;
      else page = (longint'($urandom) * 7919 + $urandom_range(3)) % pool;
      send(page, $urandom_range(63), $urandom_range(99) < inc_share);
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  // ------------------------------------------------------------------
  // Directed tests

  localparam int unsigned SETS = ENTRIES / 4;

  // The cache's set of a node, used only to aim the eviction tests
  function automatic int cache_set(int level, longint index);
    return int'((index ^ (level * 73)) % SETS);
  endfunction

  function automatic longint path_node(longint page, int level);
    return page >> (3 * level);
  endfunction

  // Leaves of a set, away from a page, that share no path with it above the leaf
  task automatic fill_set(int set, longint avoid, int count);
    int sent;
    longint page;
    sent = 0;
    page = set;
    while (sent < count && page < pages) begin
      if (cache_set(0, page) == set && (page >> 3) != (avoid >> 3)) begin
        send(page, 0, 0);
        sent++;
      end
      page++;
    end
  endtask

  // Cold paths at several depths, with traffic, FLUSH and the image check
  task automatic test_depths();
    longint sizes[4] = '{50, 100, 20000, 64'd1 << 24};
    foreach (sizes[n]) begin
      restart(sizes[n]);
      $display("[%s %0d] depth %0d: %0d pages", NAME, cycle, levels, pages);
      traffic(400, pages < 4096 ? pages : 4096, 40);
      drain();
      flush(0);
      check_image();
      expect_no_reports();
    end
  endtask

  // Two misses that share ancestors read each node once
  task automatic test_shared_ancestors();
    longint page;
    restart(20000);
    $display("[%s %0d] misses that share ancestors", NAME, cycle);
    page = 1234;
    send(page, 1, 0);
    send(page + 1, 2, 0);
    send(page + 2, 3, 1);
    drain();
    for (int level = 1; level <= levels; level++) begin
      line_addr_t addr;
      addr = node_addr(level, path_node(page, level));
      if (!reads_of.exists(addr) || reads_of[addr] != 1) begin
        fail($sformatf(
             "level %0d node read %0d times", level, reads_of.exists(addr) ? reads_of[addr] : 0));
      end
    end
    for (int leaf = 0; leaf < 3; leaf++) begin
      if (reads_of[node_addr(0, page+leaf)] != 1) fail("leaf read more than once");
    end
    if (misses_seen == 0 || miss_events == 0) fail("no miss answer or event");
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Minor 63 answers overflow and changes nothing
  task automatic test_overflow();
    restart(100);
    $display("[%s %0d] minor overflow", NAME, cycle);
    for (int n = 0; n < 66; n++) send(5, 9, 1);
    send(5, 9, 0);
    send(5, 10, 1);
    drain();
    if (model[5].minors[9] != 63) fail("overflow test did not reach minor 63");
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Leaf port: get, bump under rule 2, drop
  task automatic test_leaf_port();
    ctr_leaf_rsp_t answer;
    leaf_model_t   leaf;
    restart(20000);
    $display("[%s %0d] leaf port", NAME, cycle);
    for (int n = 0; n < 5; n++) send(3, n, 1);
    drain();
    leaf_op(0, CTR_LEAF_GET, 3, answer);
    leaf = model_leaf(3);
    if (answer.status != CTR_OK || answer.leaf.major != leaf.major
        || answer.leaf.minors != leaf.minors)
      fail("leaf GET body differs");
    leaf_op(0, CTR_LEAF_BUMP, 3, answer);
    leaf.major++;
    leaf.minors = '0;
    model[3] = leaf;
    if (answer.status != CTR_OK) fail("leaf BUMP failed");
    send(3, 1, 0);
    send(3, 2, 1);
    leaf_op(1, CTR_LEAF_GET, 777, answer);
    if (answer.status != CTR_OK || answer.leaf != '0) fail("cold leaf GET differs");
    leaf_op(1, CTR_LEAF_BUMP, 777, answer);
    leaf = model_leaf(777);
    leaf.major++;
    model[777] = leaf;
    send(777, 0, 0);
    leaf_op(0, CTR_LEAF_GET, 3, answer);
    leaf_op(0, CTR_LEAF_DROP, 3, answer);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // A fill of a leaf whose write-back still waits for its B
  task automatic test_fill_behind_writeback();
    longint page;
    line_addr_t addr;
    bit queued;
    restart(20000);
    $display("[%s %0d] fill behind a queued write-back", NAME, cycle);
    page = 4242;
    addr = node_addr(0, page);
    send(page, 7, 1);
    drain();
    write_latency_min = 3000;
    write_latency_max = 3000;
    fill_set(cache_set(0, page), page, 6);
    wait_answers();
    repeat (100) @(negedge clk);
    queued = 0;
    foreach (writes[n]) if (writes[n].addr == addr) queued = 1;
    if (!queued) fail("the dirty leaf was not evicted with its B pending");
    send(page, 7, 0);
    send(page, 7, 1);
    wait_answers();
    queued = 0;
    foreach (writes[n]) if (writes[n].addr == addr) queued = 1;
    if (queued) fail("the leaf was filled before the B of its write-back");
    drain();
    write_latency_min = 10;
    write_latency_max = 60;
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Push a page's level 1 node out with leaves elsewhere whose parents share its set
  task automatic evict_parent(longint page);
    int parent_set;
    int sent;
    parent_set = cache_set(1, page >> 3);
    sent = 0;
    for (longint node = 0; node < level_count[1] && sent < 6; node++) begin
      bit same_parent_set;
      bit other_leaf_set;
      same_parent_set = cache_set(1, node) == parent_set && node != (page >> 3);
      other_leaf_set  = cache_set(0, node * 8 + 5) != cache_set(0, page);
      if (same_parent_set && other_leaf_set) begin
        send(node * 8 + 5, 0, 0);
        sent++;
      end
    end
    drain();
  endtask

  // A dirty leaf evicted while its parent is being filled
  task automatic test_evict_during_parent_fill();
    longint page;
    line_addr_t leaf_addr;
    line_addr_t parent_addr;
    int parent_reads;
    restart(20000);
    $display("[%s %0d] dirty leaf evicted while its parent fills", NAME, cycle);
    page = 8 * 300 + 2;
    leaf_addr = node_addr(0, page);
    parent_addr = node_addr(1, page >> 3);
    send(page, 4, 1);
    drain();
    evict_parent(page);
    parent_reads = reads_of.exists(parent_addr) ? reads_of[parent_addr] : 0;
    send(page ^ 1, 3, 1);
    fill_set(cache_set(0, page), page, 6);
    drain();
    if (reads_of[parent_addr] != parent_reads + 1) fail("parent not filled again in the test");
    if (!leaf_written(leaf_addr)) fail("dirty leaf not written back in the test");
    send(page, 4, 0);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // A GET keeps no pin, so leaves fetched for two slots leave their set free for walks
  task automatic test_get_holds_no_pin();
    longint page;
    longint held[2];
    int set;
    int found;
    ctr_leaf_rsp_t answer;
    restart(20000);
    $display("[%s %0d] fetched leaves hold no pin", NAME, cycle);
    page = 0;
    while (cache_set(1, page >> 3) != cache_set(0, page)) page++;
    set   = cache_set(0, page);
    found = 0;
    for (longint other = page + 1; other < pages && found < 2; other++) begin
      if (cache_set(
              0, other
          ) == set && cache_set(
              1, other >> 3
          ) != set && (other >> 3) != (page >> 3)) begin
        held[found] = other;
        found++;
      end
    end
    leaf_op(0, CTR_LEAF_GET, held[0], answer);
    leaf_op(1, CTR_LEAF_GET, held[1], answer);
    send(page, 0, 0);
    drain();
    send(page, 1, 1);
    repeat (300) @(negedge clk);
    if (in_flight != 0) fail("increment held up by leaves that a GET fetched");
    traffic(30, 4096, 50);
    send(page, 1, 0);
    leaf_op(0, CTR_LEAF_DROP, held[0], answer);
    if (answer.status != CTR_OK) fail($sformatf("DROP answered %s", answer.status.name()));
    drain();
    leaf_op(1, CTR_LEAF_DROP, held[1], answer);
    if (answer.status != CTR_OK) fail($sformatf("DROP answered %s", answer.status.name()));
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Check a leaf answer against the model
  function automatic void check_leaf_answer(string what, longint page, ctr_leaf_rsp_t answer);
    leaf_model_t leaf;
    leaf = model_leaf(page);
    if (answer.status != CTR_OK) begin
      fail($sformatf("%s of page %0d answered %s", what, page, answer.status.name()));
    end else if (answer.leaf.major != leaf.major || answer.leaf.minors != leaf.minors) begin
      fail($sformatf(
           "%s of page %0d: major %0d, expected %0d", what, page, answer.leaf.major, leaf.major));
    end
  endfunction

  // Bump the model's leaf as the cache must have done when it answers OK
  function automatic void model_bump(longint page);
    leaf_model_t leaf;
    leaf = model_leaf(page);
    leaf.major++;
    leaf.minors = '0;
    model[page] = leaf;
  endfunction

  // Two re-encryptions whose leaves share a set bump their clean leaves while an increment
  // of a third leaf of that set climbs through its clean parent, which shares the set too
  task automatic test_two_slots_one_set();
    longint page;
    longint held[2];
    int set;
    int found;
    ctr_leaf_rsp_t answer[2];
    restart(20000);
    page = 0;
    while (cache_set(1, page >> 3) != cache_set(0, page)) page++;
    set   = cache_set(0, page);
    found = 0;
    for (longint other = page + 1; other < pages && found < 2; other++) begin
      if (cache_set(
              0, other
          ) == set && cache_set(
              1, other >> 3
          ) != set && (other >> 3) != (page >> 3)) begin
        held[found] = other;
        found++;
      end
    end
    $display("[%s %0d] two re-encryptions in set %0d: pages %0d and %0d, increment of %0d", NAME,
             cycle, set, held[0], held[1], page);
    send(page, 1, 1);
    send(held[0], 3, 1);
    send(held[1], 9, 1);
    drain();
    flush(0);

    // Fetch both leaves, start the increment, then bump both at once
    leaf_op(0, CTR_LEAF_GET, held[0], answer[0]);
    check_leaf_answer("GET", held[0], answer[0]);
    leaf_op(1, CTR_LEAF_GET, held[1], answer[1]);
    check_leaf_answer("GET", held[1], answer[1]);
    send(page, 1, 1);
    repeat (300) @(negedge clk);
    if (in_flight != 0) fail("increment held up while two slots hold leaves of its set");
    leaf_send(0, CTR_LEAF_BUMP, held[0]);
    leaf_send(1, CTR_LEAF_BUMP, held[1]);
    for (int slot = 0; slot < 2; slot++) begin
      leaf_wait(1'(slot), CTR_LEAF_BUMP, held[slot], answer[slot]);
      model_bump(held[slot]);
      check_leaf_answer("BUMP", held[slot], answer[slot]);
    end
    wait_answers();

    // The new counters are seen at once
    for (int slot = 0; slot < 2; slot++) begin
      send(held[slot], 3, 0);
      send(held[slot], 9, 1);
    end
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // A bump that needs the leaf's parent fetched fails on a read error and changes nothing
  task automatic test_bump_read_error();
    longint page;
    line_addr_t parent;
    int parent_reads;
    ctr_leaf_rsp_t answer;
    restart(20000);
    $display("[%s %0d] bump failing on a parent read error", NAME, cycle);
    page   = 8 * 300 + 2;
    parent = node_addr(1, page >> 3);
    for (int line = 0; line < 4; line++) send(page, line, 1);
    drain();
    flush(0);
    leaf_op(0, CTR_LEAF_GET, page, answer);
    check_leaf_answer("GET", page, answer);
    evict_parent(page);
    parent_reads = reads_of[parent];
    read_fail[parent] = 1;
    leaf_op(0, CTR_LEAF_BUMP, page, answer);
    if (answer.status != CTR_FAIL_READ)
      fail($sformatf("BUMP over a failed parent read answered %s", answer.status.name()));
    if (reads_of[parent] != parent_reads + 1) fail("parent not fetched for the bump");
    expect_read_report(ERR_READ, parent);
    read_fail.delete();

    // The leaf still holds its old counters, and a second try succeeds
    send(page, 2, 0);
    wait_answers();
    leaf_op(0, CTR_LEAF_GET, page, answer);
    check_leaf_answer("GET after the failed BUMP", page, answer);
    leaf_op(0, CTR_LEAF_BUMP, page, answer);
    model_bump(page);
    check_leaf_answer("BUMP", page, answer);
    send(page, 2, 0);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Start a FLUSH and, at its done, compare every leaf in DRAM with the increments answered
  // before the start
  task automatic flush_at_done(bit exact);
    leaf_model_t previous[longint];
    longint limit;
    @(negedge clk);
    previous = answered;
    flush_start = 1'b1;
    @(negedge clk);
    flush_start = 1'b0;
    limit = cycle + WATCHDOG_CYCLES;
    while (!flush_done && cycle < limit) @(posedge clk);
    if (!flush_done) begin
      fail("FLUSH never done");
      return;
    end
    if (flush_error) fail("FLUSH error flag set");
    foreach (previous[page]) begin
      data_t line;
      leaf_model_t want;
      line = dram_line(node_addr(0, page));
      want = exact ? model_leaf(page) : previous[page];
      if (line[63:0] < want.major || (exact && line[63:0] != want.major)) begin
        fail($sformatf(
             "leaf %0d in DRAM at FLUSH done has major %0d, expected %0d",
             page,
             line[63:0],
             want.major
             ));
      end else if (line[63:0] == want.major) begin
        for (int slot = 0; slot < 64; slot++) begin
          if (line[64+6*slot+:6] < want.minors[slot]
              || (exact && line[64+6*slot+:6] != want.minors[slot])) begin
            fail($sformatf(
                 "leaf %0d line %0d in DRAM at FLUSH done holds %0d, expected %0d",
                 page,
                 slot,
                 line[64+6*slot+:6],
                 want.minors[slot]
                 ));
          end
        end
      end
    end
  endtask

  // FLUSH again and again while increments of six leaves of one set run back to back, so
  // dirty leaves are evicted and their write-backs are queued when a FLUSH starts
  task automatic test_flush_under_increments();
    longint hot[6];
    longint limit;
    int found;
    restart(4096);
    $display("[%s %0d] FLUSH under back-to-back increments", NAME, cycle);
    write_latency_min = 150;
    write_latency_max = 300;
    found = 0;
    for (longint page = 0; page < pages && found < 6; page++) begin
      if (cache_set(0, page) == 5) begin
        hot[found] = page;
        found++;
      end
    end
    for (int round = 0; round < 10; round++) begin
      fork
        for (int n = 0; n < 80; n++) send(hot[$urandom_range(5)], $urandom_range(63), 1'b1);
        begin
          repeat ($urandom_range(5, 80)) @(negedge clk);
          flush_at_done(1'b0);
        end
      join
    end
    wait_answers();

    // Push every dirty entry out with lookups, so the last FLUSH finds only queued write-backs
    write_latency_min = 1500;
    write_latency_max = 1500;
    for (int n = 0; n < 24; n++) send(hot[n%6], n, 1'b1);
    wait_answers();
    for (int n = 0; n < 4000 && u_dut.entry_dirty != '0; n++) begin
      send($urandom_range(pages - 1), 0, 1'b0);
    end
    if (u_dut.entry_dirty != '0) fail("dirty entries left after the lookups");
    if (u_dut.wb_empty) fail("no write-back queued at the last FLUSH start");
    flush_at_done(1'b1);
    limit = cycle + WATCHDOG_CYCLES;
    while (writes.size() != 0 && cycle < limit) @(negedge clk);
    if (writes.size() != 0)
      $fatal(1, "[%s %0d] %0d writes never answered", NAME, cycle, writes.size());
    write_latency_min = 10;
    write_latency_max = 60;
    drain();
    check_image();
    expect_no_reports();
    $display("[%s %0d] 12 FLUSHes checked at their done", NAME, cycle);
  endtask

  // A flipped bit or a read error at each level fails the waiting requests
  task automatic test_bad_node(longint data_pages, bit read_error);
    longint page;
    page = 5000 % data_pages;
    for (int level = 0; level <= 6; level++) begin
      line_addr_t addr;
      restart(data_pages);
      if (level > levels) break;
      $display("[%s %0d] %s at level %0d of %0d", NAME, cycle,
               read_error ? "read error" : "flipped bit", level, levels);
      addr = node_addr(level, path_node(page, level));
      if (read_error) read_fail[addr] = 1;
      else dram[addr] = dram_line(addr) ^ (data_t'(1) << (level * 71 % 512));
      bad_pages[page] = 1;
      bad_status = read_error ? CTR_FAIL_READ : CTR_FAIL_TAG;
      send(page, 3, 0);
      send(page, 4, 1);
      send(page, 3, 0);
      drain();
      expect_read_report(read_error ? ERR_READ : ERR_NODE_TAG, addr);
      if (level == 0) begin
        ctr_leaf_rsp_t answer;
        leaf_op(0, CTR_LEAF_GET, page, answer);
        if (answer.status != bad_status)
          fail($sformatf("leaf GET over a bad path: %s", answer.status.name()));
        expect_read_report(read_error ? ERR_READ : ERR_NODE_TAG, addr);
      end
      read_fail.delete();
      dram.delete(addr);
      bad_pages.delete();
      reads_of.delete();
      send(page, 3, 1);
      drain();
      for (int above = 0; above <= levels; above++) begin
        line_addr_t node;
        int count;
        node  = node_addr(above, path_node(page, above));
        count = reads_of.exists(node) ? reads_of[node] : 0;
        if (above <= level && count != 1) begin
          fail($sformatf(
               "level %0d read %0d times after a failure at level %0d", above, count, level));
        end
        if (above > level && count != 0) begin
          fail($sformatf("accepted level %0d read again", above));
        end
      end
      flush(0);
      check_image();
      expect_no_reports();
    end
  endtask

  // A bad level 2 node under traffic: the pages below it fail, the others go on
  task automatic test_bad_node_under_traffic();
    line_addr_t addr;
    longint node;
    restart(20000);
    $display("[%s %0d] flipped level 2 node under traffic", NAME, cycle);
    node = path_node(5000, 2);
    addr = node_addr(2, node);
    dram[addr] = dram_line(addr) ^ (data_t'(1) << 200);
    bad_first = node * 64;
    bad_count = 64;
    bad_status = CTR_FAIL_TAG;
    for (int n = 0; n < 800; n++) begin
      longint page;
      page = (n % 4 == 0) ? bad_first + $urandom_range(63) : 4096 + $urandom_range(2047);
      send(page, $urandom_range(63), $urandom_range(99) < 40);
    end
    drain();
    if (read_reports.size() == 0) fail("no report of the flipped node");
    foreach (read_reports[n]) begin
      if (read_reports[n].kind != ERR_NODE_TAG || read_reports[n].addr != {addr, 6'b0}) begin
        fail($sformatf("report %s at %h", read_reports[n].kind.name(), read_reports[n].addr));
      end
    end
    $display("[%s %0d] %0d reports of the flipped node", NAME, cycle, read_reports.size());
    read_reports.delete();
    bad_count = 0;
    dram.delete(addr);
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // An older leaf image with its older tag fails, and so does a node written back with an error
  task automatic test_replay_and_write_error();
    longint page;
    line_addr_t addr;
    data_t old_image;
    restart(20000);
    $display("[%s %0d] replayed leaf image", NAME, cycle);
    page = 6000;
    addr = node_addr(0, page);
    send(page, 2, 1);
    drain();
    flush(0);
    old_image = dram[addr];
    send(page, 2, 1);
    drain();
    flush(0);
    fill_set(cache_set(0, page), page, 6);
    drain();
    dram[addr] = old_image;
    bad_pages[page] = 1;
    bad_status = CTR_FAIL_TAG;
    send(page, 2, 0);
    drain();
    expect_read_report(ERR_NODE_TAG, addr);
    bad_pages.delete();

    $display("[%s %0d] replayed level 1 node image", NAME, cycle);
    page = 6008;
    addr = node_addr(1, page >> 3);
    send(page, 0, 1);
    drain();
    flush(0);
    old_image = dram[addr];
    send(page + 1, 0, 1);
    drain();
    flush(0);
    if (dram[addr] == old_image) fail("level 1 node unchanged by a sibling's write");
    evict_parent(page);
    dram[addr] = old_image;
    bad_pages[page+2] = 1;
    send(page + 2, 0, 0);
    drain();
    expect_read_report(ERR_NODE_TAG, addr);
    bad_pages.delete();

    $display("[%s %0d] write-back error", NAME, cycle);
    page = 7000;
    addr = node_addr(0, page);
    send(page, 1, 1);
    drain();
    write_fail[addr] = 1;
    flush(1);
    if (write_reports.size() != 1 || write_reports[0].kind != ERR_WRITE
        || write_reports[0].addr != {addr, 6'b0}) begin
      fail("write-back error not reported once with its address");
    end
    write_reports.delete();
    write_fail.delete();
    fill_set(cache_set(0, page), page, 6);
    drain();
    bad_pages[page] = 1;
    send(page, 1, 0);
    drain();
    expect_read_report(ERR_NODE_TAG, addr);
    bad_pages.delete();
    expect_no_reports();
  endtask

  // Hits on resident leaves: lookups and increments back to back
  task automatic test_throughput();
    longint first;
    longint taken;
    restart(20000);
    $display("[%s %0d] hit throughput", NAME, cycle);
    for (int page = 0; page < 64; page++) send(page, 0, 1);
    drain();
    direct_latency_max = 0;
    misses_seen = 0;
    miss_events = 0;
    first = cycle;
    for (int n = 0; n < 3000; n++) send($urandom_range(63), $urandom_range(62) + 1, n % 3 == 2);
    taken = cycle - first;
    wait_answers();
    $display(
        "[%s %0d] 3000 requests, one increment in three, taken in %0d cycles (%0.3f per cycle)",
        NAME, cycle, taken, 3000.0 / taken);
    if (3000.0 / taken < 0.9) fail("hit throughput below 0.9 requests per cycle");
    first = cycle;
    for (int n = 0; n < 600; n++) send(9, n % 60 + 1, 1);
    taken = cycle - first;
    wait_answers();
    $display("[%s %0d] 600 increments of one leaf taken in %0d cycles (%0.3f per cycle)", NAME,
             cycle, taken, 600.0 / taken);
    if (600.0 / taken < 0.9) fail("back-to-back increments of one leaf below 0.9 per cycle");
    $display("[%s %0d] longest hit answer %0d cycles", NAME, cycle, direct_latency_max);
    if (direct_latency_max > 2) fail("hit answered later than 2 cycles");
    if (misses_seen != 0) fail("misses on resident leaves");
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // A cold path of the deepest tree, with the downstream latency fixed at 80 cycles
  task automatic test_cold_latency();
    longint first;
    longint taken;
    restart(64'd1 << 24);
    $display("[%s %0d] cold path latency", NAME, cycle);
    read_latency_min = 80;
    read_latency_max = 80;
    dn_backpressure = 0;
    aes_backpressure = 0;
    first = cycle;
    send(123456, 5, 0);
    wait_answers();
    taken = cycle - first;
    $display("[%s %0d] lookup with %0d nodes missing answered in %0d cycles (L = 80)", NAME, cycle,
             levels + 1, taken);
    if (taken > 2 * 80 + 100) fail("cold path slower than 2L + 100");
    first = cycle;
    send(123456 + 4096, 5, 1);
    wait_answers();
    taken = cycle - first;
    $display("[%s %0d] increment with 4 nodes missing answered in %0d cycles (L = 80)", NAME,
             cycle, taken);
    read_latency_min = 20;
    read_latency_max = 90;
    dn_backpressure  = 1;
    aes_backpressure = 1;
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // FLUSH while requests keep coming, with the AES engine busy for a while
  task automatic test_flush_under_traffic();
    restart(4096);
    $display("[%s %0d] FLUSH under traffic", NAME, cycle);
    traffic(300, 4096, 60);
    fork
      traffic(300, 4096, 60);
      flush(0);
      begin
        repeat (100) @(negedge clk);
        aes_stall = 1;
        repeat (150) @(negedge clk);
        aes_stall = 0;
      end
    join
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // INIT's clear drops every entry without a write-back and zeroes the root
  task automatic test_init_clear();
    int writes_before;
    restart(20000);
    $display("[%s %0d] INIT clear", NAME, cycle);
    traffic(200, 4096, 60);
    drain();
    writes_before = node_writes;
    @(negedge clk);
    init_clear = 1'b1;
    @(negedge clk);
    init_clear = 1'b0;
    if (root != '0) fail("root not cleared");
    repeat (50) @(negedge clk);
    if (node_writes != writes_before || writes.size() != 0) fail("INIT clear wrote back entries");
    dram.delete();
    model.delete();
    reads_of.delete();
    leaf_sent.delete();
    send(3, 0, 0);
    send(3, 0, 1);
    drain();
    if (!reads_of.exists(node_addr(0, 3))) fail("leaf still cached after INIT clear");
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // DATA_PAGES written while disabled clears INIT_DONE and changes the depth under the nodes
  // of the old tree, which stay cached until KEY_LOAD drops them; then the new tree runs
  task automatic test_depth_change_while_disabled();
    longint sizes[4] = '{40, 300, 64'd1 << 24, 0};
    restart(20000);
    $display("[%s %0d] depth change while disabled", NAME, cycle);
    traffic(400, 4096, 60);
    drain();
    flush(0);
    check_image();
    expect_no_reports();

    // Geometry writes, each held long enough for the check to visit every entry
    foreach (sizes[n]) begin
      set_geometry(sizes[n]);
      cfg.enable = 1'b0;
      cfg.init_done = 1'b0;
      $display("[%s %0d] %0d pages, depth %0d, with the old nodes cached", NAME, cycle, pages,
               levels);
      repeat (2 * ENTRIES) @(negedge clk);
      if (!idle) fail("cache busy after a geometry write");
    end

    // KEY_LOAD and INIT of the new tree
    set_geometry(300);
    cfg.init_done = 1'b0;
    init_clear = 1'b1;
    @(negedge clk);
    init_clear = 1'b0;
    cfg.init_done = 1'b1;
    dram.delete();
    read_fail.delete();
    write_fail.delete();
    reads_of.delete();
    written.delete();
    leaf_sent.delete();
    model.delete();
    answered.delete();
    bad_pages.delete();
    traffic(400, pages, 60);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Random traffic with backpressure and random latency over a pool larger than the cache
  task automatic test_random(longint data_pages, int count);
    restart(data_pages);
    $display("[%s %0d] random traffic: %0d requests over %0d pages, depth %0d", NAME, cycle, count,
             pages, levels);
    traffic(count, pages, 45);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
    traffic(count / 2, pages, 45);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  // Leaf GET and DROP pairs on one slot, beside the traffic of send(). The leaf port takes
  // priority over the request port, so the leaf request changes early in the cycle, before send()
  // looks at the request port's ready at the falling edge.
  task automatic leaf_pairs(bit slot);
    forever begin
      for (int kind = 0; kind < 2; kind++) begin
        @(posedge clk);
        #0.25;
        leaf_answered[slot] = 0;
        leaf_req_valid = 1'b1;
        leaf_req.slot = slot;
        leaf_req.kind = (kind == 0) ? CTR_LEAF_GET : CTR_LEAF_DROP;
        if (kind == 0) leaf_req.page = page_t'($urandom_range(4095));
        do @(negedge clk); while (!leaf_req_ready);
        @(posedge clk);
        #0.25;
        leaf_req_valid = 1'b0;
        while (!leaf_answered[slot]) @(negedge clk);
        leaf_answered[slot] = 0;
      end
    end
  endtask

  // Resets of one clock edge under traffic, with leaf requests waiting. The reset changes just
  // after clock edges, as a reset flop drives it, and the requesters drop their requests with it.
  // The reset clears the cache and the root, so each round goes on from INIT's image, as
  // firmware does after a reset.
  task automatic test_short_reset();
    restart(20000);
    $display("[%s %0d] resets of one edge under traffic", NAME, cycle);
    for (int trial = 0; trial < 6; trial++) begin
      fork
        traffic(100000, 4096, 60);
        leaf_pairs(1'(trial));
      join_none
      repeat ($urandom_range(600, 1200)) @(negedge clk);

      // Hold the AES engine and DRAM not ready for a while, so requests wait at the reset edge
      aes_stall = 1;
      dn_stall  = 1;
      repeat ($urandom_range(10, 40)) @(negedge clk);
      disable fork;
      @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      aes_stall = 0;
      dn_stall = 0;
      req_valid = 1'b0;
      leaf_req_valid = 1'b0;
      for (int id = 0; id < 256; id++) ops[id].busy = 0;
      free_ops.delete();
      for (int id = 0; id < 256; id++) free_ops.push_back(id);
      in_flight = 0;
      leaf_answered = '{0, 0};
      clear_models();
    end
    traffic(400, 4096, 60);
    drain();
    flush(0);
    check_image();
    expect_no_reports();
  endtask

  initial begin
    finished = 1'b0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    leaf_req_valid = 1'b0;
    leaf_req = '0;
    init_clear = 1'b0;
    flush_start = 1'b0;
    aes_stall = 0;
    dn_stall = 0;
    for (int id = 0; id < 256; id++) free_ops.push_back(id);
    set_geometry(100);
    wait (start);
    $display("[%s] cache of %0d entries", NAME, ENTRIES);
    test_depths();
    test_random(4096, 1500);
    test_short_reset();
    if (ENTRIES == 256) begin
      test_throughput();
      test_shared_ancestors();
      test_overflow();
      test_leaf_port();
      test_fill_behind_writeback();
      test_evict_during_parent_fill();
      test_get_holds_no_pin();
      test_two_slots_one_set();
      test_bump_read_error();
      test_flush_under_increments();
      test_bad_node(20000, 0);
      test_bad_node(64'd1 << 24, 0);
      test_bad_node(20000, 1);
      test_replay_and_write_error();
      test_bad_node_under_traffic();
      test_init_clear();
      test_depth_change_while_disabled();
      test_cold_latency();
      test_flush_under_traffic();
    end
    $display(
        "[%s %0d] done: %0d answers, %0d misses, %0d miss events, %0d node reads, %0d node writes, %0d errors",
        NAME, cycle, answers, misses_seen, miss_events, node_reads, node_writes, errors);
    if (misses_seen != miss_events) fail("miss events differ from miss answers");
    finished = 1'b1;
  end

endmodule
