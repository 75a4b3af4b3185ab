// Encryption engine downstream master testbench

module tb_dn;
  import imc_mee_pkg::*;

  localparam int unsigned SOURCES = 4;
  localparam int unsigned TAGS = 256;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned QUIESCE_CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mee_cfg_t cfg;
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow;
  logic [SOURCES-1:0] rd_valid;
  dn_rd_req_t [SOURCES-1:0] rd;
  logic [SOURCES-1:0] rd_ready;
  logic early_valid;
  dn_early_t early;
  logic rsp_valid;
  dn_rd_rsp_t rsp;
  logic [SOURCES-1:0] wr_valid;
  dn_wr_req_t [SOURCES-1:0] wr;
  logic [SOURCES-1:0] wr_ready;
  logic sig_valid;
  dn_sig_t sig;
  logic b_valid;
  dn_b_t b;
  logic idle;

  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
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
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  imc_mee_dn_axi #(
    .SOURCES(SOURCES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_hash_pow(hash_pow),
    .i_rd_valid(rd_valid),
    .i_rd(rd),
    .o_rd_ready(rd_ready),
    .o_early_valid(early_valid),
    .o_early(early),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .i_wr_valid(wr_valid),
    .i_wr(wr),
    .o_wr_ready(wr_ready),
    .o_sig_valid(sig_valid),
    .o_sig(sig),
    .o_b_valid(b_valid),
    .o_b(b),
    .o_dn_awid(awid),
    .o_dn_awaddr(awaddr),
    .o_dn_awlen(awlen),
    .o_dn_awsize(awsize),
    .o_dn_awburst(awburst),
    .o_dn_awlock(awlock),
    .o_dn_awcache(awcache),
    .o_dn_awprot(awprot),
    .o_dn_awqos(awqos),
    .o_dn_awvalid(awvalid),
    .i_dn_awready(awready),
    .o_dn_wdata(wdata),
    .o_dn_wstrb(wstrb),
    .o_dn_wlast(wlast),
    .o_dn_wvalid(wvalid),
    .i_dn_wready(wready),
    .i_dn_bid(bid),
    .i_dn_bresp(bresp),
    .i_dn_bvalid(bvalid),
    .o_dn_bready(bready),
    .o_dn_arid(arid),
    .o_dn_araddr(araddr),
    .o_dn_arlen(arlen),
    .o_dn_arsize(arsize),
    .o_dn_arburst(arburst),
    .o_dn_arlock(arlock),
    .o_dn_arcache(arcache),
    .o_dn_arprot(arprot),
    .o_dn_arqos(arqos),
    .o_dn_arvalid(arvalid),
    .i_dn_arready(arready),
    .i_dn_rid(rid),
    .i_dn_rdata(rdata),
    .i_dn_rresp(rresp),
    .i_dn_rlast(rlast),
    .i_dn_rvalid(rvalid),
    .o_dn_rready(rready),
    .o_idle(idle)
  );

  always #1 clk = !clk;

  int errors;
  longint cycle;

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // GF(2^64) product, one bit of b at a time from the top, reduced by x^64 + x^4 + x^3 + x + 1
  function automatic mac_t gf_mul(mac_t a, mac_t b_value);
    mac_t product;
    product = '0;
    for (int bit_index = MAC_W - 1; bit_index >= 0; bit_index--) begin
      product = {product[MAC_W-2:0], 1'b0} ^ (product[MAC_W-1] ? 64'h1B : 64'h0);
      if (b_value[bit_index]) product ^= a;
    end
    return product;
  endfunction

  // PolyHash over the first n words by Horner's rule: P_n = w_0 H^n + ... + w_(n-1) H
  mac_t hash_key;

  function automatic mac_t poly_hash(data_t block, int words);
    mac_t sum;
    sum = '0;
    for (int word = 0; word < words; word++) begin
      sum = gf_mul(sum ^ block[MAC_W*word+:MAC_W], hash_key);
    end
    return sum;
  endfunction

  // Hash a read answer carries, by kind
  function automatic mac_t read_hash(dn_kind_e kind, data_t block);
    case (kind)
      DN_DATA: return poly_hash(block, 8);
      DN_NODE: return poly_hash(block, 7);
      default: return '0;
    endcase
  endfunction

  // Knobs of the sources and the DRAM model
  int rd_rate[SOURCES];
  int wr_rate[SOURCES];
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int latency_min;
  int latency_max;
  int error_pct;
  logic sources_on;

  // Requests of the sources, from acceptance to answer
  typedef struct {
    dn_src_e src;
    dn_rd_req_t req;
    logic sent;
    logic r_done;
    id_t id;
  } read_t;

  typedef struct {
    dn_src_e src;
    dn_wr_req_t req;
    logic aw_sent;
    logic w_sent;
    logic b_sent;
    logic b_error;
    logic sig_seen;
    longint accepted;
  } write_t;

  read_t reads[int];
  write_t writes[int];
  int read_serial;
  int write_serial;
  logic rd_tag_busy[SOURCES][TAGS];
  logic wr_tag_busy[SOURCES][TAGS];
  int rd_grants[SOURCES];
  int wr_grants[SOURCES];
  int rd_answers;
  int wr_answers;
  int drained_answers;
  int locked_dram_errors;
  longint lockdown_cycle;

  // Lines of a small pool, many of them sharing an AWID
  function automatic addr_t random_addr();
    line_addr_t line;
    line = 34'h1_2340_0000 + (34'($urandom_range(0, 7)) << 8) + 34'($urandom_range(0, 5));
    return {line, 6'd0};
  endfunction

  function automatic dn_kind_e random_kind(int source);
    case (source)
      0: return ($urandom_range(0, 3) == 0) ? DN_PLAIN : DN_DATA;
      1: return DN_NODE;
      2: return DN_TAGBLK;
      default: return ($urandom_range(0, 4) == 0) ? DN_NODE : DN_DATA;
    endcase
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic int free_tag(ref logic busy[SOURCES][TAGS], input int source);
    int start;
    start = $urandom_range(0, TAGS - 1);
    for (int step = 0; step < TAGS; step++) begin
      if (!busy[source][(start+step)%TAGS]) return (start + step) % TAGS;
    end
    return -1;
  endfunction

  // Sources: a request is held until taken, and a new one may follow at once
  always @(negedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (!rst_n) begin
        rd_valid[source] <= 1'b0;
        wr_valid[source] <= 1'b0;
      end else begin
        if (!rd_valid[source] && sources_on && $urandom_range(0, 99) < rd_rate[source]) begin
          int tag;
          tag = free_tag(rd_tag_busy, source);
          if (tag >= 0) begin
            rd_tag_busy[source][tag] = 1'b1;
            rd_valid[source] <= 1'b1;
            rd[source] <= '{tag: 8'(tag), kind: random_kind(source), addr: random_addr()};
          end
        end
        if (!wr_valid[source] && sources_on && $urandom_range(0, 99) < wr_rate[source]) begin
          int tag;
          tag = free_tag(wr_tag_busy, source);
          if (tag >= 0) begin
            wr_tag_busy[source][tag] = 1'b1;
            wr_valid[source] <= 1'b1;
            wr[source] <= '{
                tag: 8'(tag),
                kind: random_kind(source),
                addr: random_addr(),
                data: random_data(),
                strb: {$urandom(), $urandom()},
                mask: {$urandom(), $urandom()}
            };
          end
        end
      end
    end
  end

  // Record accepted requests in grant order
  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (rd_valid[source] && rd_ready[source]) begin
          reads[
          read_serial++
          ] =
          '{src: dn_src_e'(source), req: rd[source], sent: 1'b0, r_done: 1'b0, id: '0};
          rd_grants[source]++;
          rd_valid[source] <= 1'b0;
        end
        if (wr_valid[source] && wr_ready[source]) begin
          writes[
          write_serial++
          ] =
          '{
              src: dn_src_e'(source),
              req: wr[source],
              aw_sent: 1'b0,
              w_sent: 1'b0,
              b_sent: 1'b0,
              b_error: 1'b0,
              sig_seen: 1'b0,
              accepted: cycle
          };
          wr_grants[source]++;
          wr_valid[source] <= 1'b0;
        end
      end
      if (($countones(rd_ready) > 1) || ($countones(wr_ready) > 1))
        fail("more than one source taken on a channel");
    end
  end

  // DRAM model: reads answer after a random latency in any order
  typedef struct {
    id_t id;
    addr_t addr;
    longint due;
  } dram_read_t;

  typedef struct {
    int  write_index;
    id_t id;
  } dram_aw_t;

  typedef struct {
    longint due;
    logic error;
    int write_index;
  } dram_b_t;

  dram_read_t dram_reads[$];
  dram_aw_t dram_aws[$];
  dram_b_t dram_bs[256][$];
  int aw_count;
  int w_count;
  int aws_in_lockdown;

  // Find a record by source and tag among those not yet answered
  function automatic int find_read(dn_src_e src, req_tag_t tag);
    foreach (reads[index]) begin
      if (reads[index].src == src && reads[index].req.tag == tag && reads[index].sent) return index;
    end
    return -1;
  endfunction

  function automatic int find_write(dn_src_e src, req_tag_t tag);
    foreach (writes[index]) begin
      if (writes[index].src == src && writes[index].req.tag == tag) return index;
    end
    return -1;
  endfunction

  // Expected answers of the reads sent, by source and tag
  typedef struct {
    data_t data;
    mac_t  hash;
    logic  error;
  } expected_rsp_t;

  expected_rsp_t expected_rsp[SOURCES][TAGS];
  logic rsp_due[SOURCES][TAGS];

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_reads.delete();
      dram_aws.delete();
      for (int id = 0; id < 256; id++) dram_bs[id].delete();
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      aw_count = 0;
      w_count = 0;
      aws_in_lockdown = 0;
    end else begin
      if (!rready || !bready) fail("RREADY or BREADY low outside reset");

      // AR: match the oldest accepted read of this address that has not gone out
      if (arvalid && arready) begin
        int match;
        match = -1;
        if (arlen != 0 || arsize != 3'd6 || arburst != 2'b01 || arlock || arcache != 0
            || arprot != 0 || arqos != 0 || araddr[5:0] != 0)
          fail($sformatf("AR attributes of %h", araddr));
        foreach (reads[index]) begin
          if (match < 0 && !reads[index].sent && reads[index].req.addr == araddr) match = index;
        end
        if (match < 0) begin
          fail($sformatf("AR of %h matches no accepted read", araddr));
        end else begin
          reads[match].sent = 1'b1;
          reads[match].id   = arid;
        end
        foreach (dram_reads[index]) begin
          if (dram_reads[index].id == arid) fail($sformatf("read ID %0d reused in flight", arid));
        end
        dram_reads.push_back('{id: arid, addr: araddr,
                             due: cycle + $urandom_range(latency_min, latency_max)});
      end

      // R: one due read a cycle, chosen at random, whatever its age
      rvalid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (dram_reads[index]) begin
          if (dram_reads[index].due <= cycle && (pick < 0 || $urandom_range(0, 2) == 0))
            pick = index;
        end
        if (pick >= 0) begin
          data_t value;
          logic error;
          int match;
          value = random_data();
          error = $urandom_range(0, 99) < error_pct;
          rvalid <= 1'b1;
          rid <= dram_reads[pick].id;
          rdata <= value;
          rresp <= error ? 2'b10 : 2'b00;
          rlast <= 1'b1;
          match = -1;
          foreach (reads[index]) begin
            if (reads[index].sent && !reads[index].r_done && reads[index].id == dram_reads[pick].id)
              match = index;
          end
          if (match >= 0) begin
            int source;
            int tag;
            source = int'(reads[match].src);
            tag = int'(reads[match].req.tag);
            expected_rsp[source][tag] = '{
                data: value,
                hash: read_hash(reads[match].req.kind, value),
                error: error
            };
            rsp_due[source][tag] = 1'b1;
            reads[match].r_done = 1'b1;
          end
          dram_reads.delete(pick);
        end
      end

      // AW: match the oldest accepted write of this address that has not gone out
      if (awvalid && awready) begin
        int match;
        match = -1;
        if (awlen != 0 || awsize != 3'd6 || awburst != 2'b01 || awlock || awcache != 0
            || awprot != 0 || awqos != 0 || awaddr[5:0] != 0)
          fail($sformatf("AW attributes of %h", awaddr));
        if (awid != awaddr[13:6]) fail($sformatf("AWID %02h for address %h", awid, awaddr));
        if (cfg.lockdown) aws_in_lockdown++;
        foreach (writes[index]) begin
          if (match < 0 && !writes[index].aw_sent && writes[index].req.addr == awaddr)
            match = index;
        end
        if (match < 0) begin
          fail($sformatf("AW of %h matches no accepted write", awaddr));
        end else begin
          writes[match].aw_sent = 1'b1;
          dram_aws.push_back('{write_index: match, id: awid});
        end
        aw_count++;
      end

      // W: in AW order, checked against the request of its AW
      if (wvalid && wready) begin
        if (w_count >= aw_count) fail("W beat ahead of its AW");
        if (!wlast) fail("WLAST low on a single beat");
        w_count++;
        if (dram_aws.size() != 0) begin
          dram_aw_t aw;
          write_t write;
          data_t expected_data;
          strb_t expected_strb;
          aw = dram_aws.pop_front();
          write = writes[aw.write_index];
          expected_data = write.req.data;
          expected_strb = '1;
          if (write.req.kind == DN_NODE) begin
            expected_data[DATA_W-1:BODY_W] = poly_hash(write.req.data, 7) ^ write.req.mask;
          end
          if (write.req.kind == DN_PLAIN) expected_strb = write.req.strb;
          if (wdata !== expected_data)
            fail($sformatf(
                 "W data of source %0d tag %0d (kind %s) wrong",
                 write.src,
                 write.req.tag,
                 write.req.kind.name()
                 ));
          if (wstrb !== expected_strb)
            fail($sformatf(
                 "W strobes of source %0d tag %0d (kind %s) wrong",
                 write.src,
                 write.req.tag,
                 write.req.kind.name()
                 ));
          writes[aw.write_index].w_sent = 1'b1;
          dram_bs[aw.id].push_back('{due: cycle + $urandom_range(latency_min, latency_max),
                                   error: $urandom_range(0, 99) < error_pct,
                                   write_index: aw.write_index});
        end
      end

      // B: one AWID a cycle, the oldest write of that AWID, IDs in any order
      bvalid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int id = 0; id < 256; id++) begin
          if (dram_bs[id].size() != 0 && dram_bs[id][0].due <= cycle && (pick < 0 || $urandom_range(
                  0, 2
              ) == 0))
            pick = id;
        end
        if (pick >= 0) begin
          dram_b_t response;
          response = dram_bs[pick].pop_front();
          bvalid <= 1'b1;
          bid <= id_t'(pick);
          bresp <= response.error ? 2'b10 : 2'b00;
          writes[response.write_index].b_sent  = 1'b1;
          writes[response.write_index].b_error = response.error;
        end
      end

      arready <= $urandom_range(0, 99) < ar_ready_pct;
      awready <= $urandom_range(0, 99) < aw_ready_pct;
      wready  <= $urandom_range(0, 99) < w_ready_pct;
    end
  end

  // Answers: early notice, read answer, data tag and B
  logic early_seen[4];
  dn_early_t early_seen_value[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (early_seen[slot]) early_seen[slot] = 1'b0;
    end else begin
      int slot;
      slot = int'(cycle % 4);

      // The early notice of this cycle's answer came RD_EARLY cycles ago
      if (rsp_valid) begin
        int notice;
        notice = int'((cycle + 4 - RD_EARLY) % 4);
        if (!early_seen[notice] || early_seen_value[notice] !== dn_early_t
'{src: rsp.src, tag: rsp.tag}
            )
          fail($sformatf("answer to source %0d tag %0d without its early notice", rsp.src, rsp.tag
               ));
        early_seen[notice] = 1'b0;
      end
      if (early_seen[int'((cycle+4-RD_EARLY-1)%4)])
        fail("early notice with no answer RD_EARLY cycles later");
      early_seen[slot] = early_valid;
      early_seen_value[slot] = early;

      if (rsp_valid) begin
        int source;
        int tag;
        int match;
        source = int'(rsp.src);
        tag = int'(rsp.tag);
        match = find_read(rsp.src, rsp.tag);
        if (match < 0 || !rsp_due[source][tag]) begin
          fail($sformatf("answer to source %0d tag %0d that has no read out", source, tag));
        end else begin
          if (rsp.data !== expected_rsp[source][tag].data)
            fail($sformatf("read data of source %0d tag %0d", source, tag));
          if (rsp.hash !== expected_rsp[source][tag].hash)
            fail($sformatf(
                 "read hash of source %0d tag %0d (kind %s): %h, expected %h",
                 source,
                 tag,
                 reads[match].req.kind.name(),
                 rsp.hash,
                 expected_rsp[source][tag].hash
                 ));
          if (rsp.error !== expected_rsp[source][tag].error)
            fail($sformatf("read error flag of source %0d tag %0d", source, tag));
          rsp_due[source][tag] = 1'b0;
          rd_tag_busy[source][tag] = 1'b0;
          reads.delete(match);
          rd_answers++;
        end
      end

      if (sig_valid) begin
        int match;
        match = find_write(sig.src, sig.tag);
        if (match < 0) begin
          fail($sformatf("data tag for source %0d tag %0d with no write", sig.src, sig.tag));
        end else begin
          if (writes[match].req.kind != DN_DATA)
            fail($sformatf("data tag for a %s write", writes[match].req.kind.name()));
          if (writes[match].sig_seen) fail("data tag given twice");
          if (sig.mac !== (poly_hash(writes[match].req.data, 8) ^ writes[match].req.mask))
            fail($sformatf("data tag of source %0d tag %0d", sig.src, sig.tag));
          writes[match].sig_seen = 1'b1;
        end
      end

      if (b_valid) begin
        int match;
        match = find_write(b.src, b.tag);
        if (match < 0) begin
          fail($sformatf("B for source %0d tag %0d with no write", b.src, b.tag));
        end else begin
          write_t write;
          write = writes[match];
          if (write.req.kind == DN_DATA && !write.sig_seen)
            fail($sformatf("B before the data tag of source %0d tag %0d", b.src, b.tag));
          if (write.b_sent) begin
            if (b.error !== write.b_error)
              fail($sformatf("B error flag of source %0d tag %0d", b.src, b.tag));
            if (b.unsent !== 1'b0)
              fail($sformatf("DRAM's B of source %0d tag %0d marked as unsent", b.src, b.tag));
            if (cfg.lockdown && b.error) locked_dram_errors++;
          end else if (!cfg.lockdown) begin
            fail($sformatf("B for source %0d tag %0d before the DRAM answered", b.src, b.tag));
          end else begin
            if (b.unsent !== 1'b1)
              fail($sformatf(
                   "write of source %0d tag %0d answered in lockdown without the unsent mark",
                   b.src,
                   b.tag
                   ));
            if (b.error !== 1'b0)
              fail($sformatf(
                   "write of source %0d tag %0d held back by lockdown answered as a DRAM error",
                   b.src,
                   b.tag
                   ));
            if (write.aw_sent) fail("write whose AW left answered by the lockdown");
            if (cycle - ((write.accepted > lockdown_cycle) ? write.accepted : lockdown_cycle)
                > DRAIN_CYCLES)
              fail($sformatf(
                   "unsent write answered %0d cycles after lockdown or its grant",
                   cycle - ((write.accepted > lockdown_cycle) ? write.accepted : lockdown_cycle)
                   ));
            drained_answers++;
          end
          wr_tag_busy[int'(b.src)][b.tag] = 1'b0;
          writes.delete(match);
          wr_answers++;
        end
      end
    end
  end

  // Stability of waiting requests, and of the AXI requests of the master
  logic ar_wait;
  logic aw_wait;
  logic w_wait;
  logic [ID_W+ADDR_W-1:0] ar_past;
  logic [ID_W+ADDR_W-1:0] aw_past;
  logic [DATA_W+STRB_W-1:0] w_past;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ar_wait && (!arvalid || {arid, araddr} !== ar_past)) fail("AR dropped or changed");
      if (aw_wait && (!awvalid || {awid, awaddr} !== aw_past)) fail("AW dropped or changed");
      if (w_wait && (!wvalid || {wdata, wstrb} !== w_past)) fail("W dropped or changed");
      if (cfg.lockdown && awvalid && !aw_wait) fail("new AW offered in lockdown");
    end
    ar_wait <= rst_n && arvalid && !arready;
    aw_wait <= rst_n && awvalid && !awready;
    w_wait  <= rst_n && wvalid && !wready;
    ar_past <= {arid, araddr};
    aw_past <= {awid, awaddr};
    w_past  <= {wdata, wstrb};
  end

  // Stop the sources and wait until every request is answered
  task automatic quiesce(string phase);
    int waited;
    sources_on = 1'b0;
    waited = 0;
    while ((reads.num() != 0 || writes.num() != 0 || rd_valid != '0 || wr_valid != '0)
           && waited < QUIESCE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (reads.num() != 0 || writes.num() != 0)
      fail($sformatf("%s: %0d reads and %0d writes unanswered", phase, reads.num(), writes.num()));
    repeat (4) @(negedge clk);
    if (!idle && !cfg.lockdown) fail($sformatf("%s: master not idle once quiet", phase));
  endtask

  // Forget every request and answer in flight, as a reset does
  task automatic clear_records();
    reads.delete();
    writes.delete();
    for (int source = 0; source < SOURCES; source++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        rd_tag_busy[source][tag] = 1'b0;
        wr_tag_busy[source][tag] = 1'b0;
        rsp_due[source][tag] = 1'b0;
      end
      rd_grants[source] = 0;
      wr_grants[source] = 0;
    end
  endtask

  // Reset the master and the models, with a new hash key
  task automatic restart(int share);
    @(negedge clk);
    rst_n = 1'b0;
    sources_on = 1'b0;
    cfg = '0;
    cfg.rekey_share = 3'(share);
    hash_key = {$urandom(), $urandom()};
    hash_pow[0] = hash_key;
    for (int power = 1; power < HASH_POWERS; power++) begin
      hash_pow[power] = gf_mul(hash_pow[power-1], hash_key);
    end
    clear_records();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_traffic(int rate, int ready_pct, int lat_min, int lat_max, int err_pct);
    for (int source = 0; source < SOURCES; source++) begin
      rd_rate[source] = rate;
      wr_rate[source] = rate;
    end
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    latency_min = lat_min;
    latency_max = lat_max;
    error_pct = err_pct;
  endtask

  // Random traffic from every source
  task automatic random_phase(string phase, int cycles);
    int reads_before;
    int writes_before;
    reads_before = rd_answers;
    writes_before = wr_answers;
    sources_on = 1'b1;
    repeat (cycles) @(negedge clk);
    quiesce(phase);
    $display("%s: %0d reads and %0d writes answered", phase, rd_answers - reads_before,
             wr_answers - writes_before);
    if (rd_answers == reads_before || wr_answers == writes_before)
      fail($sformatf("%s: no traffic", phase));
  endtask

  // Share: every source asks in every cycle, and re-encryption gets its share of each eight
  task automatic share_phase(int share);
    int grants;
    restart(share);
    set_traffic(100, 100, 20, 20, 0);
    sources_on = 1'b1;
    grants = 0;
    while (grants < 800) begin
      @(negedge clk);
      grants = wr_grants[0] + wr_grants[1] + wr_grants[2] + wr_grants[3];
    end
    sources_on = 1'b0;
    @(posedge clk);
    #0.1;
    grants = wr_grants[0] + wr_grants[1] + wr_grants[2] + wr_grants[3];
    if (wr_grants[3] != (grants / 8) * share + ((grants % 8) < share ? grants % 8 : share))
      fail($sformatf(
           "share %0d: re-encryption got %0d of %0d write grants", share, wr_grants[3], grants));
    grants = rd_grants[0] + rd_grants[1] + rd_grants[2] + rd_grants[3];
    if (rd_grants[3] != (grants / 8) * share + ((grants % 8) < share ? grants % 8 : share))
      fail($sformatf(
           "share %0d: re-encryption got %0d of %0d read grants", share, rd_grants[3], grants));
    for (int source = 0; source < 3; source++) begin
      if (wr_grants[source] == 0 || rd_grants[source] == 0)
        fail($sformatf("share %0d: foreground source %0d starved", share, source));
    end
    $display("share %0d: write grants %0d %0d %0d %0d in %0d cycles, read grants %0d %0d %0d %0d",
             share, wr_grants[0], wr_grants[1], wr_grants[2], wr_grants[3], cycle, rd_grants[0],
             rd_grants[1], rd_grants[2], rd_grants[3]);
    quiesce($sformatf("share %0d", share));
  endtask

  // Throughput with the DRAM always ready: one read and one write a cycle
  task automatic throughput_phase();
    longint start;
    int reads_before;
    int writes_before;
    restart(2);
    set_traffic(100, 100, 30, 30, 0);
    sources_on = 1'b1;
    repeat (100) @(negedge clk);
    start = cycle;
    reads_before = rd_grants[0] + rd_grants[1] + rd_grants[2] + rd_grants[3];
    writes_before = wr_grants[0] + wr_grants[1] + wr_grants[2] + wr_grants[3];
    repeat (2000) @(negedge clk);
    begin
      real read_rate;
      real write_rate;
      read_rate = real'(rd_grants[0] + rd_grants[1] + rd_grants[2] + rd_grants[3]
                        - reads_before) / real'(cycle - start);
      write_rate = real'(wr_grants[0] + wr_grants[1] + wr_grants[2] + wr_grants[3]
                         - writes_before) / real'(cycle - start);
      $display("throughput: %0.3f reads and %0.3f writes a cycle", read_rate, write_rate);
      if (read_rate < 0.95 || write_rate < 0.95)
        fail($sformatf(
             "throughput %0.3f reads and %0.3f writes a cycle, below 0.95", read_rate, write_rate));
    end
    quiesce("throughput");
  endtask

  // Lockdown under traffic: nothing more leaves, unsent writes are answered as such at once
  task automatic lockdown_phase();
    restart(2);
    set_traffic(60, 30, 5, 80, 0);
    drained_answers = 0;
    sources_on = 1'b1;
    repeat (600) @(negedge clk);
    cfg.lockdown   = 1'b1;
    lockdown_cycle = cycle;
    repeat (400) @(negedge clk);
    quiesce("lockdown");
    $display("lockdown: %0d writes answered by the lockdown", drained_answers);
    if (drained_answers == 0) fail("lockdown answered no write");
    if (w_count != aw_count)
      fail($sformatf("lockdown: %0d AWs sent but %0d W beats", aw_count, w_count));
  endtask

  // Lockdown while DRAM answers many writes with errors: the writes that left keep their DRAM
  // error flag, and the writes held back are answered as unsent, never as DRAM errors
  task automatic lockdown_dram_error_phase();
    restart(2);
    set_traffic(60, 40, 60, 150, 40);
    drained_answers = 0;
    locked_dram_errors = 0;
    sources_on = 1'b1;
    repeat (500) @(negedge clk);
    cfg.lockdown   = 1'b1;
    lockdown_cycle = cycle;
    repeat (400) @(negedge clk);
    quiesce("lockdown with DRAM errors");
    $display("lockdown with DRAM errors: %0d writes held back, %0d DRAM error Bs after lockdown",
             drained_answers, locked_dram_errors);
    if (drained_answers == 0) fail("lockdown with DRAM errors: no write held back");
    if (locked_dram_errors == 0) fail("lockdown with DRAM errors: no DRAM error B after lockdown");
    if (w_count != aw_count)
      fail($sformatf("lockdown with DRAM errors: %0d AWs sent but %0d W beats", aw_count, w_count));
  endtask

  // Lockdown with W beats owed and an AW stalled: the stalled AW stays valid until taken, no
  // other AW leaves, every AW that left gets its W, and the writes behind it are answered
  // without waiting for either
  task automatic lockdown_stalled_phase();
    int waited;
    int aws_before;
    restart(2);
    set_traffic(60, 100, 5, 40, 0);
    w_ready_pct = 0;
    drained_answers = 0;
    sources_on = 1'b1;
    waited = 0;
    while (aw_count < 3 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    aw_ready_pct = 0;
    repeat (2) @(negedge clk);
    waited = 0;
    while (!(awvalid && aw_wait) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (!(awvalid && aw_wait)) fail("lockdown stalled: no AW waiting");
    aws_before = aw_count;
    cfg.lockdown = 1'b1;
    lockdown_cycle = cycle;
    repeat (30) @(negedge clk);
    if (!awvalid) fail("lockdown stalled: waiting AW withdrawn");
    if (aw_count != aws_before) fail("lockdown stalled: AW taken while AWREADY was low");
    if (drained_answers == 0) fail("lockdown stalled: no write answered while the AW waited");
    aw_ready_pct = 100;
    repeat (8) @(negedge clk);
    w_ready_pct = 100;
    repeat (200) @(negedge clk);
    quiesce("lockdown stalled");
    $display("lockdown stalled: %0d AWs before, %0d in lockdown, %0d W beats, %0d drained",
             aws_before, aws_in_lockdown, w_count, drained_answers);
    if (aws_in_lockdown != 1)
      fail($sformatf(
           "lockdown stalled: %0d AWs left in lockdown, expected the waiting one", aws_in_lockdown
           ));
    if (w_count != aw_count)
      fail($sformatf("lockdown stalled: %0d AWs sent but %0d W beats", aw_count, w_count));
  endtask

  // Reset for one clock edge in mid-traffic. The reset changes just after clock edges, as a reset
  // flop drives it, and the sources and the DRAM model drop what they hold with it. Traffic then
  // goes on and every request after the reset is answered.
  task automatic short_reset_phase(string phase, int cycles);
    int reads_before;
    int writes_before;
    sources_on = 1'b1;
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    clear_records();
    reads_before  = rd_answers;
    writes_before = wr_answers;
    repeat (cycles) @(negedge clk);
    quiesce(phase);
    $display("%s: %0d reads and %0d writes answered after the reset", phase,
             rd_answers - reads_before, wr_answers - writes_before);
    if (rd_answers == reads_before || wr_answers == writes_before)
      fail($sformatf("%s: no traffic after the reset", phase));
  endtask

  initial begin
    errors = 0;
    rd_answers = 0;
    wr_answers = 0;
    drained_answers = 0;
    locked_dram_errors = 0;
    sources_on = 1'b0;
    rd_valid = '0;
    wr_valid = '0;
    rd = '0;
    wr = '0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    restart(2);

    $display("random traffic");
    set_traffic(40, 70, 1, 100, 5);
    random_phase("random traffic", 4000);
    $display("heavy backpressure");
    set_traffic(70, 15, 1, 200, 5);
    random_phase("heavy backpressure", 4000);
    $display("short latency, no errors");
    set_traffic(80, 90, 1, 4, 0);
    random_phase("short latency", 3000);
    $display("every response an error");
    set_traffic(30, 80, 1, 30, 100);
    random_phase("every response an error", 1500);

    $display("re-encryption share");
    share_phase(0);
    share_phase(2);
    share_phase(5);
    share_phase(7);

    $display("throughput");
    throughput_phase();

    $display("lockdown");
    lockdown_phase();
    lockdown_dram_error_phase();
    lockdown_stalled_phase();

    $display("resets of one edge in mid-traffic");
    restart(2);
    for (int trial = 0; trial < 6; trial++) begin
      set_traffic(70, 20 + 10 * trial, 1, 60, 5);
      short_reset_phase($sformatf("reset of one edge %0d", trial), 300 + 37 * trial);
    end

    restart(2);
    repeat (10) @(negedge clk);
    if (!idle) fail("not idle after reset");
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
