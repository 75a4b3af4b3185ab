// Migration engine testbench

module tb_mig;
  import imc_pkg::*;

  localparam int unsigned PAGES = 16;
  localparam int unsigned UNPACK_PAGES = 12;
  localparam int unsigned DONE_PAGE = 13;
  localparam addr_t META_BASE = 40'h20_0000_0000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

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
  logic lock_req_valid;
  logic lock_req_slot;
  page_t lock_req_page;
  logic lock_req_ready;
  logic lock_gnt_valid;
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
    .i_evict_valid(1'b0),
    .i_evict_page('0),
    .i_evict_header('0),
    .i_evict_access('0),
    .i_hot_valid(1'b0),
    .i_hot_page('0),
    .o_lock_req_valid(lock_req_valid),
    .o_lock_req_slot(lock_req_slot),
    .o_lock_req_page(lock_req_page),
    .i_lock_req_ready(lock_req_ready),
    .i_lock_gnt_valid(lock_gnt_valid),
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
    .i_comp_ready(1'b1),
    .i_comp_rsp_valid(1'b0),
    .i_comp_rsp('0),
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
    .o_repack(repack_pulse)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Reference pages: entries, line data and the failures to inject
  entry_t meta[PAGES];
  data_t golden[PAGES][PAGE_LINES];
  int slot_owner[logic [ADDR_W+1:0]];
  bit fail_read[logic [ADDR_W+1:0]];
  bit fail_write[addr_t];
  bit expect_poison[PAGES][PAGE_LINES];
  data_t dram[addr_t];
  bit locked[PAGES];
  bit freed[chunk_t];
  bit old_chunk[chunk_t];
  bit init_written[addr_t];
  int errors;
  int read_errors;
  int write_errors;
  int reports_read;
  int reports_write;
  int unpacks;
  bit taken[chunk_t];
  bit in_use[chunk_t];
  entry_t done_entry;
  int cycle;

  // Paths taken, for the summary
  int both_slots;
  int both_ports;
  int merges;
  always @(posedge clk) begin
    if (u_dut.slot_active == 2'b11) both_slots++;
    if (r_valid == 2'b11) both_ports++;
    if (u_dut.in_accept && u_dut.in_merge) merges++;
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

  // Build a packed page with the bump rule
  task automatic make_page(int page);
    int granule;
    entry_t entry;
    entry   = '0;
    granule = 0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      int pick;
      logic [3:0] code;
      int size;
      pick = $urandom_range(9);
      code = (pick < 2) ? CODE_ZERO : (pick < 3) ? CODE_REPEAT : (pick < 5) ? CODE_B8D1
             : (pick < 9) ? CODE_RAW : CODE_POISON;
      if (line == 5) code = CODE_POISON;
      size = code_granules(code);
      if (size != 0 && (granule % 4) + size > 4) granule = (granule + 3) / 4 * 4;
      entry.field[line].code = code;
      entry.field[line].offset = (size == 0) ? '0 : OFFSET_W'(granule);
      golden[page][line] = '0;
      expect_poison[page][line] = (code == CODE_POISON);
      if (size != 0) begin
        addr_t addr;
        logic [ADDR_W+1:0] key;
        for (int word = 0; word < DATA_W / 32; word++) golden[page][line][32*word+:32] = $urandom;
        addr = addr_t'({chunk_t'(100 + 8 * page + granule / 32), 3'(granule / 4 % 8), 6'b0});
        key = {addr, 2'(granule % 4)};
        slot_owner[key] = page * PAGE_LINES + line;
        if (page % 3 == 1 && page < UNPACK_PAGES && $urandom_range(15) == 0) begin
          fail_read[key] = 1'b1;
          expect_poison[page][line] = 1'b1;
          read_errors++;
        end
        granule += size;
      end
    end
    entry.header.chunks = COUNT_W'((granule + 31) / 32);
    entry.header.bump   = BUMP_W'(granule);
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      entry.ptr[index] = (index < entry.header.chunks) ? chunk_t'(100 + 8 * page + index) : '0;
      if (index < entry.header.chunks) old_chunk[entry.ptr[index]] = 1'b1;
    end
    meta[page] = entry;
  endtask

  // Allocator model
  chunk_t next_chunk;
  always @(posedge clk) begin
    claim_gnt  <= 1'b0;
    take_valid <= ($urandom_range(3) != 0);
    free_ready <= ($urandom_range(3) != 0);
    if (!rst_n) begin
      next_chunk <= chunk_t'(5000);
    end else begin
      if (claim_valid && !claim_gnt && $urandom_range(3) == 0) claim_gnt <= 1'b1;
      if (claim_valid && (claim_count != PAGE_CHUNKS || claim_present != 0)) begin
        fail($sformatf("claim of %0d with %0d present", claim_count, claim_present));
      end
      if (take && take_valid) begin
        taken[next_chunk] = 1'b1;
        next_chunk <= next_chunk + 1'b1;
      end
      if (release_valid) fail("release without a partial operation");
      if (free_valid && free_ready) begin
        if (freed.exists(free_chunk)) fail($sformatf("chunk %0d freed twice", free_chunk));
        if (!old_chunk.exists(free_chunk) && free_chunk < 5000) begin
          fail($sformatf("chunk %0d freed but never owned", free_chunk));
        end
        freed[free_chunk] = 1'b1;
      end
    end
  end
  assign take_chunk = next_chunk;

  // Metadata cache model: locks and the entry table
  int gnt_delay;
  page_t gnt_page;
  logic gnt_slot;
  always @(posedge clk) begin
    lock_req_ready <= ($urandom_range(2) != 0);
    unlock_ready   <= ($urandom_range(2) != 0);
    lock_gnt_valid <= 1'b0;
    if (!rst_n) begin
      gnt_delay <= -1;
    end else begin
      if (lock_req_valid && lock_req_ready) begin
        if (gnt_delay >= 0) fail("second lock request while a grant is pending");
        if (locked[lock_req_page]) fail($sformatf("page %0d locked twice", lock_req_page));
        locked[lock_req_page] = 1'b1;
        gnt_delay <= $urandom_range(6, 1);
        gnt_page  <= lock_req_page;
        gnt_slot  <= lock_req_slot;
      end else if (gnt_delay > 0) begin
        gnt_delay <= gnt_delay - 1;
      end else if (gnt_delay == 0) begin
        gnt_delay <= -1;
        lock_gnt_valid <= 1'b1;
        lock_gnt_slot <= gnt_slot;
        lock_gnt_entry <= meta[gnt_page];
      end
      if (unlock_valid && unlock_ready) begin
        if (!locked[unlock_page])
          fail($sformatf("unlock of page %0d that is not locked", unlock_page));
        locked[unlock_page] = 1'b0;
        if (unlock_write) meta[unlock_page] = unlock_entry;
        if (unlock_write) unpacks++;
      end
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
  bit read_busy[id_t];

  always @(posedge clk) begin
    ar_ready <= ($urandom_range(4) != 0);
    w_ready  <= ($urandom_range(4) != 0);
    r_valid  <= '0;
    b_valid  <= 1'b0;
    if (!rst_n) begin
      expand_valid <= '0;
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
          rsp.data = golden[owner/PAGE_LINES][owner%PAGE_LINES];
          rsp.error = fail_read.exists(key);
          rsp.port = (ar.ctx.code == CODE_RAW || rsp.error) ? 0 : 1;
          if (ar.ctx.code != meta[owner/PAGE_LINES].field[owner%PAGE_LINES].code) begin
            fail("read context carries the wrong code");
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
        if (w.id[7:1] != 7'b1101000 || w.strb != '1)
          fail("migration write with wrong ID or strobes");
        if (w.addr >= META_BASE) begin
          if (w.data != '0) fail("INIT wrote data that is not zero");
          init_written[w.addr] = 1'b1;
        end
        dram[w.addr] = w.data;
        rsp.due = cycle + $urandom_range(30, 3);
        rsp.id = w.id;
        rsp.error = fail_write.exists(w.addr);
        writes.push_back(rsp);
      end
      // Responses leave in order per ID, and here in issue order
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        b_valid <= 1'b1;
        b.id <= writes[0].id;
        b.resp <= writes[0].error ? RESP_SLVERR : RESP_OKAY;
        void'(writes.pop_front());
      end
      if (err.valid) begin
        if (err.kind == ERR_MIG_READ) reports_read++;
        else if (err.kind == ERR_MIG_WRITE) reports_write++;
        else fail($sformatf("error kind %0d", err.kind));
      end
    end
  end

  // Invalidate handshake for INIT
  always @(posedge clk) inval_done <= inval_req && !inval_done && ($urandom_range(3) == 0);

  // Fail the write of one new line of some pages, by address
  always @(posedge clk) begin
    if (rst_n && take && take_valid && next_chunk % 5 == 2 && $urandom_range(1) == 0) begin
      fail_write[addr_t'({next_chunk, 3'd3, 6'b0})] = 1'b1;
    end
  end

  // Refusals seen at each clock
  int init_errors;
  int walk_errors;
  int commit_errors;
  int page_op_errors;
  always @(posedge clk) begin
    if (init_error) init_errors++;
    if (walk_error) walk_errors++;
    if (commit_error) commit_errors++;
    if (page_op_error) page_op_errors++;
  end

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

  // Check one unpacked page against the reference
  task automatic check_page(int page);
    entry_t entry;
    entry = meta[page];
    if (entry.header.state != PAGE_UNPACKED || entry.header.chunks != PAGE_CHUNKS
        || entry.header.bump != PAGE_GRANULES || entry.header.dead != 0 || entry.header.base_valid) begin
      fail($sformatf("page %0d header %h", page, entry.header));
    end
    for (int line = 0; line < PAGE_LINES; line++) begin
      addr_t addr;
      bit poison;
      addr   = addr_t'({entry.ptr[line/8], 3'(line % 8), 6'b0});
      poison = expect_poison[page][line] || fail_write.exists(addr);
      if (entry.field[line].offset != OFFSET_W'(4 * line)
          || entry.field[line].code != (poison ? CODE_POISON : CODE_RAW)) begin
        fail($sformatf("page %0d line %0d field %h", page, line, entry.field[line]));
      end else if (!poison && (!dram.exists(addr) || dram[addr] != golden[page][line])) begin
        fail($sformatf("page %0d line %0d data differs", page, line));
      end
      if (fail_write.exists(addr) && !expect_poison[page][line]) write_errors++;
    end
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      if (!taken.exists(entry.ptr[index]) || in_use.exists(entry.ptr[index])) begin
        fail($sformatf("page %0d chunk %0d was not taken or is used twice", page, entry.ptr[index]
             ));
      end
      in_use[entry.ptr[index]] = 1'b1;
    end
  endtask

  initial begin
    int earlier;
    rst_n = 0;
    cfg = '0;
    cfg.meta_base = META_BASE;
    cfg.page_count = 32'(PAGES);
    cmd_args = '0;
    regions = '0;
    init_start = 0;
    walk_start = 0;
    commit_start = 0;
    page_op_start = 0;
    unpack_valid = 0;
    unpack_page = '0;
    for (int page = 0; page < PAGES; page++) make_page(page);
    meta[DONE_PAGE].header.state = PAGE_UNPACKED;
    done_entry = meta[DONE_PAGE];
    repeat (5) @(negedge clk);
    rst_n = 1;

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

    $display("[%0d] refused commands", cycle);
    cfg.enable = 1'b1;
    earlier = walk_errors;
    pulse(walk_start);
    check_refusal(walk_errors, earlier, 1, "WALK");
    earlier = commit_errors;
    pulse(commit_start);
    check_refusal(commit_errors, earlier, 1, "REGION_COMMIT");
    page_op(3, OP_PACK, 1);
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
        page_op(UNPACK_PAGES - 1, OP_UNPACK, 0);
        while (!page_op_done) @(negedge clk);
        $display("[%0d] PAGE_OP done", cycle);
        page_op(4, OP_UNPACK, 0);
        while (!page_op_done) @(negedge clk);
        request_unpack(DONE_PAGE);
      end
    join
    repeat (20) @(negedge clk);
    while (u_dut.slot_active != '0 || !u_dut.queue_empty) @(negedge clk);
    repeat (50) @(negedge clk);

    $display("[%0d] checks", cycle);
    for (int page = 0; page < UNPACK_PAGES; page++) check_page(page);
    if (meta[DONE_PAGE] != done_entry) fail("page already unpacked was rewritten");

    // Every new chunk ends in a page or back in the free path, never both
    foreach (taken[chunk]) begin
      if (in_use.exists(chunk) == freed.exists(chunk)) begin
        fail($sformatf(
             "new chunk %0d used %0d, freed %0d", chunk, in_use.exists(chunk), freed.exists(chunk)
             ));
      end
    end
    foreach (old_chunk[chunk]) begin
      if (chunk < 100 + 8 * UNPACK_PAGES && !freed.exists(chunk))
        fail($sformatf("old chunk %0d not freed", chunk));
    end
    if (unpacks != UNPACK_PAGES)
      fail($sformatf("%0d unpacks for %0d pages", unpacks, UNPACK_PAGES));
    if (reports_read != read_errors || reports_write != write_errors) begin
      fail($sformatf(
           "error reports %0d read and %0d write, expected %0d and %0d",
           reports_read,
           reports_write,
           read_errors,
           write_errors
           ));
    end
    $display("read errors %0d, write errors %0d, unpacks %0d", read_errors, write_errors, unpacks);
    $display("cycles with both slots busy %0d, with both ports valid %0d, merged requests %0d",
             both_slots, both_ports, merges);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
