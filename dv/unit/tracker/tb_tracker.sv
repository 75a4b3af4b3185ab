// Transaction tracker testbench

module tb_tracker;
  import imc_pkg::*;

  parameter int unsigned READ_TRACKERS = 96;
  parameter int unsigned WRITE_TRACKERS = 48;
  localparam int unsigned PAGE_BITS = 24;
  localparam int unsigned PAGE_COUNT = 8;
  localparam int unsigned IDS = 4;
  localparam int unsigned COMP_LATENCY = 4;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam longint STALL_CYCLES = 20000;

  typedef logic [DATA_W-1:0] line_data_t;

  // Expected memory: every version of a line with the cycle it was created
  typedef struct {
    longint t;
    line_data_t data;
    strb_t known;
  } version_t;

  // One expected R beat
  typedef struct {
    longint la;
    longint t_lo;
    logic [1:0] resp;
    logic last;
  } rbeat_t;

  // One expected B
  typedef struct {
    logic [1:0] resp;
    int bnum;
  } bexp_t;

  // One W beat waiting for its line operation
  typedef struct {
    longint la;
    line_data_t data;
    strb_t strb;
    bit ok;
    int bnum;
  } wbeat_t;

  // One AXI burst
  typedef struct {
    logic write;
    int id;
    longint addr;
    int len;
    int size;
    int burst;
    int bnum;
  } txn_t;

  // Stub queues
  typedef struct {
    longint t;
    logic rmw;
    int tag;
    line_data_t data;
    logic error;
  } port_item_t;

  typedef struct {
    longint t;
    meta_rsp_t rsp;
    longint la;
    line_data_t data;
    logic data_error;
  } mrsp_item_t;

  typedef struct {
    longint t;
    int wtag;
    logic error;
  } wdone_item_t;

  typedef struct {
    longint t;
    comp_req_t req;
  } comp_item_t;

  typedef struct {
    int kind;
    int tag;
    int reason;
    int mshr;
    longint page;
    longint la;
    longint t_park;
  } park_t;

  typedef struct {
    longint t;
    int reason;
    int mshr;
    longint page;
    logic error;
  } event_t;

  logic clk;
  logic rst_n;
  longint cycle;

  // Upstream AXI
  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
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
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic enable;

  // Metadata cache, compressor and decompressor side
  logic lk_valid;
  meta_rd_req_t lk;
  logic lk_ready;
  logic mrsp_valid;
  meta_rsp_t mrsp;
  logic wdone_valid;
  meta_wdone_t wdone;
  wake_t wake;
  page_t probe_page;
  logic probe_base_valid;
  logic [BASE_IDX_W-1:0] probe_base_idx;
  logic comp_valid;
  comp_req_t comp;
  logic comp_ready;
  logic [1:0] rd_valid;
  logic [1:0][RTAG_W-1:0] rd_tag;
  data_t [1:0] rd_data;
  logic [1:0] rd_error;
  logic [1:0] rmw_valid;
  logic [1:0][WTAG_W-1:0] rmw_wtag;
  data_t [1:0] rmw_data;
  logic [1:0] rmw_error;
  logic rd_line;
  logic wr_line;

  imc_up_axi #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_awid(awid),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(awsize),
    .i_awburst(awburst),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .o_bid(bid),
    .o_bresp(bresp),
    .o_bvalid(bvalid),
    .i_bready(bready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arsize(arsize),
    .i_arburst(arburst),
    .i_arvalid(arvalid),
    .o_arready(arready),
    .o_rid(rid),
    .o_rdata(rdata),
    .o_rresp(rresp),
    .o_rlast(rlast),
    .o_rvalid(rvalid),
    .i_rready(rready),
    .i_enable(enable),
    .i_page_count(32'(PAGE_COUNT)),
    .o_lk_valid(lk_valid),
    .o_lk(lk),
    .i_lk_ready(lk_ready),
    .i_mrsp_valid(mrsp_valid),
    .i_mrsp(mrsp),
    .i_wdone_valid(wdone_valid),
    .i_wdone(wdone),
    .i_wake(wake),
    .o_probe_page(probe_page),
    .i_probe_base_valid(probe_base_valid),
    .i_probe_base_idx(probe_base_idx),
    .o_comp_valid(comp_valid),
    .o_comp(comp),
    .i_comp_ready(comp_ready),
    .i_rd_valid(rd_valid),
    .i_rd_tag(rd_tag),
    .i_rd_data(rd_data),
    .i_rd_error(rd_error),
    .i_rmw_valid(rmw_valid),
    .i_rmw_wtag(rmw_wtag),
    .i_rmw_data(rmw_data),
    .i_rmw_error(rmw_error),
    .o_rd_line(rd_line),
    .o_wr_line(wr_line)
  );

  // Header probe answer, a fixed function of the page
  assign probe_base_valid = probe_page[0];
  assign probe_base_idx   = probe_page[BASE_IDX_W:1];

  // Knobs of the running phase, in percent
  int p_park;
  int p_error;
  int p_partial;
  int p_hot;
  int p_oob;
  int p_zero_data;
  int ready_pct;
  int max_delay;
  int max_len;
  int phase_txns;
  bit hold_comp;
  bit early_fill_errors;
  int ar_pct;
  int aw_pct;
  int w_pct;
  bit single_beats;
  bit pair_hold;
  bit fixed_latency;
  int force_port;
  longint lk_cycle;
  longint rd_cycle[2];
  longint r_cycle;
  bit pair_fire;
  int issued_txns;
  string phase_name;

  // Expected model
  version_t hist[longint][$];
  bit tainted[longint];
  int rerr_line[longint];
  int wline_q[longint][$];
  bit burst_err[int];
  int burst_count;
  int aw_bnum;
  int werr_injected;
  rbeat_t rexp[IDS][$];
  bexp_t bexp[IDS][$];
  txn_t script_q[$];
  int rd_lines_expected;
  int wr_lines_expected;
  int rd_lines_seen;
  int wr_lines_seen;
  int r_beats;
  int b_count;
  int same_cycle_hits;
  int forward_checks;
  int burst_seen[2][3][7];
  int park_seen[3][6];
  int early_wakes;
  int fill_fails[3];
  int early_fails[3];
  int errors;

  // Write channel state
  txn_t wq[$];
  wbeat_t wcreate_q[$];
  int w_beat;
  longint ar_cycle;
  longint last_progress;

  // Stub state
  line_data_t smem[longint];
  port_item_t port_q[2][$];
  mrsp_item_t mrsp_q[$];
  mrsp_item_t next_mrsp;
  logic next_mrsp_valid;
  wdone_item_t wdone_q[$];
  comp_item_t comp_q[$];
  park_t parked[$];
  park_t replays[$];
  logic [3:0] lk_ready_history;
  event_t events[$];
  int lookups_la[longint];
  bit rd_busy[int];
  longint rd_busy_la[int];
  bit rmw_busy[int];
  longint rmw_busy_la[int];
  bit w_inflight[int];
  longint w_inflight_la[int];

  // Report a mismatch
  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Random line
  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // Address of beat k of a burst, from the AXI4 rules
  function automatic longint beat_addr(longint addr, int size, int len, int burst, int k);
    longint bytes;
    longint aligned;
    longint total;
    longint lower;
    longint next;
    bytes   = longint'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (k == 0 || burst == 0) return addr;
    if (burst == 2) begin
      total = bytes * (len + 1);
      lower = addr & ~(total - 1);
      next  = aligned + k * bytes;
      if (next >= lower + total) next -= total;
      return next;
    end
    return aligned + k * bytes;
  endfunction

  // Response of a beat that touches nothing, else OKAY
  function automatic logic [1:0] fixed_resp(longint addr);
    if (!enable) return RESP_SLVERR;
    if ((addr >> (12 + PAGE_BITS)) != 0) return RESP_DECERR;
    if (((addr >> 12) & ((longint'(1) << PAGE_BITS) - 1)) >= PAGE_COUNT) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Byte lanes of a beat
  function automatic strb_t beat_lanes(longint addr, int size);
    strb_t lanes;
    int low;
    int high;
    low   = int'(addr % 64);
    high  = int'((addr & ~((longint'(1) << size) - 1)) % 64) + (1 << size) - 1;
    lanes = '0;
    for (int b = low; b <= high; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  // Newest version of a line
  function automatic version_t newest(longint la);
    version_t initial_version;
    if (hist.exists(la) && hist[la].size() > 0) return hist[la][$];
    initial_version.t = -1;
    initial_version.data = '0;
    initial_version.known = '1;
    return initial_version;
  endfunction

  // Apply a write to the expected memory
  function automatic void model_write(longint la, line_data_t data, strb_t strb, longint t);
    version_t version;
    version = newest(la);
    if (!hist.exists(la)) hist[la].push_back(version);
    version.t = t;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) version.data[8*b+:8] = data[8*b+:8];
    end
    version.known = version.known | strb;
    hist[la].push_back(version);
  endfunction

  // Does a line match a version on the bytes the model knows
  function automatic bit version_matches(version_t version, line_data_t data);
    for (int b = 0; b < STRB_W; b++) begin
      if (version.known[b] && (version.data[8*b+:8] != data[8*b+:8])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A read created in [t_lo, t_hi] returns one of the versions current in that window
  function automatic bit read_ok(longint la, longint t_lo, longint t_hi, line_data_t data);
    version_t versions[$];
    if (tainted.exists(la)) return 1'b1;
    if (!hist.exists(la)) return data == '0;
    versions = hist[la];
    for (int i = 0; i < versions.size(); i++) begin
      if (versions[i].t > t_hi) break;
      if ((i + 1 < versions.size()) && (versions[i+1].t <= t_lo)) continue;
      if (version_matches(versions[i], data)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Make up the next burst
  function automatic txn_t make_txn(logic write);
    txn_t txn;
    longint page;
    longint line;
    longint bytes;
    int room;
    if (script_q.size() > 0) begin
      foreach (script_q[i]) begin
        if (script_q[i].write == write) begin
          txn = script_q[i];
          script_q.delete(i);
          return txn;
        end
      end
      txn.write = write;
      txn.len   = -1;
      return txn;
    end
    txn.write = write;
    txn.id = $urandom_range(IDS - 1);
    if ($urandom_range(99) < p_hot) begin
      page = $urandom_range(1);
      line = $urandom_range(7);
    end else begin
      page = $urandom_range(PAGE_COUNT - 1);
      line = $urandom_range(63);
    end
    if ($urandom_range(99) < p_oob) begin
      if ($urandom_range(1) == 0) page = PAGE_COUNT + $urandom_range(3);
      else page = page | (longint'(1) << (PAGE_BITS + $urandom_range(3)));
    end
    txn.size = ($urandom_range(2) == 0) ? $urandom_range(5) : 6;
    txn.burst = $urandom_range(2);
    bytes = longint'(1) << txn.size;
    txn.addr = (page << 12) | (line << 6) | longint'($urandom_range(63));
    if ((single_beats || $urandom_range(99) < 30) && txn.burst != 2) txn.burst = 3;
    if (single_beats) begin
      txn.size  = 6;
      txn.burst = 3;
      txn.addr  = txn.addr & ~longint'(63);
    end
    unique case (txn.burst)
      3: begin
        txn.burst = 1;
        txn.len   = 0;
      end
      0: txn.len = $urandom_range(max_len < 15 ? max_len : 15);
      1: begin
        txn.len = $urandom_range(max_len);
        if ($urandom_range(15) == 0) txn.len = $urandom_range(255);
        room = int'((4096 - ((txn.addr & ~(bytes - 1)) % 4096)) / bytes);
        // Most bursts keep to one page as AXI4 asks; the block also takes longer ones
        if (txn.len > room - 1 && $urandom_range(7) != 0) txn.len = room - 1;
      end
      default: begin
        txn.len  = (2 << $urandom_range(3)) - 1;
        txn.addr = txn.addr & ~(bytes - 1);
      end
    endcase
    return txn;
  endfunction

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
    if (rst_n && (cycle - last_progress > STALL_CYCLES)) begin
      $display(
          "waiting: wq %0d mrsp %0d wdone %0d comp %0d parked %0d ports %0d %0d R %0d %0d %0d %0d B %0d %0d %0d %0d",
          wq.size(), mrsp_q.size(), wdone_q.size(), comp_q.size(), parked.size(), port_q[0].size(),
          port_q[1].size(), rexp[0].size(), rexp[1].size(), rexp[2].size(), rexp[3].size(),
          bexp[0].size(), bexp[1].size(), bexp[2].size(), bexp[3].size());
      $fatal(1, "no progress for %0d cycles in phase %s", STALL_CYCLES, phase_name);
    end
  end

  // Input-to-output probe: between two edges, change every upstream input and check that no
  // upstream output moves, since each must follow registers alone. Reset and the forced
  // cycles around it are left out.
  bit probe_on;
  int probe_checks;
  int probe_idle_checks;

  always @(negedge clk) begin
    logic [ID_W-1:0] saved_awid;
    logic [ADDR_W-1:0] saved_awaddr;
    logic [7:0] saved_awlen;
    logic [2:0] saved_awsize;
    logic [1:0] saved_awburst;
    logic saved_awvalid;
    logic [DATA_W-1:0] saved_wdata;
    logic [STRB_W-1:0] saved_wstrb;
    logic saved_wlast;
    logic saved_wvalid;
    logic saved_bready;
    logic [ID_W-1:0] saved_arid;
    logic [ADDR_W-1:0] saved_araddr;
    logic [7:0] saved_arlen;
    logic [2:0] saved_arsize;
    logic [1:0] saved_arburst;
    logic saved_arvalid;
    logic saved_rready;
    logic [2:0] ready_before;
    logic [2:0] valid_before;
    logic [ID_W+ID_W+DATA_W+4:0] payload_before;
    logic [2:0] ready_after;
    logic [2:0] valid_after;
    logic [ID_W+ID_W+DATA_W+4:0] payload_after;
    bit idle;

    if (rst_n && probe_on) begin
      idle = !awvalid && !wvalid && !arvalid && !bvalid && !rvalid && wq.size() == 0
             && wcreate_q.size() == 0;

      // Save the inputs and the outputs
      saved_awid = awid;
      saved_awaddr = awaddr;
      saved_awlen = awlen;
      saved_awsize = awsize;
      saved_awburst = awburst;
      saved_awvalid = awvalid;
      saved_wdata = wdata;
      saved_wstrb = wstrb;
      saved_wlast = wlast;
      saved_wvalid = wvalid;
      saved_bready = bready;
      saved_arid = arid;
      saved_araddr = araddr;
      saved_arlen = arlen;
      saved_arsize = arsize;
      saved_arburst = arburst;
      saved_arvalid = arvalid;
      saved_rready = rready;
      ready_before = {awready, wready, arready};
      valid_before = {bvalid, rvalid, 1'b0};
      payload_before = {bid, bresp, rid, rdata, rresp, rlast};

      // Present a single-beat write address and flip every valid and ready, with new payloads
      awid = ID_W'($urandom_range(IDS - 1));
      awaddr = ADDR_W'(64 * $urandom_range(PAGE_COUNT * 64 - 1));
      awlen = 8'($urandom_range(1) ? 0 : $urandom_range(7));
      awsize = 3'd6;
      awburst = 2'd1;
      awvalid = !saved_awvalid;
      wdata = random_line();
      wstrb = strb_t'({$urandom, $urandom});
      wlast = !saved_wlast;
      wvalid = !saved_wvalid;
      bready = !saved_bready;
      arid = ID_W'($urandom_range(IDS - 1));
      araddr = ADDR_W'(64 * $urandom_range(PAGE_COUNT * 64 - 1));
      arlen = 8'($urandom_range(7));
      arsize = 3'($urandom_range(6));
      arburst = 2'($urandom_range(2));
      arvalid = !saved_arvalid;
      rready = !saved_rready;
      #0.1;
      ready_after = {awready, wready, arready};
      valid_after = {bvalid, rvalid, 1'b0};
      payload_after = {bid, bresp, rid, rdata, rresp, rlast};

      // Put the inputs back before the edge
      awid = saved_awid;
      awaddr = saved_awaddr;
      awlen = saved_awlen;
      awsize = saved_awsize;
      awburst = saved_awburst;
      awvalid = saved_awvalid;
      wdata = saved_wdata;
      wstrb = saved_wstrb;
      wlast = saved_wlast;
      wvalid = saved_wvalid;
      bready = saved_bready;
      arid = saved_arid;
      araddr = saved_araddr;
      arlen = saved_arlen;
      arsize = saved_arsize;
      arburst = saved_arburst;
      arvalid = saved_arvalid;
      rready = saved_rready;

      probe_checks++;
      if (idle) probe_idle_checks++;
      if (ready_after != ready_before) begin
        fail($sformatf(
             "AWREADY, WREADY, ARREADY moved from %03b to %03b with the inputs, between edges%s",
             ready_before,
             ready_after,
             idle ? ", nothing in flight" : ""
             ));
      end
      if (valid_after != valid_before) begin
        fail($sformatf(
             "BVALID, RVALID moved from %02b to %02b with the inputs, between edges",
             valid_before[2:1],
             valid_after[2:1]
             ));
      end
      if (payload_after != payload_before)
        fail("B or R payload moved with the inputs, between edges");
    end
  end

  // Upstream master and response checks
  always @(posedge clk) begin
    txn_t txn;
    longint addr;
    rbeat_t beat;
    bexp_t bx;
    version_t version;
    line_data_t data;
    strb_t strb;
    int id;
    bit ar_single;
    longint ar_la;
    wbeat_t wbeat;

    ar_single = 1'b0;
    ar_la = 0;

    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
    end else begin
      // AR accepted: expect its beats in ID order
      if (arvalid && arready) begin
        if (arburst < 3) burst_seen[0][arburst][arsize]++;
        for (int k = 0; k <= int'(arlen); k++) begin
          addr = beat_addr(longint'(araddr), int'(arsize), int'(arlen), int'(arburst), k);
          beat.la = addr >> 6;
          beat.t_lo = cycle + k;
          beat.resp = fixed_resp(addr);
          beat.last = (k == int'(arlen));
          if (beat.resp == RESP_OKAY) rd_lines_expected++;
          rexp[arid].push_back(beat);
        end
        if (arlen == 0) begin
          ar_single = 1'b1;
          ar_la = longint'(araddr) >> 6;
        end
        arvalid <= 1'b0;
        last_progress = cycle;
      end

      // AW accepted: expect one B
      if (awvalid && awready) begin
        if (awburst < 3) burst_seen[1][awburst][awsize]++;
        bx.resp = RESP_OKAY;
        bx.bnum = aw_bnum;
        for (int k = 0; k <= int'(awlen); k++) begin
          addr = beat_addr(longint'(awaddr), int'(awsize), int'(awlen), int'(awburst), k);
          if (fixed_resp(addr) == RESP_DECERR) bx.resp = RESP_DECERR;
          else if (fixed_resp(addr) == RESP_SLVERR && bx.resp == RESP_OKAY) bx.resp = RESP_SLVERR;
        end
        bexp[awid].push_back(bx);
        awvalid <= 1'b0;
        last_progress = cycle;
      end

      // W accepted: its line operation follows in this cycle or a later one
      if (wvalid && wready) begin
        txn = wq[0];
        addr = beat_addr(txn.addr, txn.size, txn.len, txn.burst, w_beat);
        wbeat.la = addr >> 6;
        wbeat.data = wdata;
        wbeat.strb = wstrb;
        wbeat.ok = (fixed_resp(addr) == RESP_OKAY);
        wbeat.bnum = txn.bnum;
        wcreate_q.push_back(wbeat);
        if (wlast != (w_beat == txn.len)) fail("testbench WLAST out of step");
        w_beat++;
        if (w_beat > txn.len) begin
          void'(wq.pop_front());
          w_beat = 0;
        end
        wvalid <= 1'b0;
        last_progress = cycle;
      end

      // Write line operation created: the line takes the oldest waiting W beat from this cycle.
      // The unit takes a W beat ahead of its burst's address, so creation is watched inside.
      if (u_dut.wr_alloc) begin
        if (wcreate_q.size() == 0) begin
          fail("write line operation created with no W beat accepted");
        end else begin
          wbeat = wcreate_q.pop_front();
          if (wbeat.ok) begin
            model_write(wbeat.la, wbeat.data, wbeat.strb, cycle);
            wline_q[wbeat.la].push_back(wbeat.bnum);
            wr_lines_expected++;
            if (ar_single && ar_la == wbeat.la) same_cycle_hits++;
          end
        end
      end

      // R beat: next expected beat of its ID
      if (rvalid && rready) begin
        r_cycle = cycle;
        id = int'(rid);
        r_beats++;
        last_progress = cycle;
        if (id >= IDS || rexp[id].size() == 0) begin
          fail($sformatf("R beat for ID %0d with nothing outstanding", id));
        end else begin
          beat = rexp[id].pop_front();
          if (rlast != beat.last)
            fail($sformatf("RLAST %0b, expected %0b on ID %0d", rlast, beat.last, id));
          if (beat.resp != RESP_OKAY) begin
            if (rresp != beat.resp)
              fail($sformatf("RRESP %0d, expected %0d for line %0h", rresp, beat.resp, beat.la));
            if (rdata != '0) fail("error beat with data");
          end else if (rresp == RESP_SLVERR) begin
            if (!rerr_line.exists(beat.la) || rerr_line[beat.la] == 0) begin
              fail($sformatf("SLVERR on line %0h without an injected error", beat.la));
            end else begin
              rerr_line[beat.la]--;
            end
            if (rdata != '0) fail("SLVERR beat with data");
          end else if (rresp != RESP_OKAY) begin
            fail($sformatf("RRESP %0d on line %0h", rresp, beat.la));
          end else begin
            if (!read_ok(beat.la, beat.t_lo, cycle, rdata)) begin
              version = newest(beat.la);
              fail($sformatf(
                   "read of line %0h created at %0d returned stale or wrong data (newest version from %0d)",
                   beat.la,
                   beat.t_lo,
                   version.t
                   ));
            end
            forward_checks++;
          end
        end
      end

      // B: next expected response of its ID
      if (bvalid && bready) begin
        id = int'(bid);
        b_count++;
        last_progress = cycle;
        if (id >= IDS || bexp[id].size() == 0) begin
          fail($sformatf("B for ID %0d with nothing outstanding", id));
        end else begin
          bx = bexp[id].pop_front();
          if (bx.resp == RESP_OKAY && burst_err.exists(bx.bnum)) bx.resp = RESP_SLVERR;
          if (bresp != bx.resp)
            fail($sformatf(
                 "BRESP %0d, expected %0d on ID %0d burst %0d", bresp, bx.resp, id, bx.bnum));
        end
      end

      // Present a W beat and a read of its line in one cycle
      if (pair_fire && (!arvalid || arready) && (!wvalid || wready) && wq.size() > 0) begin
        txn = make_txn(1'b0);
        arid <= ID_W'(txn.id);
        araddr <= ADDR_W'(txn.addr);
        arlen <= 8'(txn.len);
        arsize <= 3'(txn.size);
        arburst <= 2'(txn.burst);
        arvalid <= 1'b1;
        issued_txns++;
        txn  = wq[0];
        strb = beat_lanes(txn.addr, txn.size);
        if ($urandom_range(99) >= p_partial) strb = '1;
        wdata  <= random_line();
        wstrb  <= strb;
        wlast  <= 1'b1;
        wvalid <= 1'b1;
        pair_fire = 1'b0;
      end

      // Present the next AR
      if (!pair_hold && (!arvalid || arready)) begin
        if (issued_txns < phase_txns && $urandom_range(99) < ar_pct) begin
          txn = make_txn(1'b0);
          if (txn.len >= 0) begin
            arid <= ID_W'(txn.id);
            araddr <= ADDR_W'(txn.addr);
            arlen <= 8'(txn.len);
            arsize <= 3'(txn.size);
            arburst <= 2'(txn.burst);
            arvalid <= 1'b1;
            issued_txns++;
          end
        end
      end

      // Present the next AW; its W beats follow in order
      if (!awvalid || awready) begin
        if (issued_txns < phase_txns && wq.size() < 4 && $urandom_range(99) < aw_pct) begin
          txn = make_txn(1'b1);
          if (txn.len >= 0) begin
            awid <= ID_W'(txn.id);
            awaddr <= ADDR_W'(txn.addr);
            awlen <= 8'(txn.len);
            awsize <= 3'(txn.size);
            awburst <= 2'(txn.burst);
            awvalid <= 1'b1;
            txn.bnum = burst_count;
            aw_bnum  = burst_count;
            burst_count++;
            wq.push_back(txn);
            issued_txns++;
          end
        end
      end

      // Present the next W beat
      if (!pair_hold && (!wvalid || wready) && wq.size() > 0 && $urandom_range(99) < w_pct) begin
        txn  = wq[0];
        addr = beat_addr(txn.addr, txn.size, txn.len, txn.burst, w_beat);
        strb = beat_lanes(addr, txn.size);
        if ($urandom_range(99) < p_partial) begin
          strb = strb & strb_t'({$urandom, $urandom});
        end else if (txn.size != 6) begin
          strb = '0;
        end
        if (strb == '0 && $urandom_range(99) >= p_partial) strb = '1;
        data = random_line();
        if ($urandom_range(99) < p_zero_data) data = '0;
        wdata  <= data;
        wstrb  <= strb;
        wlast  <= (w_beat == txn.len);
        wvalid <= 1'b1;
      end

      rready <= ($urandom_range(99) < ready_pct);
      bready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Ordering check: no lookup of a line while a write to it is past the compressor
  function automatic void check_lookup_order(longint la);
    foreach (w_inflight[tag]) begin
      if (w_inflight[tag] && w_inflight_la[tag] == la) begin
        fail($sformatf("lookup of line %0h while write %0d to it is in flight", la, tag));
      end
    end
  endfunction

  // Ordering check: a write enters the compressor only after older same-line work
  function automatic void check_comp_order(longint la, int wtag);
    foreach (rd_busy[tag]) begin
      if (rd_busy[tag] && rd_busy_la[tag] == la) begin
        fail($sformatf(
             "write %0d to line %0h entered the compressor while read %0d waits for data",
             wtag,
             la,
             tag
             ));
      end
    end
    foreach (rmw_busy[tag]) begin
      if (rmw_busy[tag] && rmw_busy_la[tag] == la) begin
        fail($sformatf(
             "write %0d to line %0h entered the compressor while partial write %0d reads it",
             wtag,
             la,
             tag
             ));
      end
    end
    foreach (w_inflight[tag]) begin
      if (w_inflight[tag] && w_inflight_la[tag] == la) begin
        fail($sformatf(
             "write %0d to line %0h entered the compressor while write %0d is in flight",
             wtag,
             la,
             tag
             ));
      end
    end
  endfunction

  // Remember a woken lookup, which must go ahead of new lookups
  function automatic void note_replay(park_t op, longint woken);
    if (op.kind != LK_WRITE) begin
      op.t_park = woken;
      replays.push_back(op);
    end
  endfunction

  // A replayed lookup leaves the list; a new lookup may not pass a replay that waited long
  function automatic void check_replay_order(int kind, int tag);
    bit found;
    found = 1'b0;
    foreach (replays[i]) begin
      if (!found && replays[i].kind == kind && replays[i].tag == tag) begin
        replays.delete(i);
        found = 1'b1;
        break;
      end
    end
    if (!found && (lk_ready_history == 4'b1111)) begin
      foreach (replays[i]) begin
        if (replays[i].t_park <= cycle - 4) begin
          fail($sformatf(
               "new lookup of kind %0d tag %0d went ahead of the replay of kind %0d tag %0d",
               kind,
               tag,
               replays[i].kind,
               replays[i].tag
               ));
          break;
        end
      end
    end
  endfunction

  // A parked operation comes back only after its wake event
  function automatic void check_not_parked(int kind, int tag);
    foreach (parked[i]) begin
      if (parked[i].kind == kind && parked[i].tag == tag) begin
        fail($sformatf("operation of kind %0d tag %0d replayed before its wake event", kind, tag));
      end
    end
  endfunction

  // Account for a failed read or write of a line
  function automatic void read_failed(longint la);
    if (rerr_line.exists(la)) rerr_line[la]++;
    else rerr_line[la] = 1;
  endfunction

  // Final outcome of the oldest open write to a line; writes to one line finish in order
  function automatic void write_final(longint la, bit error);
    int bnum;
    if (!wline_q.exists(la) || wline_q[la].size() == 0) begin
      fail($sformatf("write outcome for line %0h with no write open", la));
    end else begin
      bnum = wline_q[la].pop_front();
      if (error) burst_err[bnum] = 1'b1;
    end
  endfunction

  function automatic void write_failed(longint la, bit taint);
    write_final(la, 1'b1);
    werr_injected++;
    if (taint) tainted[la] = 1'b1;
  endfunction

  // Answer an accepted lookup
  function automatic void take_lookup(meta_rd_req_t req);
    mrsp_item_t item;
    longint la;
    int roll;
    int tag;
    la  = (longint'(req.page) << 6) | longint'(req.line);
    tag = int'(req.tag);
    if (req.kind == LK_READ) begin
      if (lookups_la.exists(la)) lookups_la[la]++;
      else lookups_la[la] = 1;
    end
    check_lookup_order(la);
    check_not_parked(int'(req.kind), tag);
    check_replay_order(int'(req.kind), tag);
    if (req.kind == LK_READ) begin
      rd_busy[tag] = 1'b1;
      rd_busy_la[tag] = la;
    end else if (req.kind == LK_RMW) begin
      rmw_busy[tag] = 1'b1;
      rmw_busy_la[tag] = la;
    end else begin
      fail("lookup of kind LK_WRITE");
    end
    item.t = cycle + 1 + (fixed_latency ? 0 : $urandom_range(3));
    item.la = la;
    item.rsp = '0;
    item.rsp.kind = req.kind;
    item.rsp.tag = req.tag;
    item.data = smem.exists(la) ? smem[la] : '0;
    item.data_error = 1'b0;
    roll = $urandom_range(99);
    if (roll < p_park) begin
      item.rsp.status = MRSP_PARK;
    end else if (roll < p_park + p_error) begin
      item.rsp.status = MRSP_ERROR;
    end else if (item.data == '0 && !fixed_latency && $urandom_range(1) == 0) begin
      item.rsp.status = MRSP_ZERO;
    end else begin
      item.rsp.status = MRSP_ISSUED;
      item.data_error = ($urandom_range(99) < p_error);
    end
    mrsp_q.push_back(item);
  endfunction

  // Place a compressed write
  function automatic void take_write(comp_req_t req);
    mrsp_item_t item;
    longint la;
    int roll;
    la = (longint'(req.page) << 6) | longint'(req.line);
    item.t = cycle + 1 + (fixed_latency ? 0 : $urandom_range(3));
    item.la = la;
    item.rsp = '0;
    item.rsp.kind = LK_WRITE;
    item.rsp.tag = req.tag;
    item.data = req.data;
    item.data_error = 1'b0;
    roll = $urandom_range(99);
    if (roll < p_park) begin
      item.rsp.status = MRSP_PARK;
    end else if (roll < p_park + p_error) begin
      item.rsp.status = MRSP_ERROR;
    end else if (req.data == '0 && $urandom_range(1) == 0) begin
      item.rsp.status = MRSP_DONE;
    end else begin
      item.rsp.status = MRSP_ISSUED;
      item.data_error = ($urandom_range(99) < p_error);
    end
    mrsp_q.push_back(item);
  endfunction

  // Put a wake event on the schedule
  function automatic void schedule(longint t, int reason, int mshr, longint page, logic error);
    event_t ev;
    ev.t = t;
    ev.reason = reason;
    ev.mshr = mshr;
    ev.page = page;
    ev.error = error;
    events.push_back(ev);
  endfunction

  // A fill with an error ends every operation it wakes
  function automatic void wake_failed(park_t op);
    fill_fails[op.kind]++;
    if (op.kind == LK_READ) begin
      rd_busy[op.tag] = 1'b0;
      read_failed(op.la);
    end else if (op.kind == LK_RMW) begin
      rmw_busy[op.tag] = 1'b0;
      write_failed(op.la, 1'b1);
    end else begin
      w_inflight[op.tag] = 1'b0;
      write_failed(op.la, 1'b1);
    end
  endfunction

  // Metadata cache, compressor and decompressor stubs
  always @(posedge clk) begin
    wake_t ev_now;
    bit fill_taken;
    bit unlock_taken;
    bit fill_error;
    int fill_mshr;
    longint unlock_page;
    port_item_t pitem;
    mrsp_item_t item;
    wdone_item_t witem;
    comp_item_t citem;
    park_t op;
    event_t ev;
    int offset;
    int remaining;
    bit hit;
    longint la;

    if (!rst_n) begin
      lk_ready <= 1'b0;
      comp_ready <= 1'b0;
      mrsp_valid <= 1'b0;
      wdone_valid <= 1'b0;
      wake <= '0;
      rd_valid <= '0;
      rmw_valid <= '0;
      next_mrsp_valid = 1'b0;
    end else begin
      // Lookup accepted
      lk_ready_history = {lk_ready_history[2:0], lk_ready};
      if (lk_valid && lk_ready) begin
        lk_cycle = cycle;
        take_lookup(lk);
      end
      for (int p = 0; p < 2; p++) begin
        if (rd_valid[p]) rd_cycle[p] = cycle;
      end

      // Compressor accepted a write
      if (comp_valid && comp_ready) begin
        la = (longint'(comp.page) << 6) | longint'(comp.line);
        if (comp.src != SRC_FG) fail("compressor request not from the foreground");
        if (comp.base_valid != comp.page[0] || comp.base_idx != comp.page[BASE_IDX_W:1]) begin
          fail("compressor request without the probed base");
        end
        check_not_parked(LK_WRITE, int'(comp.tag));
        if (!w_inflight.exists(int'(comp.tag)) || !w_inflight[int'(comp.tag)]) begin
          check_comp_order(la, int'(comp.tag));
          w_inflight[int'(comp.tag)] = 1'b1;
          w_inflight_la[int'(comp.tag)] = la;
        end
        citem.t   = cycle + COMP_LATENCY;
        citem.req = comp;
        comp_q.push_back(citem);
      end

      // Compressor output to slot placement, one a cycle
      if (comp_q.size() > 0 && comp_q[0].t <= cycle) begin
        citem = comp_q.pop_front();
        take_write(citem.req);
      end

      // Drive the answer chosen last cycle and apply its effects
      mrsp_valid <= next_mrsp_valid;
      mrsp <= next_mrsp.rsp;
      if (next_mrsp_valid) begin
        item = next_mrsp;
        if (item.rsp.kind == LK_WRITE) begin
          if (item.rsp.status == MRSP_ISSUED) begin
            smem[item.la] = item.data;
            witem.t = cycle + 2 + $urandom_range(max_delay);
            witem.wtag = int'(item.rsp.tag);
            witem.error = item.data_error;
            if (item.data_error) write_failed(item.la, 1'b0);
            else write_final(item.la, 1'b0);
            wdone_q.push_back(witem);
          end else if (item.rsp.status == MRSP_DONE) begin
            smem[item.la] = item.data;
            w_inflight[int'(item.rsp.tag)] = 1'b0;
            write_final(item.la, 1'b0);
          end else if (item.rsp.status == MRSP_ERROR) begin
            w_inflight[int'(item.rsp.tag)] = 1'b0;
            write_failed(item.la, 1'b1);
          end
        end else if (item.rsp.status == MRSP_ISSUED) begin
          pitem.t = cycle + 1 + (fixed_latency ? 0 : $urandom_range(max_delay));
          pitem.rmw = (item.rsp.kind == LK_RMW);
          pitem.tag = int'(item.rsp.tag);
          pitem.data = item.data;
          pitem.error = item.data_error;
          if (item.data_error) begin
            if (pitem.rmw) write_failed(item.la, 1'b1);
            else read_failed(item.la);
          end
          port_q[(force_port>=0)?force_port : $urandom_range(1)].push_back(pitem);
        end else if (item.rsp.status != MRSP_PARK) begin
          if (item.rsp.kind == LK_READ) begin
            rd_busy[int'(item.rsp.tag)] = 1'b0;
            if (item.rsp.status == MRSP_ERROR) read_failed(item.la);
          end else begin
            rmw_busy[int'(item.rsp.tag)] = 1'b0;
            if (item.rsp.status == MRSP_ERROR) write_failed(item.la, 1'b1);
          end
        end
      end

      // Choose the answer of the next cycle; a park may see its wake one cycle early
      next_mrsp_valid = 1'b0;
      if (mrsp_q.size() > 0 && mrsp_q[0].t <= cycle + 1 && (fixed_latency || $urandom_range(
              99
          ) < 85)) begin
        next_mrsp = mrsp_q.pop_front();
        next_mrsp_valid = 1'b1;
        if (next_mrsp.rsp.status == MRSP_PARK) begin
          op.kind = int'(next_mrsp.rsp.kind);
          op.tag = int'(next_mrsp.rsp.tag);
          op.reason = early_fill_errors ? PARK_MSHR_FILL : $urandom_range(5);
          op.mshr = $urandom_range(7);
          op.page = next_mrsp.la >> 6;
          op.la = next_mrsp.la;
          op.t_park = cycle + 1;
          next_mrsp.rsp.reason = 3'(op.reason);
          next_mrsp.rsp.mshr = 3'(op.mshr);
          park_seen[op.kind][op.reason]++;
          if (op.reason == PARK_REPLAY) begin
            note_replay(op, op.t_park);
          end else begin
            parked.push_back(op);
            offset = $urandom_range(9);
            if (offset < 2) offset = offset - 1;
            else offset = $urandom_range(30);
            if (early_fill_errors) offset = $urandom_range(1) - 1;
            if (offset < 1) early_wakes++;
            schedule(cycle + 1 + offset, op.reason, op.mshr, op.page,
                     (op.reason == PARK_MSHR_FILL) && (early_fill_errors || ($urandom_range(99
                     ) < p_error)));
          end
        end
      end

      // Gather this cycle's wake events; one fill and one unlock a cycle
      ev_now = '0;
      fill_taken = 1'b0;
      unlock_taken = 1'b0;
      fill_error = 1'b0;
      fill_mshr = 0;
      unlock_page = 0;
      foreach (events[i]) begin
        if (events[i].t <= cycle) begin
          unique case (events[i].reason)
            PARK_MSHR_FILL: begin
              if (!fill_taken || fill_mshr == events[i].mshr) begin
                fill_taken  = 1'b1;
                fill_mshr   = events[i].mshr;
                fill_error  = fill_error || events[i].error;
                events[i].t = -1;
              end else begin
                events[i].t = cycle + 1;
              end
            end
            PARK_LOCK: begin
              if (!unlock_taken || unlock_page == events[i].page) begin
                unlock_taken = 1'b1;
                unlock_page  = events[i].page;
                events[i].t  = -1;
              end else begin
                events[i].t = cycle + 1;
              end
            end
            PARK_MSHR_FREE: begin
              ev_now.mshr_free = 1'b1;
              events[i].t = -1;
            end
            PARK_WAY_FREE: begin
              ev_now.way_free = 1'b1;
              events[i].t = -1;
            end
            default: begin
              ev_now.chunk_refill = 1'b1;
              events[i].t = -1;
            end
          endcase
        end
      end
      remaining = 0;
      foreach (events[i]) begin
        if (events[i].t >= 0) begin
          events[remaining] = events[i];
          remaining++;
        end
      end
      while (events.size() > remaining) void'(events.pop_back());

      // Occasional events that wake nothing in particular
      if (p_park > 0 && $urandom_range(99) < 3) ev_now.mshr_free = 1'b1;
      if (p_park > 0 && $urandom_range(99) < 3) ev_now.chunk_refill = 1'b1;
      if (p_park > 0 && !unlock_taken && $urandom_range(99) < 3) begin
        unlock_taken = 1'b1;
        unlock_page  = $urandom_range(PAGE_COUNT - 1);
      end
      if (p_park > 0 && !fill_taken && $urandom_range(99) < 3) begin
        fill_taken = 1'b1;
        fill_mshr  = $urandom_range(7);
      end
      ev_now.fill = fill_taken;
      ev_now.fill_mshr = 3'(fill_mshr);
      ev_now.fill_error = fill_taken && fill_error;
      ev_now.unlock = unlock_taken;
      ev_now.unlock_page = page_t'(unlock_page);
      wake <= ev_now;

      // Resolve parked operations against the events of this cycle
      remaining = 0;
      foreach (parked[i]) begin
        op  = parked[i];
        hit = 1'b0;
        if (op.t_park <= cycle + 1) begin
          unique case (op.reason)
            PARK_MSHR_FILL: hit = ev_now.fill && (int'(ev_now.fill_mshr) == op.mshr);
            PARK_MSHR_FREE: hit = ev_now.mshr_free;
            PARK_WAY_FREE: hit = ev_now.way_free;
            PARK_LOCK: hit = ev_now.unlock && (longint'(ev_now.unlock_page) == op.page);
            default: hit = ev_now.chunk_refill;
          endcase
        end
        if (hit && op.reason == PARK_MSHR_FILL && ev_now.fill_error) begin
          wake_failed(op);
          if (op.t_park >= cycle) early_fails[op.kind]++;
        end else if (hit) begin
          note_replay(op, (op.t_park > cycle) ? op.t_park : cycle);
        end
        if (!hit) begin
          parked[remaining] = op;
          remaining++;
        end
      end
      while (parked.size() > remaining) void'(parked.pop_back());

      // Decompressor ports
      for (int p = 0; p < 2; p++) begin
        rd_valid[p]  <= 1'b0;
        rmw_valid[p] <= 1'b0;
        if (port_q[p].size() > 0 && port_q[p][0].t <= cycle) begin
          pitem = port_q[p].pop_front();
          if (pitem.rmw) begin
            rmw_valid[p] <= 1'b1;
            rmw_wtag[p]  <= WTAG_W'(pitem.tag);
            rmw_data[p]  <= pitem.data;
            rmw_error[p] <= pitem.error;
            rmw_busy[pitem.tag] = 1'b0;
          end else begin
            rd_valid[p] <= 1'b1;
            rd_tag[p]   <= RTAG_W'(pitem.tag);
            rd_data[p]  <= pitem.data;
            rd_error[p] <= pitem.error;
            rd_busy[pitem.tag] = 1'b0;
          end
        end
      end

      // Write completions
      wdone_valid <= 1'b0;
      if (wdone_q.size() > 0 && wdone_q[0].t <= cycle) begin
        witem = wdone_q.pop_front();
        wdone_valid <= 1'b1;
        wdone.wtag  <= WTAG_W'(witem.wtag);
        wdone.error <= witem.error;
        w_inflight[witem.wtag] = 1'b0;
      end

      lk_ready   <= ($urandom_range(99) < ready_pct);
      comp_ready <= !hold_comp && ($urandom_range(99) < ready_pct);
    end
  end

  // Settle every outstanding operation
  task automatic drain();
    int idle;
    int busy;
    idle = 0;
    while (idle < 200) begin
      @(posedge clk);
      busy = wq.size() + mrsp_q.size() + wdone_q.size() + comp_q.size() + parked.size()
             + port_q[0].size() + port_q[1].size() + int'(next_mrsp_valid);
      for (int i = 0; i < IDS; i++) busy += rexp[i].size() + bexp[i].size();
      if (issued_txns < phase_txns || busy != 0 || awvalid || arvalid) idle = 0;
      else idle++;
    end
  endtask

  // Run one random phase
  task automatic run_phase(string name, int txns, int park, int error, int partial, int hot,
                           int oob, int ready, int delay, int len);
    phase_name = name;
    p_park = park;
    p_error = error;
    p_partial = partial;
    p_hot = hot;
    p_oob = oob;
    ready_pct = ready;
    max_delay = delay;
    max_len = len;
    p_zero_data = 10;
    phase_txns = txns;
    issued_txns = 0;
    $display("phase %s: %0d bursts", name, txns);
    drain();
    $display("phase %s: done at cycle %0d, %0d R beats, %0d B, %0d same-cycle read-write hits",
             name, cycle, r_beats, b_count, same_cycle_hits);
  endtask

  // Every injected read error surfaced once, every write finished, counters agree
  task automatic check_settled();
    foreach (rerr_line[la]) begin
      if (rerr_line[la] != 0)
        fail($sformatf("%0d injected read errors on line %0h never surfaced", rerr_line[la], la));
    end
    foreach (wline_q[la]) begin
      if (wline_q[la].size() != 0)
        fail($sformatf("%0d writes to line %0h never finished", wline_q[la].size(), la));
    end
    if (rd_lines_seen != rd_lines_expected) begin
      fail($sformatf("read line counter %0d, expected %0d", rd_lines_seen, rd_lines_expected));
    end
    if (wr_lines_seen != wr_lines_expected) begin
      fail($sformatf("write line counter %0d, expected %0d", wr_lines_seen, wr_lines_expected));
    end
  endtask

  // Compare the stub memory with the expected memory
  task automatic check_memory();
    version_t version;
    line_data_t data;
    int lines;
    lines = 0;
    foreach (hist[la]) begin
      if (!tainted.exists(la)) begin
        version = newest(la);
        data = smem.exists(la) ? smem[la] : '0;
        if (!version_matches(version, data))
          fail($sformatf("memory of line %0h differs from the model", la));
        lines++;
      end
    end
    $display("memory check: %0d lines compared", lines);
  endtask

  // Round-robin arbiter on its own: the grant is the first request above the last grant
  localparam int unsigned ARB_N = 6;

  logic [ARB_N-1:0] arb_req;
  logic arb_advance;
  logic arb_any;
  logic [$clog2(ARB_N)-1:0] arb_idx;
  logic [ARB_N-1:0] arb_grant;
  int arb_last;
  int arb_checks;

  imc_up_arb #(
    .N(ARB_N)
  ) u_arb_check (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_req(arb_req),
    .i_advance(arb_advance),
    .o_any(arb_any),
    .o_idx(arb_idx),
    .o_grant(arb_grant)
  );

  always @(posedge clk) begin
    int expected;
    if (!rst_n) begin
      arb_last = -1;
      arb_req <= '0;
      arb_advance <= 1'b0;
    end else begin
      expected = -1;
      for (int i = arb_last + 1; i < ARB_N; i++) begin
        if (expected < 0 && arb_req[i]) expected = i;
      end
      for (int i = 0; i < ARB_N; i++) begin
        if (expected < 0 && arb_req[i]) expected = i;
      end
      if (arb_any != (arb_req != '0)) fail("arbiter any out of step with its requests");
      if (expected >= 0 && (int'(arb_idx) != expected || arb_grant != ARB_N'(1) << expected)) begin
        fail($sformatf("arbiter granted %0d, expected %0d after %0d", arb_idx, expected, arb_last));
      end
      if (arb_advance && expected >= 0) arb_last = expected;
      arb_checks++;
      arb_req <= ($urandom_range(2) == 0) ? '0 : ARB_N'($urandom);
      arb_advance <= ($urandom_range(1) == 1);
    end
  end

  // Counter pulses
  always @(posedge clk) begin
    if (rst_n && rd_line) rd_lines_seen++;
    if (rst_n && wr_line) wr_lines_seen++;
  end

  // Directed: a read behind a write still in the compressor takes the merged line without a lookup
  task automatic directed_forward(bit partial);
    txn_t txn;
    longint la;
    int lookups_before;
    int beats_before;
    int lines_before;
    phase_name = partial ? "forward partial" : "forward full";
    la = (longint'(1) << 6) | (partial ? 6 : 5);
    p_park = 0;
    p_error = 0;
    p_partial = partial ? 100 : 0;
    p_zero_data = 0;
    ready_pct = 100;
    max_delay = 4;
    hold_comp = 1'b1;

    // Write first and wait for its W beat
    txn.write = 1'b1;
    txn.id = 0;
    txn.addr = la << 6;
    txn.len = 0;
    txn.size = partial ? 3 : 6;
    txn.burst = 1;
    script_q.push_back(txn);
    lines_before = wr_lines_expected;
    phase_txns   = 1;
    issued_txns  = 0;
    while (wr_lines_expected == lines_before) @(posedge clk);
    repeat (2) @(posedge clk);

    // Then the read, answered while the compressor holds the write
    lookups_before = lookups_la.exists(la) ? lookups_la[la] : 0;
    beats_before = r_beats;
    txn.write = 1'b0;
    txn.id = 1;
    txn.size = 6;
    script_q.push_back(txn);
    phase_txns = 2;
    while (r_beats == beats_before && cycle - last_progress < 2000) @(posedge clk);
    if (r_beats == beats_before) fail("read behind a held write got no data");
    if (comp_q.size() != 0) fail("write reached the compressor before the forward check");
    if ((lookups_la.exists(la) ? lookups_la[la] : 0) != lookups_before) begin
      fail("read behind a write looked the line up instead of forwarding");
    end
    hold_comp = 1'b0;
    drain();
    $display("phase %s: read of line %0h forwarded", phase_name, la);
  endtask

  // Directed: bursts at the edges of pages and of the address space, every type and size.
  // An INCR burst runs on into the next page, WRAP stays in its window and FIXED keeps its
  // address, each beat answered for its own address.
  task automatic directed_page_cross();
    txn_t txn;
    longint bytes;
    longint page_end;
    int count;
    phase_name = "page crossing";
    p_park = 10;
    p_error = 0;
    p_partial = 50;
    p_zero_data = 10;
    ready_pct = 80;
    max_delay = 10;
    count = 0;
    for (int dir = 0; dir < 2; dir++) begin
      for (int size = 0; size < 7; size++) begin
        bytes = longint'(1) << size;
        txn.write = dir[0];
        txn.size = size;

        // Cross from one page into the next, from an unaligned start
        for (int edge_case = 0; edge_case < 3; edge_case++) begin
          unique case (edge_case)
            0: page_end = longint'(3) << 12;
            1: page_end = longint'(PAGE_COUNT) << 12;
            default: page_end = longint'(1) << ADDR_W;
          endcase
          txn.id = $urandom_range(IDS - 1);
          txn.burst = 1;
          txn.len = 3 + $urandom_range(4);
          txn.addr = page_end - 2 * bytes + ((size > 0) ? 1 : 0);
          if (size == 6) txn.len = 2 + $urandom_range(70);
          script_q.push_back(txn);
          count++;
        end

        // Wrap inside the last window of a page, starting in its middle
        for (int wrap_len = 1; wrap_len < 16; wrap_len = 2 * wrap_len + 1) begin
          txn.id = $urandom_range(IDS - 1);
          txn.burst = 2;
          txn.len = wrap_len;
          txn.addr = (longint'(4) << 12) - bytes * (wrap_len + 1) + bytes * ((wrap_len + 1) / 2);
          script_q.push_back(txn);
          count++;
        end

        // Hold one unaligned address for several beats
        txn.id = $urandom_range(IDS - 1);
        txn.burst = 0;
        txn.len = 1 + $urandom_range(6);
        txn.addr = (longint'(5) << 12) + 64 * $urandom_range(63) + ((size < 6) ? bytes - 1 : 0);
        script_q.push_back(txn);
        count++;
      end
    end
    $display("phase %s: %0d bursts", phase_name, count);
    phase_txns  = count;
    issued_txns = 0;
    drain();
    $display("phase %s: done at cycle %0d, %0d R beats, %0d B", phase_name, cycle, r_beats,
             b_count);
  endtask

  // Directed: a read and a write to one line created in the same cycle, write first
  task automatic directed_same_cycle(int rounds);
    txn_t txn;
    longint la;
    int hits_before;
    phase_name = "same cycle";
    hits_before = same_cycle_hits;
    p_park = 10;
    p_error = 0;
    p_partial = 50;
    ready_pct = 100;
    max_delay = 10;
    for (int round = 0; round < rounds; round++) begin
      la = (longint'($urandom_range(1)) << 6) | longint'($urandom_range(7));
      hold_comp = ($urandom_range(1) == 0);
      pair_hold = 1'b1;
      txn.write = 1'b1;
      txn.id = $urandom_range(IDS - 1);
      txn.addr = (la << 6) | longint'($urandom_range(63));
      txn.len = 0;
      txn.size = $urandom_range(6);
      txn.burst = 1;
      script_q.push_back(txn);
      txn.write = 1'b0;
      txn.id = $urandom_range(IDS - 1);
      txn.addr = la << 6;
      txn.size = 6;
      script_q.push_back(txn);
      phase_txns  = 1;
      issued_txns = 0;
      while (!(awvalid && awready)) @(posedge clk);
      @(posedge clk);
      phase_txns = 2;
      pair_fire  = 1'b1;
      while (pair_fire) @(posedge clk);
      repeat (20) @(posedge clk);
      hold_comp = 1'b0;
      pair_hold = 1'b0;
      drain();
    end
    $display("phase same cycle: %0d of %0d pairs created in one cycle",
             same_cycle_hits - hits_before, rounds);
    if (same_cycle_hits - hits_before != rounds)
      fail("a directed read and write were not created in one cycle");
  endtask

  // Forget everything in flight; reset loses the flat space, so both memories start at zero
  task automatic flush_all();
    phase_txns = issued_txns;
    hist.delete();
    smem.delete();
    tainted.delete();
    rerr_line.delete();
    wline_q.delete();
    burst_err.delete();
    for (int i = 0; i < IDS; i++) begin
      rexp[i].delete();
      bexp[i].delete();
    end
    script_q.delete();
    wq.delete();
    wcreate_q.delete();
    w_beat = 0;
    port_q[0].delete();
    port_q[1].delete();
    mrsp_q.delete();
    next_mrsp_valid = 1'b0;
    wdone_q.delete();
    comp_q.delete();
    parked.delete();
    replays.delete();
    events.delete();
    rd_busy.delete();
    rmw_busy.delete();
    w_inflight.delete();
    rd_lines_expected = 0;
    wr_lines_expected = 0;
    rd_lines_seen = 0;
    wr_lines_seen = 0;
  endtask

  // Directed: lookup one cycle after AR, R one cycle after the line returns on either port
  task automatic directed_latency();
    txn_t txn;
    int   beats_before;
    phase_name = "latency";
    p_park = 0;
    p_error = 0;
    p_partial = 0;
    ready_pct = 100;
    max_delay = 0;
    fixed_latency = 1'b1;
    for (int port = 0; port < 2; port++) begin
      force_port = port;
      txn.write = 1'b0;
      txn.id = 2;
      txn.addr = (longint'(3) << 12) | (longint'(9 + port) << 6);
      txn.len = 0;
      txn.size = 6;
      txn.burst = 1;
      script_q.push_back(txn);
      beats_before = r_beats;
      phase_txns   = 1;
      issued_txns  = 0;
      while (!(arvalid && arready)) @(posedge clk);
      ar_cycle = cycle;
      while (r_beats == beats_before) @(posedge clk);
      $display("phase latency: port %0d, AR at %0d, lookup at %0d, line at %0d, R at %0d", port,
               ar_cycle, lk_cycle, rd_cycle[port], r_cycle);
      if (lk_cycle != ar_cycle + 1) fail("lookup not presented in the cycle after AR");
      if (r_cycle != rd_cycle[port] + 1)
        fail($sformatf("line on port %0d not on R the next cycle", port));
      drain();
    end
    fixed_latency = 1'b0;
    force_port = -1;
  endtask

  // Measured: line operations per cycle with single-beat traffic, 2:1 reads to writes,
  // no backpressure and stubs that answer at once
  task automatic measure_throughput();
    longint start_cycle;
    longint elapsed;
    int lines_before;
    int lines;
    real rate;
    phase_name = "throughput";
    p_park = 0;
    p_error = 0;
    p_partial = 0;
    p_hot = 0;
    p_oob = 0;
    p_zero_data = 0;
    ready_pct = 100;
    max_delay = 0;
    max_len = 0;
    fixed_latency = 1'b1;
    single_beats = 1'b1;
    ar_pct = 100;
    aw_pct = 50;
    w_pct = 100;
    phase_txns = 3000;
    issued_txns = 0;
    lines_before = rd_lines_expected + wr_lines_expected;
    start_cycle = cycle;
    drain();
    lines = rd_lines_expected + wr_lines_expected - lines_before;
    elapsed = last_progress - start_cycle;
    rate = real'(lines) / real'(elapsed);
    $display(
        "phase throughput: %0d line operations from the first request to the last response in %0d cycles, %0.3f per cycle",
        lines, elapsed, rate);
    if (rate < 0.9) fail($sformatf("throughput %0.3f lines per cycle, below 0.9", rate));
    fixed_latency = 1'b0;
    single_beats = 1'b0;
    ar_pct = 60;
    aw_pct = 40;
    w_pct = 80;
  endtask

  // Directed: upstream accepts nothing in reset and accepts in the first cycle after it
  task automatic directed_reset_accept(bit mid_traffic);
    bit   seen;
    txn_t txn;
    if (mid_traffic) begin
      phase_name = "reset in traffic";
      p_park = 20;
      p_error = 5;
      p_partial = 30;
      p_hot = 60;
      p_oob = 5;
      ready_pct = 70;
      max_delay = 20;
      max_len = 7;
      phase_txns = 1000000;
      issued_txns = 0;
      repeat (400 + $urandom_range(400)) @(posedge clk);
      $display("phase reset in traffic: reset at cycle %0d with %0d bursts issued", cycle,
               issued_txns);
    end
    phase_name = "reset";
    probe_on   = 1'b0;
    @(negedge clk);
    rst_n  = 1'b0;
    enable = 1'b0;
    @(posedge clk);
    flush_all();
    @(negedge clk);
    force arvalid = 1'b1;
    force araddr = '0;
    force arlen = '0;
    force arsize = 3'd6;
    force arburst = 2'd1;
    force arid = '0;
    txn.write = 1'b1;
    txn.id = 0;
    txn.addr = 64;
    txn.len = 0;
    txn.size = 6;
    txn.burst = 1;
    txn.bnum = burst_count;
    aw_bnum = burst_count;
    burst_count++;
    wq.push_back(txn);
    force awvalid = 1'b1;
    force awaddr = ADDR_W'(txn.addr);
    force awlen = '0;
    force awsize = 3'd6;
    force awburst = 2'd1;
    force awid = '0;
    force wvalid = 1'b1;
    force wdata = '0;
    force wstrb = '1;
    force wlast = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (arready || awready || wready) fail("ready asserted in reset");
    end
    rst_n = 1'b1;
    #0.1;
    seen = arready && awready && wready;
    @(posedge clk);
    release arvalid;
    release araddr;
    release arlen;
    release arsize;
    release arburst;
    release arid;
    release awvalid;
    release awaddr;
    release awlen;
    release awsize;
    release awburst;
    release awid;
    release wvalid;
    release wdata;
    release wstrb;
    release wlast;
    probe_on = 1'b1;
    if (!seen) fail("AR, AW or W not accepted in the first cycle after reset");
    $display("phase reset: AR, AW and W accepted in the first cycle after reset");
  endtask

  // Directed: resets of one edge in traffic, and a read offered through the reset edge that
  // another read replaces in the first cycle after it. The reset changes just after clock edges,
  // as a reset flop drives it. The fabric's master and the units around the slave drop what they
  // hold with it, and ENABLE clears with it as the registers do.
  task automatic directed_short_reset();
    phase_name = "reset of one edge";
    p_park = 20;
    p_error = 5;
    p_partial = 30;
    p_hot = 60;
    p_oob = 5;
    ready_pct = 40;
    max_delay = 20;
    max_len = 7;
    for (int trial = 0; trial < 6; trial++) begin
      enable = 1'b1;
      phase_txns = 1000000;
      issued_txns = 0;
      repeat (200 + $urandom_range(400)) @(posedge clk);
      probe_on = 1'b0;
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n  <= 1'b1;
      enable <= 1'b0;
      flush_all();
      repeat (10) @(posedge clk);
      probe_on = 1'b1;
    end
    $display("phase reset of one edge: six resets in traffic, at cycle %0d", cycle);

    probe_on = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    force arvalid = 1'b1;
    force araddr = ADDR_W'(64);
    force arlen = '0;
    force arsize = 3'd6;
    force arburst = 2'd1;
    force arid = '0;
    @(posedge clk);
    rst_n <= 1'b1;
    flush_all();
    force araddr = ADDR_W'(128);
    @(posedge clk);
    release arvalid;
    release araddr;
    release arlen;
    release arsize;
    release arburst;
    release arid;
    probe_on = 1'b1;
    $display("phase reset of one edge: read replaced in the first cycle after the reset");
  endtask

  initial begin
    cycle = 0;
    last_progress = 0;
    errors = 0;
    probe_on = 1'b0;
    probe_checks = 0;
    probe_idle_checks = 0;
    enable = 1'b0;
    w_beat = 0;
    burst_count = 0;
    aw_bnum = 0;
    werr_injected = 0;
    phase_txns = 0;
    issued_txns = 0;
    p_park = 0;
    p_error = 0;
    ready_pct = 100;
    max_delay = 4;
    phase_name = "start";
    hold_comp = 1'b0;
    early_fill_errors = 1'b0;
    lk_ready_history = '0;
    ar_pct = 60;
    aw_pct = 40;
    w_pct = 80;
    single_beats = 1'b0;
    pair_hold = 1'b0;
    pair_fire = 1'b0;
    fixed_latency = 1'b0;
    force_port = -1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);

    // Accept in the first cycle after reset, disabled
    directed_reset_accept(1'b0);
    drain();

    // Disabled: every beat gets SLVERR
    run_phase("disabled", 60, 0, 0, 30, 50, 10, 80, 8, 7);

    enable = 1'b1;
    run_phase("full writes and reads", 600, 0, 0, 0, 60, 0, 90, 10, 7);
    directed_forward(1'b0);
    directed_forward(1'b1);
    directed_same_cycle(20);
    directed_latency();
    measure_throughput();
    run_phase("partial writes", 600, 0, 0, 40, 60, 0, 80, 10, 7);
    run_phase("out of range", 300, 0, 0, 20, 40, 30, 80, 10, 15);
    directed_page_cross();
    run_phase("parks and wakes", 800, 25, 0, 30, 60, 5, 70, 20, 7);
    run_phase("errors", 800, 10, 8, 30, 60, 5, 70, 20, 7);
    run_phase("backpressure", 600, 10, 2, 30, 70, 5, 30, 40, 15);
    run_phase("fill errors", 1000, 40, 25, 40, 60, 0, 80, 10, 3);

    // Every park fails on a fill error in its own cycle or the one before
    early_fill_errors = 1'b1;
    run_phase("fill errors at park", 300, 20, 0, 50, 60, 0, 90, 10, 3);
    early_fill_errors = 1'b0;
    check_memory();
    check_settled();

    // Reset in mid-traffic, then an access in the first cycle after it
    directed_reset_accept(1'b1);
    drain();
    enable = 1'b1;
    run_phase("after reset", 400, 10, 2, 30, 60, 5, 70, 20, 7);
    check_memory();

    // Resets of one edge, then traffic to check
    directed_short_reset();
    drain();
    enable = 1'b1;
    run_phase("after resets of one edge", 400, 10, 2, 30, 60, 5, 70, 20, 7);
    check_memory();

    check_settled();
    if (same_cycle_hits == 0) fail("no read and write to one line were created in the same cycle");
    if (arb_checks == 0) fail("arbiter check never ran");
    $display("input-to-output probe: %0d cycles checked, %0d of them with nothing in flight",
             probe_checks, probe_idle_checks);
    if (probe_idle_checks == 0) fail("input-to-output probe never ran with nothing in flight");

    // Every burst type and size in both directions, every park reason for every kind
    for (int dir = 0; dir < 2; dir++) begin
      for (int burst = 0; burst < 3; burst++) begin
        for (int size = 0; size < 7; size++) begin
          if (burst_seen[dir][burst][size] == 0) begin
            fail($sformatf(
                 "no %s burst of type %0d and size %0d", dir ? "write" : "read", burst, size));
          end
        end
      end
    end
    for (int kind = 0; kind < 3; kind++) begin
      for (int reason = 0; reason < 6; reason++) begin
        if (park_seen[kind][reason] == 0)
          fail($sformatf("no park of kind %0d for reason %0d", kind, reason));
      end
    end
    if (early_wakes == 0) fail("no wake in the park cycle or the cycle before");
    for (int kind = 0; kind < 3; kind++) begin
      if (fill_fails[kind] == 0)
        fail($sformatf("no operation of kind %0d failed by a fill error", kind));
      if (early_fails[kind] == 0) begin
        fail($sformatf(
             "no operation of kind %0d failed by a fill error in its park cycle or the one before",
             kind
             ));
      end
    end
    $display(
        "failed fills: %0d reads, %0d partial writes, %0d writes (%0d, %0d, %0d early); %0d early wakes",
        fill_fails[LK_READ], fill_fails[LK_RMW], fill_fails[LK_WRITE], early_fails[LK_READ],
        early_fails[LK_RMW], early_fails[LK_WRITE], early_wakes);

    $display("checked %0d R beats, %0d B, %0d data checks, %0d write errors injected", r_beats,
             b_count, forward_checks, werr_injected);
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
