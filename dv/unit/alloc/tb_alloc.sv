// Chunk allocator testbench

module tb_alloc;
  import imc_pkg::*;

  localparam addr_t RING_BASE = 40'h10_0000_0000;
  localparam int unsigned RING_ENTRIES = 256;
  localparam int unsigned LINE_ENTRIES = 16;
  localparam int unsigned RESERVE = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SETTLE_CYCLES = 200;
  localparam int unsigned KEPT_SPANS = 5;

  logic clk;
  logic rst_n;
  int reserve_level = RESERVE;

  logic fg_avail;
  chunk_t fg_chunk;
  logic fg_take;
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
  logic pool_add_start;
  chunk_t pool_base;
  logic [31:0] pool_count;
  logic pool_add_busy;
  logic pool_add_done;
  logic pool_add_error;
  logic flush_req;
  logic flush_done;
  logic [3:0] epoch_gen;
  logic ar_valid;
  dn_ar_t ar;
  logic ar_ready;
  logic r_valid;
  dn_r_t r;
  logic w_valid;
  dn_w_t w;
  logic w_ready;
  logic b_valid;
  dn_b_t b;
  logic [31:0] free_count;
  logic [31:0] pool_total;
  logic [31:0] ring_head;
  logic [31:0] ring_tail;
  logic pool_low;
  logic refill;
  err_report_t [ALLOC_ERR_REPORTS-1:0] err;

  imc_alloc u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_ring_base(RING_BASE),
    .i_ring_entries(32'(RING_ENTRIES)),
    .i_reserve(32'(reserve_level)),
    .o_fg_avail(fg_avail),
    .o_fg_chunk(fg_chunk),
    .i_fg_take(fg_take),
    .i_claim_valid(claim_valid),
    .i_claim_count(claim_count),
    .i_claim_present(claim_present),
    .i_claim_full(claim_full),
    .o_claim_gnt(claim_gnt),
    .i_take(take),
    .o_take_valid(take_valid),
    .o_take_chunk(take_chunk),
    .i_release_valid(release_valid),
    .i_release_count(release_count),
    .i_free_valid(free_valid),
    .i_free_chunk(free_chunk),
    .o_free_ready(free_ready),
    .i_pool_add_start(pool_add_start),
    .i_pool_base(pool_base),
    .i_pool_count(pool_count),
    .o_pool_add_busy(pool_add_busy),
    .o_pool_add_done(pool_add_done),
    .o_pool_add_error(pool_add_error),
    .i_flush_req(flush_req),
    .o_flush_done(flush_done),
    .i_epoch_gen(epoch_gen),
    .o_ar_valid(ar_valid),
    .o_ar(ar),
    .i_ar_ready(ar_ready),
    .i_r_valid(r_valid),
    .i_r(r),
    .o_w_valid(w_valid),
    .o_w(w),
    .i_w_ready(w_ready),
    .i_b_valid(b_valid),
    .i_b(b),
    .o_free_count(free_count),
    .o_pool_count(pool_total),
    .o_ring_head(ring_head),
    .o_ring_tail(ring_tail),
    .o_pool_low(pool_low),
    .o_refill(refill),
    .o_err(err)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1 clk = !clk;

  // DRAM model of the ring
  logic [DATA_W-1:0] dram[logic [ADDR_W-7:0]];
  int read_delay;
  addr_t read_addr;
  int write_delay[$];
  addr_t write_addr[$];
  bit write_fail[$];
  chunk_t write_chunks[$][$];
  bit fail_next_read;
  bit random_ring_errors;
  bit fail_next_write;
  bit [31:0] fail_write_pattern;
  addr_t expected_read_err[$];
  addr_t expected_write_err[$];
  bit traffic_on;
  bit backpressure;
  bit hold_reads;
  int write_delay_min = 3;
  int write_delay_max = 30;
  bit hold_writes;
  bit hold_write_ready;

  always @(posedge clk) begin
    ar_ready <= !hold_reads && (!backpressure || ($urandom_range(3) != 0));
    w_ready  <= !hold_write_ready && (!backpressure || ($urandom_range(3) != 0));
    r_valid  <= 1'b0;
    b_valid  <= 1'b0;
    if (!rst_n) begin
      read_delay <= -1;
      write_delay.delete();
      write_addr.delete();
      write_fail.delete();
      write_chunks.delete();
    end else begin
      if (ar_valid && ar_ready) begin
        if (ar.id != DNID_RING) $error("ring read with ID %h", ar.id);
        if (ar.addr[5:0] != 0) $error("ring read not line aligned: %h", ar.addr);
        read_addr  <= ar.addr;
        read_delay <= $urandom_range(40, 4);
      end else if (read_delay > 0) begin
        read_delay <= read_delay - 1;
      end else if (read_delay == 0) begin
        read_delay <= -1;
        r_valid <= 1'b1;
        r <= '0;
        r.id <= DNID_RING;
        r.last <= 1'b1;
        r.data <= dram.exists(read_addr[ADDR_W-1:6]) ? dram[read_addr[ADDR_W-1:6]] : '0;
        if (fail_next_read || (random_ring_errors && $urandom_range(3) == 0)) begin
          r.resp <= RESP_SLVERR;
          expected_read_err.push_back(read_addr);
          fail_next_read = 0;
        end
      end
      if (w_valid && w_ready) begin
        logic [DATA_W-1:0] line;
        bit fail;
        chunk_t chunks[$];
        if (w.id != DNID_RING) $error("ring write with ID %h", w.id);
        chunks.delete();
        fail = fail_next_write || fail_write_pattern[0] ||
            (random_ring_errors && $urandom_range(3) == 0);
        fail_next_write = 0;
        fail_write_pattern = fail_write_pattern >> 1;

        // A failed write leaves garbage, so a read-back hands out chunks outside the pool
        line = dram.exists(w.addr[ADDR_W-1:6]) ? dram[w.addr[ADDR_W-1:6]] : '0;
        for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
          if (w.strb[byte_index]) begin
            line[8*byte_index+:8] = fail ? 8'($urandom) : w.data[8*byte_index+:8];
          end
        end
        dram[w.addr[ADDR_W-1:6]] = line;
        for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
          if (w.strb[4*entry]) chunks.push_back(chunk_t'(w.data[32*entry+:32]));
        end
        if (fail) note_failed_write(w.addr, w.strb, chunks);
        write_delay.push_back($urandom_range(write_delay_max, write_delay_min));
        write_addr.push_back(w.addr);
        write_fail.push_back(fail);
        write_chunks.push_back(chunks);
      end
      foreach (write_delay[index]) write_delay[index]--;
      if (!hold_writes && write_delay.size() != 0 && write_delay[0] <= 0) begin
        void'(write_delay.pop_front());
        b_valid <= 1'b1;
        b <= '{id: DNID_RING, resp: write_fail[0] ? RESP_SLVERR : RESP_OKAY};
        if (write_fail[0]) begin
          expected_write_err.push_back(write_addr[0]);
          for (int index = 0; index < write_chunks[0].size(); index++) begin
            lose_chunk(write_chunks[0][index]);
          end
        end
        void'(write_addr.pop_front());
        void'(write_fail.pop_front());
        void'(write_chunks.pop_front());
      end
    end
  end

  // Read epochs close at random intervals
  int epoch_total;
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_gen   <= '0;
      epoch_total <= 0;
    end else if ($urandom_range(15) == 0) begin
      epoch_gen   <= epoch_gen + 1'b1;
      epoch_total <= epoch_total + 1;
    end
  end

  // Reference model of the pool, less the chunks lost to ring errors
  bit pool[chunk_t];
  bit lost[chunk_t];
  int span_start[$];
  int span_end[$];
  bit allocated[chunk_t];
  chunk_t held[$];
  int freed_epoch[chunk_t];
  int claimed;
  int want_take;
  int handed;
  int errors;

  // Nothing completes or asks in reset and in the first cycle after it
  bit started;
  bit reset_edge;
  always @(posedge clk) begin
    if (started && reset_edge && (pool_add_done || pool_add_error || flush_done || ar_valid
                                  || w_valid || fg_avail || take_valid || claim_gnt || err[0].valid || err[1].valid))
    begin
      $error("allocator output active in reset or in the first cycle after it");
      errors++;
    end
    reset_edge <= !rst_n;
    started <= 1'b1;
  end

  // Watchdog
  int cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("free %0d claimed %0d want %0d held %0d flush %0d", free_count, claimed, want_take,
               held.size(), u_dut.flush_state_r);
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // Read the chunk at a ring position from the DRAM model
  function automatic chunk_t ring_entry(int position);
    addr_t addr;
    int line_index;
    line_index = position / int'(LINE_ENTRIES);
    addr = RING_BASE + 64 * addr_t'(line_index);
    if (!dram.exists(addr[ADDR_W-1:6])) return '1;
    return chunk_t'(dram[addr[ADDR_W-1:6]][32*(position%LINE_ENTRIES)+:32]);
  endfunction

  function automatic void lose_chunk(chunk_t chunk);
    if (pool.exists(chunk)) begin
      pool.delete(chunk);
      lost[chunk] = 1'b1;
    end
  endfunction

  // Keep the ring spans of failed writes that the head has not passed. Past the
  // kept number, a new span joins the newest and the entries between are lost.
  // Under random ring errors the head moves at will, so no span is kept.
  function automatic void note_failed_write(addr_t addr, logic [STRB_W-1:0] strb,
                                            chunk_t chunks[$]);
    int first;
    int last;
    first = -1;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      if (strb[4*entry]) begin
        if (first < 0) first = entry;
        last = entry;
      end
    end
    first += int'((addr - RING_BASE) / 4);
    last += int'((addr - RING_BASE) / 4);
    if (random_ring_errors) return;
    if (span_start.size() < KEPT_SPANS) begin
      span_start.push_back(first);
      span_end.push_back((last + 1) % RING_ENTRIES);
    end else begin
      for (
          int position = span_end[$]; position != first; position = (position + 1) % RING_ENTRIES
      ) begin
        lose_chunk(ring_entry(position));
      end
      span_end[$] = (last + 1) % RING_ENTRIES;
    end
  endfunction

  task automatic check_hand_out(chunk_t chunk, string who);
    if (!pool.exists(chunk)) begin
      $error("%s got chunk %0d that is not in the pool", who, chunk);
      errors++;
    end
    if (allocated.exists(chunk)) begin
      $error("%s got chunk %0d that is already allocated", who, chunk);
      errors++;
    end
    if (freed_epoch.exists(chunk) && epoch_total - freed_epoch[chunk] < 2) begin
      $error("%s got chunk %0d before its grace period ended", who, chunk);
      errors++;
    end
    freed_epoch.delete(chunk);
    allocated[chunk] = 1'b1;
    held.push_back(chunk);
    handed++;
  endtask

  // Paths taken, for the summary
  int ring_reads;
  int ring_errors;
  int both_reports;
  int ring_writes;
  int gather_refills;
  int flush_reads;
  int full_line_waits;
  always @(posedge clk) begin
    if (ar_valid && ar_ready) ring_reads++;
    if (ar_valid && ar_ready && u_dut.flush_state_r != u_dut.FLUSH_IDLE) flush_reads++;
    if (w_valid && w_ready) ring_writes++;
    if (u_dut.gather_pop) gather_refills++;
    if (u_dut.gather_full && !u_dut.gather_write) full_line_waits++;
  end

  // FREE_CHUNKS shows the count of the cycle before, so a take or a grant is
  // checked against the count shown a cycle later
  bit fg_took;
  bit claim_took;
  int claim_need;
  int claim_size;

  // Traffic generator and checks at each clock
  always @(posedge clk) begin
    if (rst_n) begin
      if (fg_took && free_count <= reserve_level) begin
        $error("foreground took a chunk with %0d free", free_count);
        errors++;
      end
      if (claim_took && free_count < claim_need) begin
        $error("claim of %0d granted with %0d free, %0d needed", claim_size, free_count,
               claim_need);
        errors++;
      end
      fg_took = fg_take && fg_avail;
      claim_took = claim_valid && claim_gnt;
      if (fg_take && fg_avail) check_hand_out(fg_chunk, "foreground");
      if (take && take_valid) begin
        check_hand_out(take_chunk, "claim");
        claimed--;
        want_take--;
      end
      if (free_valid && free_ready) begin
        allocated.delete(free_chunk);
        freed_epoch[free_chunk] = epoch_total;
      end
      if (release_valid) claimed -= release_count;
      if (claim_valid && claim_gnt) begin
        // An optional claim leaves the reserve less the page's present chunks
        claim_need = claim_count;
        claim_size = claim_count;
        if (!claim_full && reserve_level + claim_count - claim_present > claim_need) begin
          claim_need = reserve_level + claim_count - claim_present;
        end
        claimed += claim_count;
        if (traffic_on) want_take += $urandom_range(claim_count);
      end
      // Every failed ring read and write is reported once, in its own element
      if (err[0].valid) begin
        if (expected_read_err.size() == 0 || err[0].kind != ERR_RING
            || err[0].addr != expected_read_err[0]) begin
          $error("unexpected ring read report kind %0d at %h", err[0].kind, err[0].addr);
          errors++;
        end else begin
          void'(expected_read_err.pop_front());
          ring_errors++;
        end
      end
      if (err[1].valid) begin
        if (expected_write_err.size() == 0 || err[1].kind != ERR_RING
            || err[1].addr != expected_write_err[0]) begin
          $error("unexpected ring write report kind %0d at %h", err[1].kind, err[1].addr);
          errors++;
        end else begin
          void'(expected_write_err.pop_front());
          ring_errors++;
        end
      end
      if (err[0].valid && err[1].valid) both_reports++;
    end else begin
      fg_took = 0;
      claim_took = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fg_take <= 1'b0;
      free_valid <= 1'b0;
      release_valid <= 1'b0;
      claim_valid <= 1'b0;
      take <= 1'b0;
      want_take <= 0;
    end else begin
      if (traffic_on) begin
        fg_take <= ($urandom_range(3) == 0);

        // Free a held chunk now and then
        if (!free_valid || free_ready) begin
          free_valid <= 1'b0;
          if (held.size() > 8 && $urandom_range(2) == 0) begin
            int pick;
            pick = $urandom_range(held.size() - 1);
            free_valid <= 1'b1;
            free_chunk <= held[pick];
            held.delete(pick);
          end
        end

        // Start a claim now and then
        if (claim_valid && claim_gnt) begin
          claim_valid <= 1'b0;
        end else if (!claim_valid && claimed == 0 && want_take == 0 && $urandom_range(
                20
            ) == 0) begin
          claim_valid <= 1'b1;
          claim_count <= COUNT_W'($urandom_range(8, 1));
          claim_present <= COUNT_W'($urandom_range(8));
          claim_full <= ($urandom_range(1) == 1);
        end
      end

      // Take part of every claim and release the rest
      take <= (want_take > 0) && !(take && take_valid && want_take == 1);
      release_valid <= 1'b0;
      if (claimed > 0 && want_take == 0 && !(take && take_valid) && !release_valid) begin
        release_valid <= 1'b1;
        release_count <= COUNT_W'(claimed);
      end
    end
  end

  task automatic pool_add(chunk_t base, int count, bit expect_error);
    @(negedge clk);
    pool_add_start = 1'b1;
    pool_base = base;
    pool_count = count;
    @(negedge clk);
    pool_add_start = 1'b0;
    if (expect_error) begin
      if (!pool_add_error) begin
        $error("POOL_ADD of %0d at %0d was not refused", count, base);
        errors++;
      end
      return;
    end
    if (pool_add_error) begin
      $error("POOL_ADD of %0d at %0d was refused", count, base);
      errors++;
      return;
    end
    for (int index = 0; index < count; index++) pool[base+chunk_t'(index)] = 1'b1;
    while (!pool_add_done) @(negedge clk);
    $display("[%0d] pool add of %0d chunks at %0d done", cycle, count, base);
  endtask

  // The ring holds FREE_CHUNKS entries from RING_HEAD and the tail follows them
  task automatic check_ring_image(string when);
    bit seen[chunk_t];
    int free_now;
    free_now = free_count;
    if (free_now != pool.size() || pool_total != pool.size() + lost.size()) begin
      $error("%s: free count %0d and pool count %0d, expected %0d free of %0d with %0d lost", when,
             free_now, pool_total, pool.size(), pool.size() + lost.size(), lost.size());
      errors++;
    end
    if (ring_tail != (ring_head + free_now) % RING_ENTRIES) begin
      $error("%s: ring tail %0d is not head %0d plus %0d free", when, ring_tail, ring_head,
             free_now);
      errors++;
    end
    for (int index = 0; index < free_now; index++) begin
      int position;
      chunk_t chunk;
      position = (ring_head + index) % RING_ENTRIES;
      chunk = ring_entry(position);
      if (!pool.exists(chunk) || seen.exists(chunk)) begin
        $error("%s: ring position %0d holds chunk %0d, unknown or repeated", when, position, chunk);
        errors++;
      end
      seen[chunk] = 1'b1;
    end
    $display("[%0d] ring image %s: head %0d tail %0d free %0d lost %0d", cycle, when, ring_head,
             ring_tail, free_now, lost.size());
  endtask

  // After random ring errors the lost set is not known, so check the ring is
  // whole and take its entries as the pool that is left
  task automatic adopt_ring_after_errors();
    bit seen[chunk_t];
    int free_now;
    free_now = free_count;
    if (ring_tail != (ring_head + free_now) % RING_ENTRIES) begin
      $error("after ring errors: ring tail %0d is not head %0d plus %0d free", ring_tail,
             ring_head, free_now);
      errors++;
    end
    for (int index = 0; index < free_now; index++) begin
      chunk_t chunk;
      chunk = ring_entry((ring_head + index) % RING_ENTRIES);
      if (!pool.exists(chunk) || seen.exists(chunk)) begin
        $error("after ring errors: ring holds chunk %0d, unknown or repeated", chunk);
        errors++;
      end
      seen[chunk] = 1'b1;
    end
    foreach (pool[chunk]) begin
      if (!seen.exists(chunk)) lost[chunk] = 1'b1;
    end
    foreach (lost[chunk]) pool.delete(chunk);
    if (pool_total != pool.size() + lost.size()) begin
      $error("after ring errors: pool count %0d, expected %0d", pool_total,
             pool.size() + lost.size());
      errors++;
    end
    $display("[%0d] %0d ring errors so far, %0d chunks free and %0d lost", cycle, ring_errors,
             free_now, lost.size());
  endtask

  task automatic flush();
    @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    flush_req = 1'b0;
    while (!flush_done) @(negedge clk);
  endtask

  // Return every held chunk and claim
  task automatic drain();
    traffic_on = 0;
    @(negedge clk);
    fg_take = 1'b0;
    free_valid = 1'b0;
    release_valid = 1'b0;
    repeat (4) @(negedge clk);
    while (want_take > 0 || claimed > 0 || claim_valid) begin
      if (claim_valid) claim_valid = 1'b0;
      @(negedge clk);
    end
    while (held.size() != 0) begin
      free_valid = 1'b1;
      free_chunk = held.pop_front();
      @(posedge clk);
      while (!free_ready) @(posedge clk);
      @(negedge clk);
    end
    free_valid = 1'b0;
    allocated.delete();
  endtask

  // FLUSH with nothing in use, then check the image at once and after the ring refill
  task automatic drain_and_flush();
    drain();
    flush();
    check_ring_image("at FLUSH done");
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_ring_image("after the ring refill");
  endtask

  task automatic reset_allocator();
    rst_n = 0;
    repeat (3) @(negedge clk);
    pool.delete();
    lost.delete();
    span_start.delete();
    span_end.delete();
    allocated.delete();
    freed_epoch.delete();
    held.delete();
    claimed = 0;
    rst_n   = 1;
    @(negedge clk);
  endtask

  // Reset for one clock edge, which changes just after clock edges as a reset flop drives it
  task automatic reset_allocator_one_edge();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    pool.delete();
    lost.delete();
    span_start.delete();
    span_end.delete();
    allocated.delete();
    freed_epoch.delete();
    held.delete();
    claimed = 0;
    @(negedge clk);
  endtask

  task automatic wait_ring_errors(int count);
    while (ring_errors < count) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Claim chunks for a page operation that takes them all
  task automatic claim_chunks(int count);
    @(negedge clk);
    want_take += count;
    claim_valid = 1'b1;
    claim_count = COUNT_W'(count);
    claim_present = '0;
    claim_full = 1'b1;
    @(posedge clk);
    while (!claim_gnt) @(posedge clk);
    @(negedge clk);
    claim_valid = 1'b0;
  endtask

  // A short free count reads zero, keeps pool low and grants nothing
  task automatic check_short(string when);
    if (free_count != 0 || !pool_low || fg_avail) begin
      $error("%s: free count %0d, pool low %0d, foreground offer %0d", when, free_count, pool_low,
             fg_avail);
      errors++;
    end
  endtask

  // With the free count held, every claim is granted exactly when the free
  // count covers its need
  task automatic check_claim_thresholds(int level);
    int wrong;
    int tried;
    wrong = 0;
    tried = 0;
    reserve_level = level;
    for (int offset = -8; offset <= 8; offset += 4) begin
      int free_target;
      free_target = level + offset;
      reset_allocator();
      if (free_target > 0) pool_add(chunk_t'(70000), free_target, 0);
      repeat (4) @(negedge clk);
      for (int full = 0; full < 2; full++) begin
        for (int count = 1; count <= 8; count++) begin
          for (int present = 0; present <= 8; present++) begin
            int need;
            bit granted;
            need = count;
            if (!full && level + count - present > need) need = level + count - present;
            claim_valid = 1'b1;
            claim_count = COUNT_W'(count);
            claim_present = COUNT_W'(present);
            claim_full = full[0];
            granted = 0;
            repeat (4) begin
              @(posedge clk);
              granted |= claim_gnt;
              #0;
              if (granted) break;
            end
            @(negedge clk);
            claim_valid = 1'b0;
            while (claimed != 0 || release_valid) @(negedge clk);
            tried++;
            if (granted != (free_target >= need)) begin
              $error("reserve %0d, %0d free: claim of %0d with %0d present (full %0d) granted %0d",
                     level, free_target, count, present, full, granted);
              wrong++;
            end
          end
        end
      end
    end
    errors += wrong;
    $display("[%0d] reserve %0d: %0d claims tried, %0d wrong", cycle, level, tried, wrong);
  endtask

  // Allocate every chunk above the reserve, then the reserve through a full claim
  task automatic allocate_all();
    int start_count;
    start_count = handed;
    while (free_count > RESERVE) begin
      @(negedge clk);
      fg_take = fg_avail;
    end
    @(negedge clk);
    fg_take = 1'b0;
    want_take = RESERVE;
    claim_valid = 1'b1;
    claim_count = COUNT_W'(RESERVE);
    claim_present = '0;
    claim_full = 1'b1;
    @(posedge clk);
    while (!claim_gnt) @(posedge clk);
    @(negedge clk);
    claim_valid = 1'b0;
    while (want_take > 0) @(negedge clk);
    if (handed - start_count != pool.size() || free_count != 0 || !pool_low) begin
      $error("allocated %0d of %0d chunks, free count %0d", handed - start_count, pool.size(),
             free_count);
      errors++;
    end
    $display("[%0d] allocated all %0d chunks", cycle, handed - start_count);

    // The head has passed every lost span now
    span_start.delete();
    span_end.delete();
  endtask

  initial begin
    rst_n = 0;
    traffic_on = 0;
    backpressure = 1;
    pool_add_start = 0;
    pool_base = '0;
    pool_count = '0;
    flush_req = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    $display("[%0d] POOL_ADD limits", cycle);
    pool_add(chunk_t'(1000), 0, 1);
    pool_add(chunk_t'(1000), RING_ENTRIES + 1, 1);
    pool_add(chunk_t'(1000), 64, 0);
    pool_add(chunk_t'(5000), RING_ENTRIES - 64 + 1, 1);
    pool_add(chunk_t'(5000), 32, 0);

    $display("[%0d] random traffic", cycle);
    traffic_on = 1;
    repeat (3000) @(negedge clk);
    drain_and_flush();

    $display("[%0d] traffic after FLUSH", cycle);
    traffic_on = 1;
    fork
      pool_add(chunk_t'(9000), 20, 0);
      repeat (3000) @(negedge clk);
    join
    drain_and_flush();

    $display("[%0d] allocate the whole pool", cycle);
    allocate_all();
    drain_and_flush();

    $display("[%0d] resets of one edge in mid-traffic", cycle);
    reset_allocator();
    for (int trial = 0; trial < 8; trial++) begin
      pool_add(chunk_t'(30000 + 1000 * trial), 200, 0);
      traffic_on = 1;
      repeat ($urandom_range(200, 800)) @(negedge clk);

      // Hold the ring reads and writes not ready for a while, so they wait at the reset edge
      hold_reads = 1;
      hold_write_ready = 1;
      repeat ($urandom_range(20, 200)) @(negedge clk);
      reset_allocator_one_edge();
      hold_reads = 0;
      hold_write_ready = 0;
    end
    pool_add(chunk_t'(40000), 200, 0);
    traffic_on = 1;
    repeat (2000) @(negedge clk);
    drain_and_flush();

    $display("[%0d] reset, then a pool that never reaches the ring", cycle);
    reset_allocator();
    pool_add(chunk_t'(20000), 40, 0);
    allocate_all();

    // The first ring read after this FLUSH fails, and the entries it covers are lost
    $display("[%0d] failed ring read", cycle);
    begin
      int head_before;
      int free_before;
      int covered;
      fail_next_read = 1;
      drain();
      flush();
      check_ring_image("at FLUSH done");
      head_before = ring_head;
      free_before = free_count;
      covered = LINE_ENTRIES - head_before % LINE_ENTRIES;
      if (covered > free_before) covered = free_before;
      for (int index = 0; index < covered; index++) begin
        lose_chunk(ring_entry((head_before + index) % RING_ENTRIES));
      end
      wait_ring_errors(1);
      repeat (SETTLE_CYCLES) @(negedge clk);
      check_ring_image("after a failed ring read");
    end
    allocate_all();
    drain_and_flush();

    // The first line that FLUSH writes fails, and its entries are never handed out
    $display("[%0d] failed ring write in FLUSH", cycle);
    reset_allocator();
    pool_add(chunk_t'(24000), 40, 0);
    fail_next_write = 1;
    flush();
    wait_ring_errors(2);
    if (lost.size() != LINE_ENTRIES) begin
      $error("%0d chunks lost to one failed ring write", lost.size());
      errors++;
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_ring_image("after a failed ring write");
    allocate_all();
    drain_and_flush();

    // Every other line of a full-ring addition fails while nothing is taken
    $display("[%0d] failed ring writes past the kept spans", cycle);
    reset_allocator();
    fail_write_pattern = 32'b10_1010_1010_1010;
    begin
      int reads_before;
      reads_before = ring_reads;
      pool_add(chunk_t'(30000), RING_ENTRIES, 0);
      wait_ring_errors(9);
      while (write_delay.size() != 0) @(negedge clk);
      repeat (8) @(negedge clk);
      if (ring_reads != reads_before) begin
        $error("ring read while the prefetch buffer was full");
        errors++;
      end
    end
    if (lost.size() != 9 * LINE_ENTRIES || free_count != pool.size()) begin
      $error("%0d chunks lost and %0d free after seven failed ring writes, expected %0d and %0d",
             lost.size(), free_count, 9 * LINE_ENTRIES, pool.size());
      errors++;
    end

    // FLUSH cycles the ring past the lost spans
    drain_and_flush();
    allocate_all();
    drain_and_flush();

    // A failed write lands behind a partial line at the head, with a good line after it
    $display("[%0d] failed ring write behind a partial line", cycle);
    reset_allocator();
    pool_add(chunk_t'(40000), 36, 0);
    flush();
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_ring_image("before the failed write");
    fail_next_write = 1;
    pool_add(chunk_t'(41000), 12, 0);
    pool_add(chunk_t'(42000), 16, 0);
    wait_ring_errors(10);

    // Let the good line be acknowledged, so that it is readable before the head moves
    while (write_delay.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    if (lost.size() != 12) begin
      $error("%0d chunks lost to a failed write of 12", lost.size());
      errors++;
    end
    allocate_all();
    drain_and_flush();
    if (ring_errors != 10 || expected_read_err.size() + expected_write_err.size() != 0) begin
      $error("%0d ring errors reported, %0d missing", ring_errors,
             expected_read_err.size() + expected_write_err.size());
      errors++;
    end

    // A ring read fails after claims have taken every chunk it held
    $display("[%0d] ring loss under a claim", cycle);
    reset_allocator();
    pool_add(chunk_t'(60000), 40, 0);
    hold_reads = 1;
    fail_next_read = 1;
    flush();
    for (int index = 0; index < 4; index++) claim_chunks(8);

    // FREE_CHUNKS shows a grant two cycles later
    repeat (2) @(negedge clk);
    if (free_count != 8) begin
      $error("free count %0d after claiming 32 of 40", free_count);
      errors++;
    end
    for (int position = 0; position < LINE_ENTRIES; position++) lose_chunk(ring_entry(position));
    hold_reads = 0;
    wait_ring_errors(11);
    while (want_take > 8) @(negedge clk);
    repeat (SETTLE_CYCLES) @(negedge clk);
    check_short("after the loss");
    begin
      bit granted;
      claim_valid = 1'b1;
      claim_count = COUNT_W'(1);
      claim_present = '0;
      claim_full = 1'b1;
      granted = 0;
      repeat (20) begin
        @(posedge clk);
        granted |= claim_gnt;
      end
      @(negedge clk);
      claim_valid = 1'b0;
      if (granted) begin
        $error("claim granted while the free count was short");
        errors++;
      end
    end
    pool_add(chunk_t'(61000), 4, 0);
    while (want_take > 4) @(negedge clk);
    repeat (4) @(negedge clk);
    check_short("after a small addition");
    pool_add(chunk_t'(62000), 12, 0);
    while (want_take > 0) @(negedge clk);
    repeat (4) @(negedge clk);
    if (free_count != pool.size() - held.size()) begin
      $error("free count %0d after the shortfall, expected %0d", free_count,
             pool.size() - held.size());
      errors++;
    end
    drain_and_flush();

    // Reads and writes of the ring fail at random under traffic
    $display("[%0d] random traffic with ring errors", cycle);
    reset_allocator();
    pool_add(chunk_t'(50000), 200, 0);
    random_ring_errors = 1;
    traffic_on = 1;
    repeat (4000) @(negedge clk);
    drain();
    random_ring_errors = 0;
    flush();
    repeat (SETTLE_CYCLES) @(negedge clk);
    adopt_ring_after_errors();
    allocate_all();
    drain_and_flush();
    if (expected_read_err.size() + expected_write_err.size() != 0) begin
      $error("%0d ring errors not reported", expected_read_err.size() + expected_write_err.size());
      errors++;
    end

    // A failed write is acknowledged while the prefetch buffer waits for its line
    $display("[%0d] failed ring write while a refill waits", cycle);
    reset_allocator();
    begin
      int errors_before;
      int taken;
      errors_before   = ring_errors;
      write_delay_min = 100;
      write_delay_max = 100;
      fail_next_write = 1;
      pool_add(chunk_t'(80000), 48, 0);
      taken = handed;
      while (handed - taken < 16) begin
        fg_take = 1'b1;
        @(negedge clk);
      end
      fg_take = 1'b0;
      wait_ring_errors(errors_before + 1);
      write_delay_min = 3;
      write_delay_max = 30;
      if (lost.size() != LINE_ENTRIES) begin
        $error("%0d chunks lost to a failed write of %0d", lost.size(), LINE_ENTRIES);
        errors++;
      end
    end
    drain_and_flush();
    allocate_all();
    drain_and_flush();

    // Slow write responses fill the write queue, so a full gather line waits
    // with its last slot addressed while further chunks are offered
    $display("[%0d] full gather line behind a full write queue", cycle);
    reset_allocator();
    begin
      int waits_before;
      waits_before = full_line_waits;
      write_delay_min = 200;
      write_delay_max = 200;
      pool_add(chunk_t'(90000), RING_ENTRIES, 0);
      write_delay_min = 3;
      write_delay_max = 30;
      if (full_line_waits - waits_before < 100) begin
        $error("a full gather line waited only %0d cycles", full_line_waits - waits_before);
        errors++;
      end
    end
    drain_and_flush();
    allocate_all();
    drain_and_flush();

    // Four failed ring writes answered in consecutive cycles give four reports
    $display("[%0d] failed ring writes answered back to back", cycle);
    reset_allocator();
    begin
      int errors_before;
      errors_before = ring_errors;
      hold_writes = 1;
      fail_write_pattern = 32'b1111;
      pool_add(chunk_t'(95000), 32 + 4 * LINE_ENTRIES, 0);
      while (write_delay.size() < 4) @(negedge clk);
      repeat (40) @(negedge clk);
      hold_writes = 0;
      wait_ring_errors(errors_before + 4);
      if (lost.size() != 4 * LINE_ENTRIES || free_count != pool.size()) begin
        $error("%0d chunks lost and %0d free after four failed ring writes", lost.size(),
               free_count);
        errors++;
      end
    end
    drain_and_flush();
    allocate_all();
    drain_and_flush();
    if (expected_read_err.size() + expected_write_err.size() != 0) begin
      $error("%0d ring errors not reported", expected_read_err.size() + expected_write_err.size());
      errors++;
    end

    $display("[%0d] claim thresholds", cycle);
    check_claim_thresholds(8);
    check_claim_thresholds(62);
    check_claim_thresholds(64);

    $display("ring reads %0d (%0d in FLUSH), ring writes %0d, refills from the gather line %0d",
             ring_reads, flush_reads, ring_writes, gather_refills);
    $display("ring error reports %0d (%0d cycles with a read and a write report)", ring_errors,
             both_reports);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("handed out %0d chunks", handed);
    $display("PASS");
    $finish;
  end

endmodule
