// Downstream master unit testbench

module tb_dn;
  import imc_pkg::*;

  localparam int unsigned QUIET = 64;
  localparam int unsigned MAX_LATENCY = 40;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned READ_PORTS = 4;
  localparam int unsigned WRITE_PORTS = 4;
  localparam int unsigned SHARE_GRANTS = 400;

  // Read ports: foreground, fill, ring, migration
  localparam int unsigned RP_FG = 0;
  localparam int unsigned RP_FILL = 1;
  localparam int unsigned RP_RING = 2;
  localparam int unsigned RP_MIG = 3;

  // Write ports: foreground, write-back, ring, migration
  localparam int unsigned WP_FG = 0;
  localparam int unsigned WP_WB = 1;
  localparam int unsigned WP_RING = 2;
  localparam int unsigned WP_MIG = 3;

  // Expected output of one response beat
  typedef enum int {
    EXP_NONE,
    EXP_DEC,
    EXP_FILL,
    EXP_RING_R,
    EXP_META_B,
    EXP_RING_B,
    EXP_MIG_B,
    EXP_DROP
  } expect_e;

  typedef struct {
    expect_e kind;
    id_t id;
    data_t data;
    logic [1:0] resp;
    logic last;
    rd_ctx_t ctx;
  } expect_t;

  typedef struct {
    id_t id;
    addr_t addr;
    int beats_left;
    int beat;
    longint due;
    logic stale;
  } rd_pend_t;

  typedef struct {
    id_t id;
    longint due;
    logic stale;
  } b_pend_t;

  logic clk = 1'b0;
  logic rst_n;

  // Requester side
  logic [READ_PORTS-1:0] ar_valid;
  dn_ar_t ar_req[READ_PORTS];
  logic [READ_PORTS-1:0] ar_ready;
  logic [WRITE_PORTS-1:0] w_valid;
  dn_w_t w_req[WRITE_PORTS];
  logic [WRITE_PORTS-1:0] w_ready;
  logic [3:0] mig_share;

  // Consumer side
  logic dec_valid;
  dn_r_t dec;
  logic fill_r_valid;
  dn_r_t fill_r;
  logic ring_r_valid;
  dn_r_t ring_r;
  logic meta_b_valid;
  dn_b_t meta_b;
  logic ring_b_valid;
  dn_b_t ring_b;
  logic mig_b_valid;
  dn_b_t mig_b;
  logic epoch_inc;
  logic [1:0] epoch_dec;
  logic [1:0] epoch_dec_epoch;
  logic epoch;
  logic [3:0] epoch_gen;
  logic quiet;
  logic [DN_ERR_REPORTS-1:0] dropped;
  err_report_t [DN_ERR_REPORTS-1:0] err;

  // AXI side
  id_t awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  data_t wdata;
  strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  id_t bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  id_t arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  id_t rid;
  data_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  imc_dn_axi #(
    .DN_QUIET_CYCLES(QUIET)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_mig_share(mig_share),
    .i_fg_ar_valid(ar_valid[RP_FG]),
    .i_fg_ar(ar_req[RP_FG]),
    .o_fg_ar_ready(ar_ready[RP_FG]),
    .i_fill_ar_valid(ar_valid[RP_FILL]),
    .i_fill_ar(ar_req[RP_FILL]),
    .o_fill_ar_ready(ar_ready[RP_FILL]),
    .i_ring_ar_valid(ar_valid[RP_RING]),
    .i_ring_ar(ar_req[RP_RING]),
    .o_ring_ar_ready(ar_ready[RP_RING]),
    .i_mig_ar_valid(ar_valid[RP_MIG]),
    .i_mig_ar(ar_req[RP_MIG]),
    .o_mig_ar_ready(ar_ready[RP_MIG]),
    .i_fg_w_valid(w_valid[WP_FG]),
    .i_fg_w(w_req[WP_FG]),
    .o_fg_w_ready(w_ready[WP_FG]),
    .i_wb_w_valid(w_valid[WP_WB]),
    .i_wb_w(w_req[WP_WB]),
    .o_wb_w_ready(w_ready[WP_WB]),
    .i_ring_w_valid(w_valid[WP_RING]),
    .i_ring_w(w_req[WP_RING]),
    .o_ring_w_ready(w_ready[WP_RING]),
    .i_mig_w_valid(w_valid[WP_MIG]),
    .i_mig_w(w_req[WP_MIG]),
    .o_mig_w_ready(w_ready[WP_MIG]),
    .o_dec_valid(dec_valid),
    .o_dec(dec),
    .o_fill_r_valid(fill_r_valid),
    .o_fill_r(fill_r),
    .o_ring_r_valid(ring_r_valid),
    .o_ring_r(ring_r),
    .o_meta_b_valid(meta_b_valid),
    .o_meta_b(meta_b),
    .o_ring_b_valid(ring_b_valid),
    .o_ring_b(ring_b),
    .o_mig_b_valid(mig_b_valid),
    .o_mig_b(mig_b),
    .i_epoch_inc(epoch_inc),
    .i_epoch_dec(epoch_dec),
    .i_epoch_dec_epoch(epoch_dec_epoch),
    .o_epoch(epoch),
    .o_epoch_gen(epoch_gen),
    .o_quiet(quiet),
    .o_dropped(dropped),
    .o_err(err),
    .o_awid(awid),
    .o_awaddr(awaddr),
    .o_awlen(awlen),
    .o_awsize(awsize),
    .o_awburst(awburst),
    .o_awlock(awlock),
    .o_awcache(awcache),
    .o_awprot(awprot),
    .o_awqos(awqos),
    .o_awvalid(awvalid),
    .i_awready(awready),
    .o_wdata(wdata),
    .o_wstrb(wstrb),
    .o_wlast(wlast),
    .o_wvalid(wvalid),
    .i_wready(wready),
    .i_bid(bid),
    .i_bresp(bresp),
    .i_bvalid(bvalid),
    .o_bready(bready),
    .o_arid(arid),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .o_arsize(arsize),
    .o_arburst(arburst),
    .o_arlock(arlock),
    .o_arcache(arcache),
    .o_arprot(arprot),
    .o_arqos(arqos),
    .o_arvalid(arvalid),
    .i_arready(arready),
    .i_rid(rid),
    .i_rdata(rdata),
    .i_rresp(rresp),
    .i_rlast(rlast),
    .i_rvalid(rvalid),
    .o_rready(rready)
  );

  always #1 clk = !clk;

  // Scoreboard state
  longint cycle;
  longint since_reset;
  int errors;
  logic [255:0] rd_busy;
  dn_ar_t rd_record[256];
  int wr_count[256];
  rd_pend_t rd_pend[$];
  b_pend_t b_pend[$];
  id_t slave_aw[$];
  int slave_w_done;
  dn_w_t aw_expect[$];
  dn_w_t w_expect[$];
  expect_t r_stage[2];
  expect_t b_stage[2];
  err_report_t [DN_ERR_REPORTS-1:0] report_due;
  int fg_error_reports;
  int drops_injected;
  int drops_seen;
  int unmatched_reports;
  int routed_reads;
  int routed_writes;
  logic wb_second;
  dn_w_t wb_next;

  // Traffic knobs
  int traffic_on;
  int share_mode;
  int read_rate[READ_PORTS];
  int write_rate[WRITE_PORTS];
  int fg_grants;
  int ready_rate;
  int stray_rate;
  int early_strays;
  logic hold_ar;
  logic ar_granted;
  dn_ar_t ar_order[$];
  int stalled_grants;
  int mig_grants;

  // Epoch checks
  typedef struct {
    logic   epoch;
    longint gen;
  } epoch_read_t;
  epoch_read_t epoch_reads[$];
  longint gen_total;
  logic [3:0] gen_seen;
  int epoch_completed;

  // Report a mismatch
  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Line data as a function of address, beat and ID
  function automatic data_t line_data(addr_t addr, int beat, id_t id);
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = 32'(addr) ^ (32'(beat) * 32'h9E37_79B9) ^ {24'd0, id} ^ (word * 32'h0101_0101);
    end
    return value;
  endfunction

  // Pick a free read ID for a port
  function automatic int pick_read_id(int port);
    int id;
    for (int attempt = 0; attempt < 8; attempt++) begin
      unique case (port)
        RP_FG:
        id = ($urandom_range(0, 3) == 0) ? 8'h80 + $urandom_range(0, 15) : $urandom_range(0, 63);
        RP_FILL: id = 8'hC0 + $urandom_range(0, 7);
        RP_RING: id = 8'hC8;
        default: id = 8'hE0 + $urandom_range(0, 15);
      endcase
      if (!rd_busy[id]) return id;
    end
    return -1;
  endfunction

  // Expected consumer of a read beat
  function automatic expect_e read_route(id_t id);
    unique case (dn_rd_class(
        id
    ))
      DNC_FG_READ, DNC_RMW_READ, DNC_MIG: return EXP_DEC;
      DNC_META: return EXP_FILL;
      DNC_RING: return EXP_RING_R;
      default: return EXP_DROP;
    endcase
  endfunction

  // Expected consumer of a write response
  function automatic expect_e write_route(id_t id);
    unique case (dn_wr_class(
        id
    ))
      DNC_FG_WRITE, DNC_META: return EXP_META_B;
      DNC_RING: return EXP_RING_B;
      DNC_MIG: return EXP_MIG_B;
      default: return EXP_DROP;
    endcase
  endfunction

  // Random response code with some errors
  function automatic logic [1:0] pick_resp();
    int roll = $urandom_range(0, 99);
    if (roll < 6) return RESP_SLVERR;
    if (roll < 8) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Compare one read beat with its expectation
  function automatic void check_r_beat(expect_t expected, dn_r_t beat, string port);
    if (beat.id !== expected.id || beat.data !== expected.data || beat.resp !== expected.resp
        || beat.last !== expected.last || beat.ctx !== expected.ctx) begin
      fail($sformatf(
           "%s beat id %0h resp %0d last %0b differs from id %0h resp %0d last %0b",
           port,
           beat.id,
           beat.resp,
           beat.last,
           expected.id,
           expected.resp,
           expected.last
           ));
    end
  endfunction

  // Check the read outputs of the cycle that just ended
  function automatic void check_r(expect_t expected);
    expect_e seen;
    seen = EXP_NONE;
    if (dec_valid) seen = EXP_DEC;
    if (fill_r_valid) seen = EXP_FILL;
    if (ring_r_valid) seen = EXP_RING_R;
    if (int'(dec_valid) + int'(fill_r_valid) + int'(ring_r_valid) > 1)
      fail("read beat on two ports");
    if (expected.kind == EXP_DROP || expected.kind == EXP_NONE) begin
      if (seen != EXP_NONE) fail($sformatf("read beat id %0h should not be routed", expected.id));
      if (expected.kind == EXP_DROP)
        report_due[DN_REPORT_R] = '{valid: 1'b1, kind: ERR_UNMATCHED, addr: '0};
      return;
    end
    if (seen != expected.kind) begin
      fail($sformatf(
           "read id %0h routed to %s, expected %s", expected.id, seen.name(), expected.kind.name()
           ));
      return;
    end
    routed_reads++;
    if (expected.resp[1] && dn_rd_class(expected.id) inside {DNC_FG_READ, DNC_RMW_READ}) begin
      report_due[DN_REPORT_R] = '{
          valid: 1'b1,
          kind: ERR_FG_READ,
          addr: rd_record[expected.id].addr
      };
    end
    unique case (seen)
      EXP_DEC:  check_r_beat(expected, dec, "decompressor");
      EXP_FILL: check_r_beat(expected, fill_r, "fill");
      default:  check_r_beat(expected, ring_r, "ring");
    endcase
    if (expected.last) rd_busy[expected.id] = 1'b0;
  endfunction

  // Check the write-response outputs of the cycle that just ended
  function automatic void check_b(expect_t expected);
    expect_e seen;
    dn_b_t   beat;
    seen = EXP_NONE;
    if (meta_b_valid) begin
      seen = EXP_META_B;
      beat = meta_b;
    end
    if (ring_b_valid) begin
      seen = EXP_RING_B;
      beat = ring_b;
    end
    if (mig_b_valid) begin
      seen = EXP_MIG_B;
      beat = mig_b;
    end
    if (int'(meta_b_valid) + int'(ring_b_valid) + int'(mig_b_valid) > 1)
      fail("write response on two ports");
    if (expected.kind == EXP_DROP || expected.kind == EXP_NONE) begin
      if (seen != EXP_NONE)
        fail($sformatf("write response id %0h should not be routed", expected.id));
      if (expected.kind == EXP_DROP)
        report_due[DN_REPORT_B] = '{valid: 1'b1, kind: ERR_UNMATCHED, addr: '0};
      return;
    end
    if (seen != expected.kind) begin
      fail($sformatf(
           "write id %0h routed to %s, expected %s", expected.id, seen.name(), expected.kind.name()
           ));
      return;
    end
    routed_writes++;
    if (beat.id !== expected.id || beat.resp !== expected.resp) begin
      fail($sformatf(
           "write response id %0h resp %0d, expected id %0h resp %0d",
           beat.id,
           beat.resp,
           expected.id,
           expected.resp
           ));
    end
    wr_count[expected.id]--;
  endfunction

  // Compare a downstream W beat or AW with what the requesters sent
  function automatic void check_w_out();
    dn_w_t expected;
    if (awvalid && awready) begin
      if (aw_expect.size() == 0) begin
        fail("AW with no request behind it");
      end else begin
        expected = aw_expect.pop_front();
        if (awid !== expected.id || awaddr !== expected.addr || awlen !== 8'(expected.len)
            || awsize !== 3'd6 || awburst !== 2'b01) begin
          fail($sformatf(
               "AW id %0h addr %0h len %0d, expected id %0h addr %0h len %0d",
               awid,
               awaddr,
               awlen,
               expected.id,
               expected.addr,
               expected.len
               ));
        end
        slave_aw.push_back(awid);
      end
    end
    if (wvalid && wready) begin
      if (w_expect.size() == 0) begin
        fail("W beat with no request behind it");
      end else begin
        expected = w_expect.pop_front();
        if (wdata !== expected.data || wstrb !== expected.strb || wlast !== expected.last) begin
          fail($sformatf("W beat of id %0h differs", expected.id));
        end
        if (wlast) slave_w_done++;
      end
    end
  endfunction

  // Every unmatched response and foreground read error is reported in the cycle after it is
  // routed or dropped, on the channel it came in on
  function automatic void check_reports();
    for (int channel = 0; channel < DN_ERR_REPORTS; channel++) begin
      if (dropped[channel]) drops_seen++;
      if (err[channel].valid && err[channel].kind == ERR_UNMATCHED) unmatched_reports++;
      if (err[channel].valid && err[channel].kind == ERR_FG_READ) fg_error_reports++;
      if (err[channel].valid !== report_due[channel].valid
          || (err[channel].valid && (err[channel].kind !== report_due[channel].kind
                                     || err[channel].addr !== report_due[channel].addr))) begin
        fail($sformatf(
             "channel %0d report valid %0b kind %0d addr %0h, expected valid %0b kind %0d addr %0h",
             channel,
             err[channel].valid,
             err[channel].kind,
             err[channel].addr,
             report_due[channel].valid,
             report_due[channel].kind,
             report_due[channel].addr
             ));
      end
      if (dropped[channel] !== (report_due[channel].valid && report_due[channel].kind == ERR_UNMATCHED))
        fail($sformatf(
             "channel %0d drop flag %0b does not match its report", channel, dropped[channel]));
    end
    report_due = '0;
  endfunction

  // Record requests taken by the master
  function automatic void take_requests();
    // AR is busy in the cycle after a grant, and reads leave on AR in the order of their grants
    if (ar_granted && !arvalid) fail("read granted but AR empty in the next cycle");
    if (arvalid && arready) begin
      if (ar_order.size() == 0) begin
        fail($sformatf("AR ID %0h with no grant behind it", arid));
      end else begin
        if (arid !== ar_order[0].id || araddr !== ar_order[0].addr || arlen !== 8'(ar_order[0].len))
          fail($sformatf("AR ID %0h sent ahead of ID %0h, granted first", arid, ar_order[0].id));
        void'(ar_order.pop_front());
      end
    end
    ar_granted = 1'b0;
    for (int port = 0; port < READ_PORTS; port++) begin
      if (ar_valid[port] && ar_ready[port]) begin
        ar_granted = 1'b1;
        ar_order.push_back(ar_req[port]);
        if (arvalid && !arready) stalled_grants++;
        if (rd_busy[ar_req[port].id]) fail($sformatf("read ID %0h granted twice", ar_req[port].id));
        rd_busy[ar_req[port].id]   = 1'b1;
        rd_record[ar_req[port].id] = ar_req[port];
        if (port == RP_FG) fg_grants++;
        if (port == RP_MIG) mig_grants++;
      end
    end
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (w_valid[port] && w_ready[port]) begin
        w_expect.push_back(w_req[port]);
        if (!(port == WP_WB && wb_second)) begin
          aw_expect.push_back(w_req[port]);
          wr_count[w_req[port].id]++;
        end
        if (share_mode != 0 && port == WP_FG) fg_grants++;
        if (share_mode != 0 && port == WP_MIG) mig_grants++;
      end
    end
  endfunction

  // New read request for a port
  function automatic void drive_read(int port);
    int id;
    dn_ar_t request;
    if (ar_valid[port] && !ar_ready[port]) return;
    if (traffic_on == 0 || $urandom_range(0, 99) >= read_rate[port]) begin
      ar_valid[port] <= 1'b0;
      return;
    end
    id = pick_read_id(port);
    if (id < 0) begin
      ar_valid[port] <= 1'b0;
      return;
    end
    request.id   = id_t'(id);
    request.addr = {$urandom(), $urandom()} & 40'hFF_FFFF_FFC0;
    request.len  = (port == RP_FILL);
    request.ctx  = rd_ctx_t'($urandom());
    ar_valid[port] <= 1'b1;
    ar_req[port]   <= request;
  endfunction

  // New write beat for a port
  function automatic void drive_write(int port);
    dn_w_t beat;
    if (w_valid[port] && !w_ready[port]) return;
    if (port == WP_WB && wb_second) begin
      w_valid[port] <= 1'b1;
      w_req[port]   <= wb_next;
      return;
    end
    if (traffic_on == 0 || $urandom_range(0, 99) >= write_rate[port]) begin
      w_valid[port] <= 1'b0;
      return;
    end
    unique case (port)
      WP_FG:   beat.id = 8'h80 + 8'($urandom_range(0, 31));
      WP_WB:   beat.id = 8'hC0 + 8'($urandom_range(0, 7));
      WP_RING: beat.id = 8'hC8;
      default: beat.id = 8'hD0 + 8'($urandom_range(0, 1));
    endcase
    beat.addr = {$urandom(), $urandom()} & 40'hFF_FFFF_FFC0;
    beat.len  = (port == WP_WB);
    beat.last = (port != WP_WB);
    beat.data = line_data(beat.addr, 0, beat.id);
    beat.strb = {$urandom(), $urandom()};
    if (beat.strb == '0) beat.strb = 1;
    w_valid[port] <= 1'b1;
    w_req[port]   <= beat;
    if (port == WP_WB) begin
      wb_next = beat;
      wb_next.data = line_data(beat.addr, 1, beat.id);
      wb_next.last = 1'b1;
    end
  endfunction

  // Downstream read side of the memory model
  function automatic expect_t drive_r();
    expect_t expected;
    int pick;
    int candidates[$];
    expected.kind = EXP_NONE;
    rvalid <= 1'b0;
    for (int index = 0; index < rd_pend.size(); index++) begin
      if (rd_pend[index].stale) candidates.push_back(index);
    end
    if (candidates.size() == 0) begin
      for (int index = 0; index < rd_pend.size(); index++) begin
        if (rd_pend[index].due <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() != 0) begin
      pick = candidates[$urandom_range(0, candidates.size()-1)];
      expected.id = rd_pend[pick].id;
      expected.data = line_data(rd_pend[pick].addr, rd_pend[pick].beat, rd_pend[pick].id);
      expected.resp = pick_resp();
      expected.last = (rd_pend[pick].beats_left == 1);
      rvalid <= 1'b1;
      rid <= expected.id;
      rdata <= expected.data;
      rresp <= expected.resp;
      rlast <= expected.last;
      if (quiet_expected(1)) begin
        expected.kind = EXP_NONE;
      end else if (rd_pend[pick].stale) begin
        expected.kind = EXP_DROP;
        drops_injected++;
      end else begin
        expected.kind = read_route(expected.id);
        expected.ctx  = rd_record[expected.id].ctx;
      end
      rd_pend[pick].beats_left--;
      rd_pend[pick].beat++;
      if (rd_pend[pick].beats_left == 0) rd_pend.delete(pick);
    end else if (traffic_on != 0 && arvalid && !arready && $urandom_range(0, 99) < 20) begin
      // Stray response to the ID that waits in AR, which holds AR for the next cycle
      expected.id   = arid;
      expected.data = line_data('0, 1, expected.id);
      expected.resp = RESP_OKAY;
      expected.last = 1'b1;
      rvalid <= 1'b1;
      rid <= expected.id;
      rdata <= expected.data;
      rresp <= expected.resp;
      rlast <= 1'b1;
      hold_ar = 1'b1;
      expected.kind = quiet_expected(1) ? EXP_NONE : EXP_DROP;
      if (expected.kind == EXP_DROP) begin
        drops_injected++;
        early_strays++;
      end
    end else if (traffic_on != 0 && $urandom_range(0, 99) < stray_rate) begin
      // Stray response to an ID with nothing outstanding
      expected.id = ($urandom_range(0, 1) == 0) ? 8'h40 + 8'($urandom_range(0, 63)) :
          8'hD0 + 8'($urandom_range(0, 15));
      expected.data = line_data('0, 0, expected.id);
      expected.resp = RESP_OKAY;
      expected.last = 1'b1;
      rvalid <= 1'b1;
      rid <= expected.id;
      rdata <= expected.data;
      rresp <= expected.resp;
      rlast <= 1'b1;
      expected.kind = quiet_expected(1) ? EXP_NONE : EXP_DROP;
      if (expected.kind == EXP_DROP) drops_injected++;
    end
    return expected;
  endfunction

  // Downstream write-response side of the memory model
  function automatic expect_t drive_b();
    expect_t expected;
    int pick;
    int candidates[$];
    expected.kind = EXP_NONE;
    bvalid <= 1'b0;
    for (int index = 0; index < b_pend.size(); index++) begin
      if (b_pend[index].stale) candidates.push_back(index);
    end
    if (candidates.size() == 0) begin
      for (int index = 0; index < b_pend.size(); index++) begin
        if (b_pend[index].due <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() != 0) begin
      pick = candidates[$urandom_range(0, candidates.size()-1)];
      expected.id = b_pend[pick].id;
      expected.resp = pick_resp();
      bvalid <= 1'b1;
      bid <= expected.id;
      bresp <= expected.resp;
      if (quiet_expected(1)) begin
        expected.kind = EXP_NONE;
      end else if (b_pend[pick].stale) begin
        expected.kind = EXP_DROP;
        drops_injected++;
      end else begin
        expected.kind = write_route(expected.id);
      end
      b_pend.delete(pick);
    end else if (traffic_on != 0 && $urandom_range(0, 99) < stray_rate) begin
      expected.id = ($urandom_range(0, 1) == 0) ? 8'hA0 + 8'($urandom_range(0, 31)) :
          8'($urandom_range(0, 127));
      expected.resp = RESP_OKAY;
      bvalid <= 1'b1;
      bid <= expected.id;
      bresp <= expected.resp;
      expected.kind = quiet_expected(1) ? EXP_NONE : EXP_DROP;
      if (expected.kind == EXP_DROP) drops_injected++;
    end
    return expected;
  endfunction

  // True while the quiet period lasts at least margin more cycles
  function automatic logic quiet_expected(int margin);
    return (since_reset + margin < QUIET) || !rst_n;
  endfunction

  // Memory model: accept AR, AW and W, and schedule responses
  function automatic void slave_accept();
    rd_pend_t read;
    b_pend_t  write;
    if (arvalid && arready) begin
      read.id = arid;
      read.addr = araddr;
      read.beats_left = int'(arlen) + 1;
      read.beat = 0;
      read.stale = 1'b0;
      read.due = cycle + $urandom_range(2, MAX_LATENCY);
      if (arsize !== 3'd6 || arburst !== 2'b01) fail("AR size or burst wrong");
      if (arid !== rd_record[arid].id || araddr !== rd_record[arid].addr || arlen !== 8'(rd_record[arid].len)) begin
        fail($sformatf("AR id %0h addr %0h does not match its request", arid, araddr));
      end
      rd_pend.push_back(read);
    end
    while (slave_aw.size() != 0 && slave_w_done != 0) begin
      write.id = slave_aw.pop_front();
      write.stale = 1'b0;
      write.due = cycle + $urandom_range(2, MAX_LATENCY);
      slave_w_done--;
      b_pend.push_back(write);
    end
  endfunction

  // Epoch side: count reads in and out, and check the grace rule
  function automatic void epoch_step();
    if (epoch_gen !== gen_seen) begin
      if (epoch_gen !== 4'(gen_seen + 1'b1)) fail("epoch generation skipped");
      gen_total++;
    end
    gen_seen = epoch_gen;
    if (epoch_inc) epoch_reads.push_back('{epoch, gen_total});
    for (int port = 0; port < 2; port++) begin
      if (epoch_dec[port]) epoch_completed++;
    end
    epoch_inc <= 1'b0;
    epoch_dec <= '0;
    if (traffic_on != 0 && epoch_reads.size() < 200 && $urandom_range(0, 99) < 40)
      epoch_inc <= 1'b1;
    for (int port = 0; port < 2; port++) begin
      int pick;
      if (epoch_reads.size() != 0 && $urandom_range(0, 99) < 30) begin
        pick = $urandom_range(0, epoch_reads.size() - 1);
        // A read still running must not see the generation advance by two
        if (gen_total - epoch_reads[pick].gen > 1) begin
          fail($sformatf(
               "read of generation %0d still running at %0d", epoch_reads[pick].gen, gen_total));
        end
        epoch_dec[port] <= 1'b1;
        epoch_dec_epoch[port] <= epoch_reads[pick].epoch;
        epoch_reads.delete(pick);
      end
    end
  endfunction

  // Clear the model when the block is reset
  function automatic void model_reset();
    rd_busy = '0;
    for (int id = 0; id < 256; id++) wr_count[id] = 0;
    aw_expect.delete();
    w_expect.delete();
    slave_aw.delete();
    slave_w_done = 0;
    report_due = '0;
    // Drops still on their way to the counter are lost with the reset
    drops_injected = drops_seen;
    epoch_reads.delete();
    gen_total  = 0;
    gen_seen   = '0;
    wb_second  = 1'b0;
    ar_granted = 1'b0;
    ar_order.delete();
    // Responses still due arrive within the quiet period, as the controller must ensure
    foreach (rd_pend[index]) rd_pend[index].stale = 1'b1;
    foreach (b_pend[index]) b_pend[index].stale = 1'b1;
    ar_valid  <= '0;
    w_valid   <= '0;
    epoch_inc <= 1'b0;
    epoch_dec <= '0;
  endfunction

  // Main clocked model
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);

    if (!rst_n) begin
      if (arvalid || awvalid || wvalid) fail("valid driven in reset");
      if (rready || bready) fail("response ready in reset");
      since_reset = 0;
      model_reset();
      // Responses from before the reset stay scheduled
      void'(drive_r());
      void'(drive_b());
      r_stage[0].kind = EXP_NONE;
      r_stage[1].kind = EXP_NONE;
      b_stage[0].kind = EXP_NONE;
      b_stage[1].kind = EXP_NONE;
    end else begin
      // Quiet period and first-cycle readiness
      if (quiet !== (since_reset < QUIET))
        fail($sformatf("quiet %0b at %0d cycles after reset", quiet, since_reset));
      if (quiet && (ar_ready != '0 || w_ready != '0)) fail("requester ready in the quiet period");
      if (quiet && (arvalid || awvalid || wvalid)) fail("request issued in the quiet period");
      if (!rready || !bready) fail("response ready low after reset");
      if (since_reset + 2 >= QUIET) begin
        foreach (rd_pend[index])
        if (rd_pend[index].stale) fail("memory model late with a response from before reset");
        foreach (b_pend[index])
        if (b_pend[index].stale) fail("memory model late with a response from before reset");
      end

      // Outputs of the cycle that just ended
      check_reports();
      check_r(r_stage[1]);
      check_b(b_stage[1]);
      check_w_out();
      take_requests();
      if (w_valid[WP_WB] && w_ready[WP_WB]) wb_second = !wb_second;
      slave_accept();
      epoch_step();

      // Responses and new requests for the next cycle
      r_stage[1] = r_stage[0];
      b_stage[1] = b_stage[0];
      hold_ar = 1'b0;
      r_stage[0] = drive_r();
      b_stage[0] = drive_b();
      for (int port = 0; port < READ_PORTS; port++) drive_read(port);
      for (int port = 0; port < WRITE_PORTS; port++) drive_write(port);
      arready <= ($urandom_range(0, 99) < ready_rate) && !hold_ar;
      awready <= ($urandom_range(0, 99) < ready_rate);
      wready  <= ($urandom_range(0, 99) < ready_rate);
      since_reset++;
    end
  end

  // Hold the model still for a number of cycles
  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every request has its response
  task automatic drain();
    traffic_on = 0;
    run_cycles(4);
    while (rd_busy != '0 || rd_pend.size() != 0 || b_pend.size() != 0 || aw_expect.size() != 0
           || w_expect.size() != 0 || slave_aw.size() != 0) begin
      run_cycles(1);
    end
    run_cycles(8);
  endtask

  // Measure the migration share on the write channel with both requesters always waiting
  task automatic share_check(int share);
    int expected;
    mig_share  = 4'(share);
    traffic_on = 1;
    share_mode = 1;
    write_rate = '{100, 0, 0, 100};
    read_rate  = '{0, 0, 0, 0};
    run_cycles(20);
    fg_grants  = 0;
    mig_grants = 0;
    while (fg_grants + mig_grants < SHARE_GRANTS) run_cycles(1);
    expected = (share > 8 ? 8 : share) * SHARE_GRANTS / 8;
    $display("share %0d: migration took %0d of %0d grants", share, mig_grants,
             fg_grants + mig_grants);
    if (mig_grants < expected - 8 || mig_grants > expected + 8) begin
      fail($sformatf(
           "share %0d gave migration %0d of %0d grants", share, mig_grants, fg_grants + mig_grants
           ));
    end
    share_mode = 0;
    drain();
  endtask

  // Rewrite the migration share every few cycles while foreground and migration requests wait on
  // both channels
  task automatic share_rewrite(int changes);
    int values[4] = '{8, 0, 1, 2};
    traffic_on = 1;
    read_rate  = '{100, 0, 0, 100};
    write_rate = '{100, 0, 0, 100};
    fg_grants  = 0;
    mig_grants = 0;
    repeat (changes) begin
      mig_share <= 4'(values[$urandom_range(0, 3)]);
      run_cycles($urandom_range(1, 6));
    end
    $display("%0d share changes over %0d foreground and %0d migration grants", changes, fg_grants,
             mig_grants);
    if (fg_grants == 0 || mig_grants == 0) fail("share rewrite ran without contention");
    drain();
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    drops_injected = 0;
    drops_seen = 0;
    unmatched_reports = 0;
    fg_error_reports = 0;
    report_due = '0;
    routed_reads = 0;
    routed_writes = 0;
    traffic_on = 0;
    share_mode = 0;
    epoch_completed = 0;
    mig_share = 4'd2;
    ready_rate = 70;
    stray_rate = 3;
    early_strays = 0;
    hold_ar = 1'b0;
    ar_granted = 1'b0;
    read_rate = '{60, 20, 10, 30};
    write_rate = '{40, 15, 10, 30};
    rvalid = 1'b0;
    bvalid = 1'b0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    ar_valid = '0;
    w_valid = '0;
    epoch_inc = 1'b0;
    epoch_dec = '0;
    epoch_dec_epoch = '0;
    rst_n = 1'b0;
    run_cycles(4);
    rst_n <= 1'b1;

    $display("quiet period and random traffic");
    traffic_on = 1;
    run_cycles(3000);
    drain();
    $display("routed %0d read and %0d write responses", routed_reads, routed_writes);

    $display("reset in mid-traffic with responses still due");
    traffic_on = 1;
    run_cycles(500);
    rst_n <= 1'b0;
    run_cycles(3);
    rst_n <= 1'b1;
    run_cycles(2000);
    drain();

    // Resets of one edge, which change just after clock edges as a reset flop drives them, each
    // after the quiet period of the one before
    $display("resets of one edge in mid-traffic, with unmatched responses");
    traffic_on = 1;
    stray_rate = 30;
    for (int trial = 0; trial < 60; trial++) begin
      run_cycles(QUIET + $urandom_range(10, 100));
      rst_n <= 1'b0;
      run_cycles(1);
      rst_n <= 1'b1;
    end
    stray_rate = 3;
    run_cycles(1000);
    drain();

    $display("unmatched responses on both channels in every cycle");
    begin
      int drops_before;
      drops_before = drops_injected;
      traffic_on = 1;
      stray_rate = 100;
      read_rate = '{0, 0, 0, 0};
      write_rate = '{0, 0, 0, 0};
      run_cycles(60);
      stray_rate = 3;
      drain();
      if (drops_injected - drops_before < 100)
        fail($sformatf("flood sent only %0d unmatched responses", drops_injected - drops_before));
      read_rate  = '{60, 20, 10, 30};
      write_rate = '{40, 15, 10, 30};
    end

    $display("migration share on writes");
    share_check(0);
    share_check(3);
    share_check(8);
    share_check(12);

    $display("migration share rewritten under traffic");
    ready_rate = 100;
    share_rewrite(300);
    ready_rate = 70;
    share_rewrite(300);
    share_check(1);

    $display("foreground reads at one per cycle");
    mig_share  = 4'd2;
    ready_rate = 100;
    traffic_on = 1;
    read_rate  = '{100, 0, 0, 0};
    write_rate = '{100, 0, 0, 0};
    run_cycles(20);
    fg_grants = 0;
    run_cycles(200);
    $display("foreground took %0d read grants in 200 cycles", fg_grants);
    if (fg_grants < 195)
      fail($sformatf("foreground reads reached only %0d grants in 200 cycles", fg_grants));
    drain();
    ready_rate = 70;

    $display("foreground reads granted while AR stalls");
    ready_rate = 60;
    traffic_on = 1;
    read_rate  = '{100, 0, 0, 0};
    write_rate = '{0, 0, 0, 0};
    run_cycles(20);
    fg_grants = 0;
    stalled_grants = 0;
    run_cycles(400);
    $display("foreground took %0d read grants in 400 cycles, %0d of them with AR stalled",
             fg_grants, stalled_grants);
    if (stalled_grants == 0) fail("no read granted while AR stalled");
    if (fg_grants < 200) fail($sformatf("foreground reads reached only %0d grants", fg_grants));
    drain();
    ready_rate = 70;

    $display("idle slots go to migration");
    mig_share  = 4'd0;
    traffic_on = 1;
    read_rate  = '{0, 0, 0, 100};
    write_rate = '{0, 0, 0, 100};
    mig_grants = 0;
    run_cycles(200);
    if (mig_grants < 50) fail($sformatf("migration alone got only %0d read grants", mig_grants));
    drain();

    $display("epoch generation advances when idle");
    begin
      longint gen_start;
      gen_start = gen_total;
      run_cycles(10);
      if (gen_total < gen_start + 2) fail("epoch generation stuck while idle");
    end

    $display("drops %0d injected, %0d counted, %0d error reports", drops_injected, drops_seen,
             unmatched_reports);
    if (drops_seen != drops_injected) fail("dropped-response count wrong");
    $display("%0d foreground read error reports, %0d responses before their AR handshake",
             fg_error_reports, early_strays);
    if (early_strays == 0) fail("no response arrived while its request waited in AR");
    if (drops_injected == 0 || fg_error_reports == 0)
      fail("no unmatched response or read error exercised");
    if (unmatched_reports != drops_injected) fail("unmatched reports differ from the drops");
    if (epoch_completed == 0) fail("no read epoch exercised");
    if (routed_reads == 0 || routed_writes == 0) fail("no responses routed");

    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
