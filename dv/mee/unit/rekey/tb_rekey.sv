// Re-encryption and INIT engine unit testbench

module tb_rekey;
  import imc_mee_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;

  logic clk = 1'b0;
  logic rst_n;
  mee_cfg_t cfg;
  logic init_start;
  logic init_busy;
  logic init_done;
  logic init_error;
  logic init_clear;
  logic flush_start;
  logic flush_busy;
  logic flush_done;
  logic flush_error;
  logic ctr_flush_start;
  logic ctr_flush_done;
  logic ctr_flush_error;
  logic tag_flush_start;
  logic tag_flush_done;
  logic tag_flush_error;
  logic rekey_req_valid;
  rekey_req_t rekey_req;
  logic rekey_req_ready;
  rekey_lock_t [REKEY_SLOTS-1:0] rekey_lock;
  logic rekey_done_valid;
  rekey_done_t rekey_done;
  logic leaf_req_valid;
  ctr_leaf_req_t leaf_req;
  logic leaf_rsp_valid;
  ctr_leaf_rsp_t leaf_rsp;
  logic tag_req_valid;
  tag_req_t tag_req;
  logic tag_rsp_valid;
  tag_rsp_t tag_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic aes_req_ready;
  logic aes_rsp_valid;
  aes_rsp_t aes_rsp;
  logic dn_rd_valid;
  dn_rd_req_t dn_rd;
  logic dn_rsp_valid;
  dn_rd_rsp_t dn_rsp;
  logic dn_wr_valid;
  dn_wr_req_t dn_wr;
  logic dn_wr_ready;
  logic dn_sig_valid;
  dn_sig_t dn_sig;
  logic dn_b_valid;
  dn_b_t dn_b;
  err_rpt_t err_rd;
  err_rpt_t err_wr;
  logic evt_rekey;
  logic idle;

  imc_mee_rekey_engine u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_init_start(init_start),
    .o_init_busy(init_busy),
    .o_init_done(init_done),
    .o_init_error(init_error),
    .o_init_clear(init_clear),
    .i_flush_start(flush_start),
    .o_flush_busy(flush_busy),
    .o_flush_done(flush_done),
    .o_flush_error(flush_error),
    .o_ctr_flush_start(ctr_flush_start),
    .i_ctr_flush_done(ctr_flush_done),
    .i_ctr_flush_error(ctr_flush_error),
    .o_tag_flush_start(tag_flush_start),
    .i_tag_flush_done(tag_flush_done),
    .i_tag_flush_error(tag_flush_error),
    .i_rekey_req_valid(rekey_req_valid),
    .i_rekey_req(rekey_req),
    .o_rekey_req_ready(rekey_req_ready),
    .o_rekey_lock(rekey_lock),
    .i_rekey_drained('0),
    .o_rekey_done_valid(rekey_done_valid),
    .o_rekey_done(rekey_done),
    .o_leaf_req_valid(leaf_req_valid),
    .o_leaf_req(leaf_req),
    .i_leaf_req_ready(1'b1),
    .i_leaf_rsp_valid(leaf_rsp_valid),
    .i_leaf_rsp(leaf_rsp),
    .o_tag_req_valid(tag_req_valid),
    .o_tag_req(tag_req),
    .i_tag_req_ready(1'b1),
    .i_tag_rsp_valid(tag_rsp_valid),
    .i_tag_rsp(tag_rsp),
    .o_aes_req_valid(aes_req_valid),
    .o_aes_req(aes_req),
    .i_aes_req_ready(aes_req_ready),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid),
    .o_dn_rd(dn_rd),
    .i_dn_rd_ready(1'b1),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid),
    .o_dn_wr(dn_wr),
    .i_dn_wr_ready(dn_wr_ready),
    .i_dn_sig_valid(dn_sig_valid),
    .i_dn_sig(dn_sig),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .o_err_rd(err_rd),
    .o_err_wr(err_wr),
    .o_evt_rekey(evt_rekey),
    .o_idle(idle)
  );

  always #1 clk = !clk;

  int errors;
  longint cycle;

  // Knobs of the models around the engine
  int aes_ready_pct;
  int wr_ready_pct;
  int b_latency_min;
  int b_latency_max;
  int b_error_pct;
  int foreign_pct;

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // Node tag mask that the AES model gives for one input, mixed from its fields
  function automatic mac_t node_mask(level_t level, line_addr_t where, logic [NONCE_W-1:0] nonce);
    logic [63:0] value;
    value = {29'd0, where, level} ^ 64'h9E37_79B9_7F4A_7C15 ^ 64'(nonce);
    value = (value ^ (value >> 31)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 29)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 32);
  endfunction

  // Tree shape by division, from the Tree shape section of the specification
  longint unsigned model_nodes[8];
  longint unsigned model_line_base[8];
  int model_levels;
  longint unsigned model_total;

  // Address of each node, and what the engine did with it
  typedef struct {
    int level;
    longint unsigned index;
  } node_t;

  node_t node_at[longint unsigned];
  int requested[longint unsigned];
  int written[longint unsigned];

  // Node key for the request checks
  function automatic longint unsigned node_key(int level, longint unsigned index);
    return (longint'(level) << 40) | index;
  endfunction

  // Build the configuration and the node list for one page count
  task automatic set_shape(longint unsigned pages, longint unsigned ctr_line,
                           longint unsigned tree_line);
    model_nodes[0] = pages;
    for (int level = 1; level < 8; level++) begin
      model_nodes[level] = (model_nodes[level-1] + 7) / 8;
    end
    model_levels = 0;
    while (model_levels < 7 && model_nodes[model_levels] > 64) model_levels++;
    model_line_base[0] = ctr_line;
    model_line_base[1] = tree_line;
    for (int level = 2; level < 8; level++) begin
      model_line_base[level] = model_line_base[level-1] + model_nodes[level-1];
    end
    model_total = 0;
    for (int level = 0; level <= model_levels; level++) model_total += model_nodes[level];

    cfg = '0;
    cfg.data_pages = 25'(pages);
    cfg.ctr_base = 34'(ctr_line);
    cfg.tree_base = 34'(tree_line);
    cfg.tree_levels = 3'(model_levels);
    cfg.tag_base = 34'h3_0000_0000;
    cfg.data_base = 28'h123_4567;
    cfg.rekey_share = 3'd2;
    for (int level = 0; level < 8; level++) cfg.level_nodes[level] = 25'(model_nodes[level]);
    for (int level = 1; level < 8; level++) cfg.level_base[level] = 34'(model_line_base[level]);

    node_at.delete();
    requested.delete();
    written.delete();
    for (int level = 0; level <= model_levels; level++) begin
      for (longint unsigned index = 0; index < model_nodes[level]; index++) begin
        node_at[model_line_base[level]+index] = '{level: level, index: index};
      end
    end
  endtask

  // AES model: in order, AES_LAT cycles, with answers to other sources in free slots
  logic pipe_valid[AES_LAT];
  aes_rsp_t pipe_rsp[AES_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < AES_LAT; slot++) pipe_valid[slot] = 1'b0;
      aes_rsp_valid <= 1'b0;
    end else begin
      aes_rsp_valid <= pipe_valid[AES_LAT-1];
      aes_rsp <= pipe_rsp[AES_LAT-1];
      for (int slot = AES_LAT - 1; slot > 0; slot--) begin
        pipe_valid[slot] = pipe_valid[slot-1];
        pipe_rsp[slot]   = pipe_rsp[slot-1];
      end
      pipe_valid[0] = 1'b0;
      pipe_rsp[0]   = '0;
      if (aes_req_valid && aes_req_ready) begin
        longint unsigned key;
        key = node_key(int'(aes_req.level), longint'(aes_req.where));
        if (aes_req.kind != AES_NODE) fail("AES request is not a node mask");
        if (aes_req.nonce != '0) fail("INIT node mask under a non-zero parent counter");
        if (int'(aes_req.level) > model_levels
            || longint'(aes_req.where) >= model_nodes[aes_req.level])
          fail($sformatf(
               "AES request for level %0d node %0d outside the tree", aes_req.level, aes_req.where
               ));
        requested[key] = requested.exists(key) ? requested[key] + 1 : 1;
        pipe_valid[0] = 1'b1;
        pipe_rsp[0] = '{
            src: AES_SRC_REKEY,
            tag: aes_req.tag,
            keystream: {8{$urandom()}},
            mask: node_mask(aes_req.level, aes_req.where, aes_req.nonce)
        };
      end else if ($urandom_range(0, 99) < foreign_pct) begin
        pipe_valid[0] = 1'b1;
        pipe_rsp[0] = '{
            src: aes_src_e'($urandom_range(0, 1)),
            tag: 8'($urandom()),
            keystream: '0,
            mask: 64'($urandom())
        };
      end
      aes_req_ready <= $urandom_range(0, 99) < aes_ready_pct;
    end
  end

  // Write slave: checks every node write and answers it later with a B
  typedef struct {
    longint unsigned due;
    logic [REQ_TAG_W-1:0] tag;
    logic error;
    addr_t addr;
  } pending_b_t;

  pending_b_t pending_b[$];
  logic tag_out[256];
  addr_t error_addrs[$];
  int error_bs;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_b.delete();
      foreach (tag_out[tag]) tag_out[tag] = 1'b0;
      dn_b_valid  <= 1'b0;
      dn_wr_ready <= 1'b0;
    end else begin
      if (dn_wr_valid && dn_wr_ready) begin
        longint unsigned line;
        line = longint'(dn_wr.addr) >> 6;
        if (dn_wr.kind != DN_NODE) fail("INIT write is not a node write");
        if (dn_wr.addr[5:0] != '0) fail("INIT write address not aligned");
        if (dn_wr.data != '0) fail("INIT write with a non-zero body");
        if (tag_out[dn_wr.tag]) fail($sformatf("write tag %0d reused while in flight", dn_wr.tag));
        if (!node_at.exists(line)) begin
          fail($sformatf("INIT write to %h, which holds no node", dn_wr.addr));
        end else begin
          node_t node;
          node = node_at[line];
          written[line] = written.exists(line) ? written[line] + 1 : 1;
          if (written[line] > 1) fail($sformatf("node at %h written twice", dn_wr.addr));
          if (dn_wr.mask !== node_mask(3'(node.level), 34'(node.index), '0))
            fail($sformatf(
                 "node at %h (level %0d, index %0d) written with mask %h",
                 dn_wr.addr,
                 node.level,
                 node.index,
                 dn_wr.mask
                 ));
        end
        tag_out[dn_wr.tag] = 1'b1;
        pending_b.push_back('{due: cycle + $urandom_range(b_latency_min, b_latency_max),
                            tag: dn_wr.tag, error: $urandom_range(0, 99) < b_error_pct,
                            addr: dn_wr.addr});
      end

      // Answer one due B a cycle, in any order, or a B of another source
      dn_b_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (pending_b[index]) begin
          if (pending_b[index].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 0)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          dn_b_valid <= 1'b1;
          dn_b <= '{
              src: DN_SRC_REKEY,
              tag: pending_b[pick].tag,
              error: pending_b[pick].error,
              unsent: 1'b0
          };
          tag_out[pending_b[pick].tag] = 1'b0;
          if (pending_b[pick].error) begin
            error_addrs.push_back(pending_b[pick].addr);
            error_bs++;
          end
          pending_b.delete(pick);
        end else if ($urandom_range(0, 99) < foreign_pct) begin
          dn_b_valid <= 1'b1;
          dn_b <= '{
              src: dn_src_e'($urandom_range(0, 2)),
              tag: 8'($urandom()),
              error: 1'b1,
              unsent: 1'b0
          };
        end
      end
      dn_wr_ready <= $urandom_range(0, 99) < wr_ready_pct;
    end
  end

  // Read data and data tags of other sources, which the slots must ignore
  always @(posedge clk) begin
    if (!rst_n) begin
      dn_rsp_valid <= 1'b0;
      dn_rsp <= '0;
      dn_sig_valid <= 1'b0;
      dn_sig <= '0;
    end else begin
      dn_rsp_valid <= $urandom_range(0, 99) < foreign_pct;
      dn_rsp <= '{
          src: dn_src_e'($urandom_range(0, 2)),
          tag: 8'($urandom()),
          data: {16{$urandom()}},
          hash: '0,
          error: 1'($urandom())
      };
      dn_sig_valid <= $urandom_range(0, 99) < foreign_pct;
      dn_sig <= '{
          src: dn_src_e'($urandom_range(0, 2)),
          tag: 8'($urandom()),
          mac: {$urandom(), $urandom()}
      };
    end
  end

  // Write error reports: one for each error B, with its address
  int reports;

  always @(posedge clk) begin
    if (rst_n && err_wr.valid) begin
      int found;
      found = -1;
      reports++;
      if (err_wr.kind != ERR_WRITE) fail("INIT error report is not a write error");
      foreach (error_addrs[index]) if (error_addrs[index] == err_wr.addr) found = index;
      if (found < 0)
        fail($sformatf("write error report for %h, which got no error B", err_wr.addr));
      else error_addrs.delete(found);
    end
    if (rst_n && err_rd.valid) fail("read error report from the engine");
  end

  // Without page requests the re-encryption ports stay idle; the pages are tested in tb_reenc
  always @(posedge clk) begin
    if (rst_n) begin
      if (leaf_req_valid || tag_req_valid || dn_rd_valid) fail("idle port driven");
      if (rekey_lock != '0) fail("page locked");
      if (evt_rekey) fail("re-encryption counted");
      if (rekey_done_valid) fail("re-encryption answered without a request");
    end
  end

  assign rekey_req_valid = 1'b0;
  assign rekey_req = '0;

  // Run one INIT and check it against the node list
  task automatic run_init(string name, longint unsigned pages, logic check_time = 1'b0);
    longint unsigned start_cycle;
    int clears;
    int reports_before;
    int error_bs_before;
    logic failed;
    set_shape(pages, 64'h1_0000_0000 + longint'($urandom_range(0, 1000)),
              64'h2_0000_0000 + longint'($urandom_range(0, 1000)));
    reports_before  = reports;
    error_bs_before = error_bs;
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    start_cycle = cycle;
    clears = int'(init_clear);
    if (!init_busy) fail($sformatf("%s: INIT not busy after its start", name));
    while (!init_done) begin
      if (idle) fail($sformatf("%s: idle during INIT", name));
      @(negedge clk);
      clears += int'(init_clear);
    end
    failed = init_error;
    @(negedge clk);
    if (init_done) fail($sformatf("%s: done held for more than a cycle", name));
    if (init_busy) fail($sformatf("%s: still busy after done", name));
    if (clears != 1) fail($sformatf("%s: %0d clear pulses", name, clears));
    if (pending_b.size() != 0)
      fail($sformatf("%s: done with %0d writes unanswered", name, pending_b.size()));
    foreach (node_at[line]) begin
      if (!written.exists(line)) begin
        fail($sformatf(
             "%s: node at line %h (level %0d) not written", name, line, node_at[line].level));
        break;
      end
    end
    if (written.size() != model_total || requested.size() != model_total)
      fail($sformatf(
           "%s: %0d nodes written and %0d masks requested of %0d",
           name,
           written.size(),
           requested.size(),
           model_total
           ));
    foreach (requested[key]) begin
      if (requested[key] != 1)
        fail($sformatf("%s: mask of node %h requested %0d times", name, key, requested[key]));
    end
    if (failed !== (error_bs != error_bs_before))
      fail($sformatf(
           "%s: INIT error %0b after %0d error B", name, failed, error_bs - error_bs_before));
    repeat (3) @(negedge clk);
    if (reports - reports_before != error_bs - error_bs_before || error_addrs.size() != 0)
      fail($sformatf(
           "%s: %0d write error reports for %0d error B",
           name,
           reports - reports_before,
           error_bs - error_bs_before
           ));
    $display("%s: %0d pages, %0d levels, %0d nodes in %0d cycles%s", name, pages, model_levels,
             model_total, cycle - start_cycle, failed ? ", with an error" : "");
    if (check_time && real'(cycle - start_cycle) > 1.25 * real'(model_total) + 1000.0)
      fail($sformatf(
           "%s: INIT took %0d cycles, target %0.0f",
           name,
           cycle - start_cycle,
           1.25 * real'(model_total) + 1000.0
           ));
  endtask

  // Reset for one clock edge in the middle of an INIT. The reset changes just after clock edges,
  // as a reset flop drives it. The INIT ends with no done pulse, the engine is idle again, and a
  // new INIT writes the whole tree.
  task automatic short_reset_in_init(string name, longint unsigned pages);
    int wait_cycles;
    set_shape(pages, 64'h1_0000_0000, 64'h2_0000_0000);
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start  = 1'b0;
    wait_cycles = $urandom_range(20, 400);
    repeat (wait_cycles) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (init_done || init_busy) fail($sformatf("%s: INIT still running after the reset", name));
    end
    if (!idle) fail($sformatf("%s: not idle after the reset", name));
    run_init(name, pages);
  endtask

  // Run one FLUSH with the caches done in the given order and errors
  task automatic run_flush(string name, int ctr_delay, int tag_delay, logic ctr_fails,
                           logic tag_fails);
    int   ctr_starts;
    int   tag_starts;
    int   dones;
    logic failed;
    ctr_starts = 0;
    tag_starts = 0;
    dones = 0;
    failed = 1'b0;
    @(negedge clk);
    flush_start = 1'b1;
    @(negedge clk);
    flush_start = 1'b0;
    fork
      begin
        for (int step = 0; step < ctr_delay + tag_delay + 20; step++) begin
          ctr_starts += int'(ctr_flush_start);
          tag_starts += int'(tag_flush_start);
          if (flush_done) begin
            dones++;
            failed = flush_error;
          end
          @(negedge clk);
        end
      end
      begin
        while (!ctr_flush_start) @(negedge clk);
        repeat (ctr_delay) @(negedge clk);
        ctr_flush_done  = 1'b1;
        ctr_flush_error = ctr_fails;
        @(negedge clk);
        ctr_flush_done  = 1'b0;
        ctr_flush_error = 1'b0;
      end
      begin
        while (!tag_flush_start) @(negedge clk);
        repeat (tag_delay) @(negedge clk);
        if (!flush_busy) fail($sformatf("%s: FLUSH not busy before both caches are done", name));
        tag_flush_done  = 1'b1;
        tag_flush_error = tag_fails;
        @(negedge clk);
        tag_flush_done  = 1'b0;
        tag_flush_error = 1'b0;
      end
    join
    if (ctr_starts != 1 || tag_starts != 1)
      fail($sformatf("%s: %0d and %0d cache flush starts", name, ctr_starts, tag_starts));
    if (dones != 1) fail($sformatf("%s: %0d done pulses", name, dones));
    if (failed !== (ctr_fails || tag_fails)) fail($sformatf("%s: FLUSH error %0b", name, failed));
    if (flush_busy || !idle) fail($sformatf("%s: busy after done", name));
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    init_start = 1'b0;
    flush_start = 1'b0;
    ctr_flush_done = 1'b0;
    ctr_flush_error = 1'b0;
    tag_flush_done = 1'b0;
    tag_flush_error = 1'b0;
    leaf_rsp_valid = 1'b0;
    leaf_rsp = '0;
    tag_rsp_valid = 1'b0;
    tag_rsp = '0;
    aes_req_ready = 1'b0;
    error_bs = 0;
    reports = 0;
    set_shape(1, 0, 64);
    aes_ready_pct = 70;
    wr_ready_pct  = 70;
    b_latency_min = 1;
    b_latency_max = 60;
    b_error_pct   = 0;
    foreign_pct   = 20;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (!idle) fail("not idle after reset");

    $display("INIT over tree shapes, random stalls");
    run_init("no pages", 0);
    run_init("one page", 1);
    run_init("64 pages", 64);
    run_init("65 pages", 65);
    run_init("100 pages", 100);
    run_init("512 pages", 512);
    run_init("513 pages", 513);
    run_init("4097 pages", 4097);
    for (int trial = 0; trial < 6; trial++) begin
      run_init($sformatf("random %0d", trial), $urandom_range(1, 20000));
    end

    $display("INIT with write errors");
    b_error_pct = 3;
    run_init("errors, 700 pages", 700);
    run_init("errors, 4100 pages", 4100);
    b_error_pct = 100;
    run_init("every write fails, 70 pages", 70);
    b_error_pct = 0;
    run_init("clean after errors", 300);

    $display("INIT time with the DRAM taking one write per cycle");
    aes_ready_pct = 100;
    wr_ready_pct  = 100;
    b_latency_min = 80;
    b_latency_max = 80;
    foreign_pct   = 0;
    run_init("time, 40000 pages", 40000, 1'b1);
    run_init("time, 262145 pages", 262145, 1'b1);
    b_latency_min = 20;
    b_latency_max = 200;
    foreign_pct   = 30;
    run_init("time, B latency 20 to 200", 30000, 1'b1);

    $display("INIT cut by resets of one edge, with the AES engine and DRAM often not ready");
    aes_ready_pct = 50;
    wr_ready_pct  = 50;
    b_latency_min = 1;
    b_latency_max = 60;
    for (int trial = 0; trial < 6; trial++) begin
      short_reset_in_init($sformatf("reset of one edge %0d", trial), $urandom_range(2000, 20000));
    end
    aes_ready_pct = 70;
    wr_ready_pct  = 70;

    $display("FLUSH");
    run_flush("counter cache first", 5, 30, 1'b0, 1'b0);
    run_flush("tag cache first", 40, 0, 1'b0, 1'b0);
    run_flush("both in one cycle", 10, 10, 1'b0, 1'b0);
    run_flush("counter cache fails", 3, 9, 1'b1, 1'b0);
    run_flush("tag cache fails", 12, 2, 1'b0, 1'b1);
    run_flush("both fail", 7, 0, 1'b1, 1'b1);
    run_flush("clean after errors", 1, 1, 1'b0, 1'b0);

    repeat (10) @(negedge clk);
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
