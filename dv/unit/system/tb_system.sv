// Top-level smoke test for the RTL and the netlist

module tb_system;

  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LATENCY = 12;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned PAGES = 16;
  localparam int unsigned POOL_BASE = 'h2000;
  localparam int unsigned POOL_COUNT = 96;
  localparam int unsigned LINES = 48;

  // Register map, from the specification's register table
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_META_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h028;
  localparam logic [11:0] REG_RING_ENTRIES = 12'h030;
  localparam logic [11:0] REG_PAGE_COUNT = 12'h034;
  localparam logic [11:0] REG_RESERVE = 12'h038;
  localparam logic [11:0] REG_CMD = 12'h060;
  localparam logic [11:0] REG_CMD_DONE = 12'h068;
  localparam logic [11:0] REG_CMD_ERROR = 12'h06C;
  localparam logic [11:0] REG_INIT_FIRST = 12'h080;
  localparam logic [11:0] REG_INIT_COUNT = 12'h084;
  localparam logic [11:0] REG_POOL_BASE = 12'h088;
  localparam logic [11:0] REG_POOL_COUNT = 12'h08C;
  localparam logic [11:0] REG_ERR_STATUS = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h494D_4301;
  localparam int unsigned CMD_INIT = 0;
  localparam int unsigned CMD_POOL_ADD = 1;
  localparam int unsigned STATUS_QUIET = 2;

  typedef logic [DATA_W-1:0] line_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned failures;

  // Upstream AXI4
  logic [7:0] up_awid;
  logic [39:0] up_awaddr;
  logic up_awvalid;
  logic up_awready;
  line_t up_wdata;
  logic [STRB_W-1:0] up_wstrb;
  logic up_wvalid;
  logic up_wready;
  logic [7:0] up_bid;
  logic [1:0] up_bresp;
  logic up_bvalid;
  logic [7:0] up_arid;
  logic [39:0] up_araddr;
  logic up_arvalid;
  logic up_arready;
  logic [7:0] up_rid;
  line_t up_rdata;
  logic [1:0] up_rresp;
  logic up_rlast;
  logic up_rvalid;

  // Downstream AXI4
  logic [7:0] dn_awid;
  logic [39:0] dn_awaddr;
  logic [7:0] dn_awlen;
  logic dn_awvalid;
  line_t dn_wdata;
  logic [STRB_W-1:0] dn_wstrb;
  logic dn_wlast;
  logic dn_wvalid;
  logic [7:0] dn_bid;
  logic [1:0] dn_bresp;
  logic dn_bvalid;
  logic dn_bready;
  logic [7:0] dn_arid;
  logic [39:0] dn_araddr;
  logic [7:0] dn_arlen;
  logic dn_arvalid;
  logic [7:0] dn_rid;
  line_t dn_rdata;
  logic [1:0] dn_rresp;
  logic dn_rlast;
  logic dn_rvalid;
  logic dn_rready;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  imc_top u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_up_awid(up_awid),
    .i_up_awaddr(up_awaddr),
    .i_up_awlen(8'd0),
    .i_up_awsize(3'd6),
    .i_up_awburst(2'd1),
    .i_up_awlock(1'b0),
    .i_up_awcache(4'd0),
    .i_up_awprot(3'd0),
    .i_up_awqos(4'd0),
    .i_up_awvalid(up_awvalid),
    .o_up_awready(up_awready),
    .i_up_wdata(up_wdata),
    .i_up_wstrb(up_wstrb),
    .i_up_wlast(1'b1),
    .i_up_wvalid(up_wvalid),
    .o_up_wready(up_wready),
    .o_up_bid(up_bid),
    .o_up_bresp(up_bresp),
    .o_up_bvalid(up_bvalid),
    .i_up_bready(1'b1),
    .i_up_arid(up_arid),
    .i_up_araddr(up_araddr),
    .i_up_arlen(8'd0),
    .i_up_arsize(3'd6),
    .i_up_arburst(2'd1),
    .i_up_arlock(1'b0),
    .i_up_arcache(4'd0),
    .i_up_arprot(3'd0),
    .i_up_arqos(4'd0),
    .i_up_arvalid(up_arvalid),
    .o_up_arready(up_arready),
    .o_up_rid(up_rid),
    .o_up_rdata(up_rdata),
    .o_up_rresp(up_rresp),
    .o_up_rlast(up_rlast),
    .o_up_rvalid(up_rvalid),
    .i_up_rready(1'b1),
    .o_dn_awid(dn_awid),
    .o_dn_awaddr(dn_awaddr),
    .o_dn_awlen(dn_awlen),
    .o_dn_awsize(),
    .o_dn_awburst(),
    .o_dn_awlock(),
    .o_dn_awcache(),
    .o_dn_awprot(),
    .o_dn_awqos(),
    .o_dn_awvalid(dn_awvalid),
    .i_dn_awready(1'b1),
    .o_dn_wdata(dn_wdata),
    .o_dn_wstrb(dn_wstrb),
    .o_dn_wlast(dn_wlast),
    .o_dn_wvalid(dn_wvalid),
    .i_dn_wready(1'b1),
    .i_dn_bid(dn_bid),
    .i_dn_bresp(dn_bresp),
    .i_dn_bvalid(dn_bvalid),
    .o_dn_bready(dn_bready),
    .o_dn_arid(dn_arid),
    .o_dn_araddr(dn_araddr),
    .o_dn_arlen(dn_arlen),
    .o_dn_arsize(),
    .o_dn_arburst(),
    .o_dn_arlock(),
    .o_dn_arcache(),
    .o_dn_arprot(),
    .o_dn_arqos(),
    .o_dn_arvalid(dn_arvalid),
    .i_dn_arready(1'b1),
    .i_dn_rid(dn_rid),
    .i_dn_rdata(dn_rdata),
    .i_dn_rresp(dn_rresp),
    .i_dn_rlast(dn_rlast),
    .i_dn_rvalid(dn_rvalid),
    .o_dn_rready(dn_rready),
    .i_apb_psel(apb_psel),
    .i_apb_penable(apb_penable),
    .i_apb_pwrite(apb_pwrite),
    .i_apb_paddr(apb_paddr),
    .i_apb_pwdata(apb_pwdata),
    .i_apb_pstrb(4'hF),
    .i_apb_pprot(3'd0),
    .o_apb_prdata(apb_prdata),
    .o_apb_pready(apb_pready),
    .o_apb_pslverr(apb_pslverr),
    .o_irq(irq)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // DRAM: 64-byte lines, fixed latency, responses in order of their requests
  line_t dram[logic [33:0]];

  typedef struct {
    logic [7:0] id;
    logic [33:0] line;
    int unsigned beats;
    int unsigned due;
  } dn_read_t;

  typedef struct {
    logic [7:0] id;
    int unsigned due;
  } dn_write_t;

  dn_read_t read_queue[$];
  dn_write_t write_queue[$];
  dn_read_t aw_queue[$];
  int unsigned r_beat;

  function automatic line_t dram_line(logic [33:0] line);
    if (dram.exists(line)) return dram[line];
    return {16{line[31:0] ^ 32'hA5A5_0F0F}};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      aw_queue.delete();
      r_beat <= 0;
    end else begin
      // Take requests
      if (dn_arvalid) read_queue.push_back('{dn_arid, dn_araddr[39:6], dn_arlen + 1, cycle + LATENCY});
      if (dn_awvalid) aw_queue.push_back('{dn_awid, dn_awaddr[39:6], dn_awlen + 1, 0});

      // Write each beat, and answer after its last
      if (dn_wvalid) begin
        line_t merged;
        if (aw_queue.size() == 0) $fatal(1, "downstream W beat without an AW");
        merged = dram_line(aw_queue[0].line);
        for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
          if (dn_wstrb[byte_index]) merged[8*byte_index+:8] = dn_wdata[8*byte_index+:8];
        end
        dram[aw_queue[0].line] = merged;
        aw_queue[0].line++;
        aw_queue[0].beats--;
        if (aw_queue[0].beats == 0) begin
          if (!dn_wlast) $fatal(1, "downstream WLAST missing");
          write_queue.push_back('{aw_queue[0].id, cycle + LATENCY});
          void'(aw_queue.pop_front());
        end
      end

      // Retire the responses that were taken
      if (dn_rvalid && dn_rready) begin
        if (r_beat + 1 == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end
      if (dn_bvalid && dn_bready) void'(write_queue.pop_front());
    end
  end

  // Drive the response channels from the queue heads
  always_comb begin
    dn_rvalid = 1'b0;
    dn_rid = '0;
    dn_rdata = '0;
    dn_rresp = 2'd0;
    dn_rlast = 1'b0;
    if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
      dn_rvalid = 1'b1;
      dn_rid = read_queue[0].id;
      dn_rdata = dram_line(read_queue[0].line + 34'(r_beat));
      dn_rlast = (r_beat + 1 == read_queue[0].beats);
    end
    dn_bvalid = (write_queue.size() != 0) && (write_queue[0].due <= cycle);
    dn_bid = (write_queue.size() != 0) ? write_queue[0].id : '0;
    dn_bresp = 2'd0;
  end

  // APB accesses, one at a time
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = data;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    read_data = apb_prdata;
    if (apb_pslverr) begin
      failures++;
      $error("APB access to %h answered PSLVERR", address);
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, address, data, unused);
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, '0, data);
  endtask

  // Start a command and wait for its CMD_DONE bit
  task automatic run_command(input int unsigned bit_index, input string name);
    logic [31:0] done;
    logic [31:0] error;
    reg_write(REG_CMD_DONE, 32'(1) << bit_index);
    reg_write(REG_CMD_ERROR, 32'(1) << bit_index);
    reg_write(REG_CMD, 32'(1) << bit_index);
    do begin
      repeat (8) @(posedge clk);
      reg_read(REG_CMD_DONE, done);
      reg_read(REG_CMD_ERROR, error);
    end while (!done[bit_index] && !error[bit_index]);
    if (error[bit_index]) begin
      failures++;
      $error("%s failed", name);
    end
    $display("cycle %0d: %s done", cycle, name);
  endtask

  // Upstream single-beat line writes and reads
  task automatic up_write(input logic [39:0] address, input line_t data, input logic [STRB_W-1:0] strobes);
    @(negedge clk);
    up_awid = 8'(address[13:6]);
    up_awaddr = address;
    up_awvalid = 1'b1;
    up_wdata = data;
    up_wstrb = strobes;
    up_wvalid = 1'b1;
    fork
      begin
        do @(posedge clk); while (!up_awready);
        @(negedge clk) up_awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!up_wready);
        @(negedge clk) up_wvalid = 1'b0;
      end
    join
    do @(posedge clk); while (!up_bvalid);
    if (up_bresp != 2'd0) begin
      failures++;
      $error("write to %h answered %0d", address, up_bresp);
    end
  endtask

  task automatic up_read(input logic [39:0] address, output line_t data);
    @(negedge clk);
    up_arid = 8'(address[13:6]);
    up_araddr = address;
    up_arvalid = 1'b1;
    do @(posedge clk); while (!up_arready);
    @(negedge clk) up_arvalid = 1'b0;
    do @(posedge clk); while (!up_rvalid);
    data = up_rdata;
    if (up_rresp != 2'd0 || !up_rlast) begin
      failures++;
      $error("read of %h answered %0d, last %b", address, up_rresp, up_rlast);
    end
  endtask

  // Line contents of every encoding class: zero, repeated, small deltas, random
  function automatic line_t pattern(int unsigned index);
    line_t data;
    case (index % 4)
      0: data = '0;
      1: data = {8{$urandom(), $urandom()}};
      2: begin
        automatic logic [63:0] base = {$urandom(), $urandom()};
        for (int unsigned element = 0; element < 8; element++) begin
          data[64*element+:64] = base + 64'($urandom_range(0, 100));
        end
      end
      default: for (int unsigned word = 0; word < 16; word++) data[32*word+:32] = $urandom();
    endcase
    return data;
  endfunction

  // Flat memory of the lines written, the expected values
  line_t expected[int unsigned];

  initial begin
    logic [31:0] value;
    line_t data;
    logic [39:0] address;
    failures = 0;
    cycle = 0;
    up_awvalid = 1'b0;
    up_wvalid = 1'b0;
    up_arvalid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // Reset
    rst_n = 1'b0;
    repeat (16) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    reg_read(REG_ID, value);
    if (value != ID_VALUE) begin
      failures++;
      $error("ID reads %h", value);
    end

    // Wait for the quiet period, then bring the block up
    do reg_read(REG_STATUS, value); while (value[STATUS_QUIET]);
    reg_write(REG_META_BASE_LO, 32'h0010_0000);
    reg_write(REG_RING_BASE_LO, 32'h0020_0000);
    reg_write(REG_RING_ENTRIES, 1024);
    reg_write(REG_PAGE_COUNT, PAGES);
    reg_write(REG_RESERVE, 8);
    reg_write(REG_INIT_FIRST, 0);
    reg_write(REG_INIT_COUNT, PAGES);
    run_command(CMD_INIT, "INIT");
    reg_write(REG_POOL_BASE, POOL_BASE);
    reg_write(REG_POOL_COUNT, POOL_COUNT);
    run_command(CMD_POOL_ADD, "POOL_ADD");
    reg_write(REG_CTRL, 1);

    // Write lines of every class over four pages, some of them twice
    for (int unsigned index = 0; index < LINES; index++) begin
      automatic int unsigned line = (index * 7) % 256;
      data = pattern(index);
      up_write(40'(line) << 6, data, '1);
      expected[line] = data;
    end
    for (int unsigned index = 0; index < LINES / 4; index++) begin
      automatic int unsigned line = (index * 21) % 256;
      data = pattern(index + 1);
      up_write(40'(line) << 6, data, '1);
      expected[line] = data;
    end
    $display("cycle %0d: %0d lines written", cycle, expected.size());

    // Read every written line and some untouched ones, which INIT left zero
    for (int unsigned line = 0; line < 256; line += 3) begin
      up_read(40'(line) << 6, data);
      if (data !== (expected.exists(line) ? expected[line] : line_t'('0))) begin
        failures++;
        $error("line %0d read %h", line, data);
      end
    end
    reg_read(REG_ERR_STATUS, value);
    if (value != 0) begin
      failures++;
      $error("ERR_STATUS reads %h", value);
    end

    if (failures == 0) $display("PASS");
    else $error("FAIL: %0d checks failed", failures);
    $finish;
  end

endmodule
