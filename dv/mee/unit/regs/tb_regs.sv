// Encryption engine register unit testbench

module tb_regs;
  import imc_mee_pkg::*;

  localparam int unsigned ERR_PORTS = 8;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Register offsets, from the register map of the specification
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CMD = 12'h00C;
  localparam logic [11:0] REG_CMD_STATUS = 12'h010;
  localparam logic [11:0] REG_KEY0 = 12'h020;
  localparam logic [11:0] REG_DATA_BASE_LO = 12'h040;
  localparam logic [11:0] REG_DATA_BASE_HI = 12'h044;
  localparam logic [11:0] REG_DATA_PAGES = 12'h048;
  localparam logic [11:0] REG_CTR_BASE_LO = 12'h04C;
  localparam logic [11:0] REG_CTR_BASE_HI = 12'h050;
  localparam logic [11:0] REG_TAG_BASE_LO = 12'h054;
  localparam logic [11:0] REG_TAG_BASE_HI = 12'h058;
  localparam logic [11:0] REG_TREE_BASE_LO = 12'h05C;
  localparam logic [11:0] REG_TREE_BASE_HI = 12'h060;
  localparam logic [11:0] REG_TREE_LEVELS = 12'h064;
  localparam logic [11:0] REG_TREE_BYTES_LO = 12'h068;
  localparam logic [11:0] REG_TREE_BYTES_HI = 12'h06C;
  localparam logic [11:0] REG_REKEY_SHARE = 12'h070;
  localparam logic [11:0] REG_ERR_STATUS = 12'h080;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h084;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h088;
  localparam logic [11:0] REG_ERR_COUNT = 12'h08C;
  localparam logic [11:0] REG_IRQ_EN = 12'h090;
  localparam logic [11:0] REG_CNT_READS = 12'h0A0;
  localparam logic [11:0] REG_ROOT = 12'h800;

  // Field values
  localparam logic [31:0] ENABLE = 32'h1;
  localparam logic [31:0] BYPASS_EN = 32'h2;
  localparam logic [31:0] FAIL_LOCK = 32'h4;
  localparam logic [31:0] ST_ENABLED = 32'h01;
  localparam logic [31:0] ST_KEY_VALID = 32'h02;
  localparam logic [31:0] ST_KEY_FRESH = 32'h04;
  localparam logic [31:0] ST_INIT_DONE = 32'h08;
  localparam logic [31:0] ST_LOCKDOWN = 32'h10;
  localparam logic [31:0] ST_IDLE = 32'h20;
  localparam logic [31:0] CMD_KEY_LOAD = 32'h1;
  localparam logic [31:0] CMD_INIT = 32'h2;
  localparam logic [31:0] CMD_FLUSH = 32'h4;
  localparam logic [31:0] KEY_BUSY = 32'h001;
  localparam logic [31:0] KEY_DONE = 32'h002;
  localparam logic [31:0] KEY_ERROR = 32'h004;
  localparam logic [31:0] INIT_BUSY = 32'h010;
  localparam logic [31:0] INIT_DONE = 32'h020;
  localparam logic [31:0] INIT_ERROR = 32'h040;
  localparam logic [31:0] FLUSH_BUSY = 32'h100;
  localparam logic [31:0] FLUSH_DONE = 32'h200;
  localparam logic [31:0] FLUSH_ERROR = 32'h400;
  localparam logic [31:0] ENABLE_ERROR = 32'h1000;
  localparam logic [31:0] CMD_STATUS_ALL = 32'h1777;

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  mee_cfg_t cfg;
  logic [KEY_W-1:0] key;
  logic key_load;
  logic key_busy;
  logic key_done;
  logic init_start;
  logic init_busy;
  logic init_done;
  logic init_error;
  logic flush_start;
  logic flush_busy;
  logic flush_done;
  logic flush_error;
  logic idle;
  err_rpt_t [ERR_PORTS-1:0] err;
  perf_evt_t perf;
  logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] root;
  logic irq;

  imc_mee_regs #(
    .ERR_PORTS(ERR_PORTS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_apb_psel(psel),
    .i_apb_penable(penable),
    .i_apb_pwrite(pwrite),
    .i_apb_paddr(paddr),
    .i_apb_pwdata(pwdata),
    .i_apb_pstrb(pstrb),
    .i_apb_pprot(3'b000),
    .o_apb_prdata(prdata),
    .o_apb_pready(pready),
    .o_apb_pslverr(pslverr),
    .o_cfg(cfg),
    .o_key(key),
    .o_key_load(key_load),
    .i_key_busy(key_busy),
    .i_key_done(key_done),
    .o_init_start(init_start),
    .i_init_busy(init_busy),
    .i_init_done(init_done),
    .i_init_error(init_error),
    .o_flush_start(flush_start),
    .i_flush_busy(flush_busy),
    .i_flush_done(flush_done),
    .i_flush_error(flush_error),
    .i_idle(idle),
    .i_err(err),
    .i_perf(perf),
    .i_root(root),
    .o_irq(irq)
  );

  always #1 clk = !clk;

  int errors;
  longint cycle;
  int starts[3];
  int command_cycles;
  logic hold_commands;
  logic init_fails;
  logic flush_fails;

  // Report a mismatch
  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Count cycles and the command start pulses
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (rst_n) begin
      starts[0] += int'(key_load);
      starts[1] += int'(init_start);
      starts[2] += int'(flush_start);
    end
  end

  // Command units: busy for a while after a start, and on while held, then one done pulse.
  // A reset ends the command with no done pulse, as it does in the engine.
  initial begin
    key_busy = 1'b0;
    key_done = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && key_load) begin
        key_busy <= 1'b1;
        for (int count = 0; count < command_cycles && rst_n; count++) @(posedge clk);
        while (hold_commands && rst_n) @(posedge clk);
        key_busy <= 1'b0;
        key_done <= rst_n;
        @(posedge clk);
        key_done <= 1'b0;
      end
    end
  end

  initial begin
    init_busy  = 1'b0;
    init_done  = 1'b0;
    init_error = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && init_start) begin
        init_busy <= 1'b1;
        for (int count = 0; count < command_cycles && rst_n; count++) @(posedge clk);
        while (hold_commands && rst_n) @(posedge clk);
        init_busy  <= 1'b0;
        init_done  <= rst_n;
        init_error <= rst_n && init_fails;
        @(posedge clk);
        init_done  <= 1'b0;
        init_error <= 1'b0;
      end
    end
  end

  initial begin
    flush_busy  = 1'b0;
    flush_done  = 1'b0;
    flush_error = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && flush_start) begin
        flush_busy <= 1'b1;
        for (int count = 0; count < command_cycles && rst_n; count++) @(posedge clk);
        while (hold_commands && rst_n) @(posedge clk);
        flush_busy  <= 1'b0;
        flush_done  <= rst_n;
        flush_error <= rst_n && flush_fails;
        @(posedge clk);
        flush_done  <= 1'b0;
        flush_error <= 1'b0;
      end
    end
  end

  // Check PRDATA is zero outside the completing cycle of a read
  always @(negedge clk) begin
    if (rst_n && !(psel && penable && pready && !pwrite) && prdata !== '0)
      fail($sformatf("PRDATA %08h outside the completion of a read", prdata));
  end

  // Let registered outputs follow a change
  task automatic settle();
    repeat (2) @(negedge clk);
  endtask

  // One APB transfer: setup, a wait state, then the access that completes
  task automatic apb(input logic is_write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_value, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = address;
    pwdata = data;
    pstrb = is_write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    if (pready) fail($sformatf("pready high in the first access cycle of %03h", address));
    @(negedge clk);
    if (!pready) fail($sformatf("pready low in the second access cycle of %03h", address));
    read_value = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_value;
    logic error;
    apb(1'b1, address, data, unused_value, error);
    if (error) fail($sformatf("write to %03h got PSLVERR", address));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] value);
    logic error;
    apb(1'b0, address, '0, value, error);
    if (error) fail($sformatf("read of %03h got PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected,
                            input string step = "");
    logic [31:0] value;
    read_reg(address, value);
    if (value !== expected)
      fail($sformatf("%s: register %03h reads %08h, expected %08h", step, address, value, expected
           ));
  endtask

  task automatic expect_unmapped(input logic [11:0] address);
    logic [31:0] value;
    logic error;
    apb(1'b1, address, 32'hFFFF_FFFF, value, error);
    if (!error) fail($sformatf("write to unmapped %03h got no PSLVERR", address));
    apb(1'b0, address, '0, value, error);
    if (!error) fail($sformatf("read of unmapped %03h got no PSLVERR", address));
    if (value !== '0) fail($sformatf("read of unmapped %03h is not zero", address));
  endtask

  // Wait until no command is busy
  task automatic wait_commands();
    logic [31:0] value;
    do read_reg(REG_CMD_STATUS, value); while ((value & (KEY_BUSY | INIT_BUSY | FLUSH_BUSY)) != 0);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset values, from the register map of the specification
  task automatic check_reset_values();
    expect_reg(REG_ID, 32'h4D45_4501, "reset");
    expect_reg(REG_CTRL, FAIL_LOCK, "reset");
    expect_reg(REG_STATUS, ST_IDLE, "reset");
    expect_reg(REG_CMD, 0, "reset");
    expect_reg(REG_CMD_STATUS, 0, "reset");
    for (int word = 0; word < 8; word++) expect_reg(REG_KEY0 + 12'(4 * word), 0, "reset");
    expect_reg(REG_DATA_BASE_LO, 0, "reset");
    expect_reg(REG_DATA_BASE_HI, 0, "reset");
    expect_reg(REG_DATA_PAGES, 1, "reset");
    for (int reg_index = 0; reg_index < 6; reg_index++) begin
      expect_reg(REG_CTR_BASE_LO + 12'(4 * reg_index), 0, "reset");
    end
    expect_reg(REG_TREE_LEVELS, 0, "reset");
    expect_reg(REG_TREE_BYTES_LO, 0, "reset");
    expect_reg(REG_TREE_BYTES_HI, 0, "reset");
    expect_reg(REG_REKEY_SHARE, 2, "reset");
    for (int reg_index = 0; reg_index < 5; reg_index++) begin
      expect_reg(REG_ERR_STATUS + 12'(4 * reg_index), 0, "reset");
    end
    for (int index = 0; index < 6; index++) expect_reg(REG_CNT_READS + 12'(4 * index), 0, "reset");
    if (cfg.enable !== 1'b0 || cfg.bypass_en !== 1'b0 || cfg.lockdown !== 1'b0)
      fail("configuration flags after reset");
    if (cfg.rekey_share !== 3'd2 || cfg.data_pages !== 1) fail("share or pages after reset");
    if (key !== '0) fail("key not zero after reset");
    if (irq !== 1'b0) fail("interrupt high after reset");
  endtask

  // Unmapped and unaligned addresses
  task automatic check_unmapped();
    logic [11:0] addresses[] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h074,
        12'h078,
        12'h07C,
        12'h094,
        12'h098,
        12'h09C,
        12'h0B8,
        12'h0FC,
        12'h100,
        12'h400,
        12'h7FC,
        12'hA00,
        12'hFFC,
        12'h005,
        12'h802,
        12'h049
    };
    foreach (addresses[index]) expect_unmapped(addresses[index]);
    expect_reg(REG_DATA_PAGES, 1, "after unmapped writes");
    expect_reg(REG_CTRL, FAIL_LOCK, "after unmapped writes");
  endtask

  // Read-write fields, write-only key and ignored read-only writes
  task automatic check_config();
    logic [KEY_W-1:0] expected_key;
    write_reg(REG_DATA_BASE_LO, 32'hDEAD_BEEF);
    write_reg(REG_DATA_BASE_HI, 32'h1234_56A5);
    expect_reg(REG_DATA_BASE_LO, 32'hDEAD_B000, "data base");
    expect_reg(REG_DATA_BASE_HI, 32'hA5, "data base");
    if (cfg.data_base !== 28'hA5_DEAD_B) fail($sformatf("data base output %h", cfg.data_base));
    write_reg(REG_CTR_BASE_LO, 32'h1357_9BDF);
    write_reg(REG_CTR_BASE_HI, 32'h0000_0103);
    expect_reg(REG_CTR_BASE_LO, 32'h1357_9BC0, "counter base");
    expect_reg(REG_CTR_BASE_HI, 32'h03, "counter base");
    if (cfg.ctr_base !== 34'(40'h03_1357_9BC0 >> 6)) fail("counter base output");
    write_reg(REG_TAG_BASE_LO, 32'hFFFF_FFFF);
    write_reg(REG_TAG_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(REG_TAG_BASE_LO, 32'hFFFF_FFC0, "tag base");
    expect_reg(REG_TAG_BASE_HI, 32'hFF, "tag base");
    if (cfg.tag_base !== '1) fail("tag base output");
    write_reg(REG_TREE_BASE_LO, 32'h0000_0FC1);
    write_reg(REG_TREE_BASE_HI, 32'h0000_0010);
    expect_reg(REG_TREE_BASE_LO, 32'h0000_0FC0, "tree base");
    if (cfg.tree_base !== 34'(40'h10_0000_0FC0 >> 6)) fail("tree base output");
    write_reg(REG_DATA_PAGES, 32'hFFFF_FFFF);
    expect_reg(REG_DATA_PAGES, 32'h01FF_FFFF, "page count mask");
    write_reg(REG_REKEY_SHARE, 32'hFFFF_FFF5);
    expect_reg(REG_REKEY_SHARE, 5, "share");
    if (cfg.rekey_share !== 3'd5) fail("share output");
    write_reg(REG_IRQ_EN, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_EN, 32'h11F, "interrupt enables");
    write_reg(REG_IRQ_EN, 0);

    // Key words are write-only, byte 4n in bits 31:24 of KEYn and byte 0 in bits 255:248
    for (int word = 0; word < 8; word++) begin
      logic [31:0] value;
      value = 32'h0102_0304 + 32'h0404_0404 * word;
      write_reg(REG_KEY0 + 12'(4 * word), value);
      expect_reg(REG_KEY0 + 12'(4 * word), 0, "key reads zero");
    end
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      expected_key[KEY_W-1-8*byte_index-:8] = 8'(byte_index + 1);
    end
    if (key !== expected_key) fail($sformatf("key output %h", key));

    // Read-only registers ignore writes
    write_reg(REG_ID, 0);
    expect_reg(REG_ID, 32'h4D45_4501, "ID write");
    write_reg(REG_STATUS, 32'hFF);
    expect_reg(REG_STATUS, ST_IDLE, "STATUS write");
    write_reg(REG_TREE_LEVELS, 7);
    write_reg(REG_TREE_BYTES_LO, 32'hFFFF);
    write_reg(REG_DATA_PAGES, 100);
    expect_reg(REG_TREE_LEVELS, 1, "TREE_LEVELS write");
    expect_reg(REG_TREE_BYTES_LO, 832, "TREE_BYTES write");

    // CTRL fields
    write_reg(REG_CTRL, BYPASS_EN);
    expect_reg(REG_CTRL, BYPASS_EN, "CTRL fields");
    if (!cfg.bypass_en) fail("bypass output");
    write_reg(REG_CTRL, FAIL_LOCK);
    expect_reg(REG_CTRL, FAIL_LOCK, "CTRL fields");

    // STATUS.IDLE follows the idle input
    idle = 1'b0;
    expect_reg(REG_STATUS, 0, "not idle");
    idle = 1'b1;
  endtask

  // Tree shape by division, from the Tree shape section of the specification
  typedef struct {
    int unsigned levels;
    longint unsigned bytes;
    longint unsigned nodes[8];
    longint unsigned offset[9];
  } shape_t;

  function automatic shape_t tree_shape(longint unsigned pages);
    shape_t shape;
    shape.nodes[0] = pages;
    for (int level = 1; level < 8; level++) begin
      shape.nodes[level] = shape.nodes[level-1] / 8 + ((shape.nodes[level-1] % 8) != 0);
    end
    shape.levels = 0;
    while (shape.levels < 7 && shape.nodes[shape.levels] > 64) shape.levels++;
    shape.offset[1] = 0;
    for (int level = 1; level < 8; level++) begin
      shape.offset[level+1] = shape.offset[level] + 64 * shape.nodes[level];
    end
    shape.bytes = shape.offset[shape.levels+1];
    return shape;
  endfunction

  // One page count: TREE_LEVELS in the cycle after DATA_PAGES, then every output
  task automatic check_shape(longint unsigned pages);
    shape_t shape;
    logic [31:0] value;
    longint unsigned tree_base;
    shape = tree_shape(pages);
    tree_base = 64'(cfg.tree_base) * 64;
    write_reg(REG_DATA_PAGES, 32'(pages));
    fork
      expect_reg(REG_TREE_BYTES_LO, 32'(shape.bytes), $sformatf("pages %0d, first read", pages));
      begin
        @(posedge clk);
        #0.1;
        if (cfg.tree_levels !== 3'(shape.levels))
          fail($sformatf(
               "pages %0d: TREE_LEVELS %0d in the cycle after DATA_PAGES, expected %0d",
               pages,
               cfg.tree_levels,
               shape.levels
               ));
      end
    join
    expect_reg(REG_TREE_LEVELS, 32'(shape.levels), $sformatf("pages %0d", pages));
    expect_reg(REG_TREE_BYTES_LO, 32'(shape.bytes), $sformatf("pages %0d", pages));
    expect_reg(REG_TREE_BYTES_HI, 32'(shape.bytes >> 32), $sformatf("pages %0d", pages));
    if (cfg.data_pages !== 25'(pages) || cfg.level_nodes[0] !== 25'(pages))
      fail($sformatf("pages %0d: page count outputs", pages));
    for (int level = 1; level <= shape.levels; level++) begin
      if (cfg.level_nodes[level] !== 25'(shape.nodes[level]))
        fail($sformatf(
             "pages %0d: level %0d has %0d nodes, expected %0d",
             pages,
             level,
             cfg.level_nodes[level],
             shape.nodes[level]
             ));
      if (64'(cfg.level_base[level]) * 64 !== tree_base + shape.offset[level])
        fail($sformatf(
             "pages %0d: level %0d base %h, expected %h",
             pages,
             level,
             64'(cfg.level_base[level]) * 64,
             tree_base + shape.offset[level]
             ));
    end
  endtask

  task automatic check_geometry();
    longint unsigned shape_pages[] = '{
        1,
        2,
        8,
        9,
        63,
        64,
        65,
        100,
        511,
        512,
        513,
        4096,
        4097,
        32768,
        32769,
        262144,
        (1 << 21) - 1,
        1 << 21,
        (1 << 21) + 1,
        (1 << 24) - 1,
        1 << 24,
        (1 << 24) + 1,
        (1 << 25) - 1
    };
    write_reg(REG_TREE_BASE_LO, 32'h8765_4340);
    write_reg(REG_TREE_BASE_HI, 32'h21);
    foreach (shape_pages[index]) check_shape(shape_pages[index]);
    for (int trial = 0; trial < 60; trial++) begin
      int unsigned bits;
      bits = $urandom_range(1, 24);
      check_shape(longint'($urandom_range(1, (1 << bits) - 1)) + (trial % 2) * (1 << bits));
    end

    // The documented examples
    check_shape(100);
    expect_reg(REG_TREE_BYTES_LO, 832, "100 pages");
    check_shape(1 << 24);
    expect_reg(REG_TREE_LEVELS, 6, "2^24 pages");
  endtask

  // Independent layout check in bytes: ranges inside 2^40 and pairwise apart
  function automatic logic layout_allowed(longint unsigned pages, longint unsigned bases[4]);
    longint unsigned sizes[4];
    shape_t shape;
    if (pages < 1 || pages > (1 << 24)) return 1'b0;
    shape = tree_shape(pages);
    sizes = '{4096 * pages, 64 * pages, 512 * pages, shape.bytes};
    for (int region = 0; region < 4; region++) begin
      if (bases[region] + sizes[region] > (64'd1 << 40)) return 1'b0;
      for (int other = 0; other < 4; other++) begin
        if (other != region && sizes[region] != 0 && sizes[other] != 0
            && bases[region] >= bases[other] && bases[region] < bases[other] + sizes[other])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Layout registers: data, counter, tag and tree bases, LO then HI
  function automatic logic [11:0] base_reg(int region, int high);
    logic [11:0] low_regs[4] = '{
        REG_DATA_BASE_LO,
        REG_CTR_BASE_LO,
        REG_TAG_BASE_LO,
        REG_TREE_BASE_LO
    };
    return low_regs[region] + 12'(4 * high);
  endfunction

  // Write a page count and four bases, aligned as the registers keep them
  // The last write can come right before ENABLE, so the page count goes last on some calls
  task automatic set_layout(longint unsigned pages, ref longint unsigned bases[4],
                            input logic pages_last = 1'b0);
    bases[0] &= ~64'hFFF;
    for (int region = 1; region < 4; region++) bases[region] &= ~64'h3F;
    if (!pages_last) write_reg(REG_DATA_PAGES, 32'(pages));
    for (int region = 0; region < 4; region++) begin
      write_reg(base_reg(region, 0), 32'(bases[region]));
      write_reg(base_reg(region, 1), 32'(bases[region] >> 32));
    end
    if (pages_last) write_reg(REG_DATA_PAGES, 32'(pages));
  endtask

  // Try ENABLE on one layout and compare with the independent check
  task automatic try_layout(string name, longint unsigned pages, longint unsigned bases[4],
                            input int pages_last = -1);
    logic allowed;
    logic [31:0] value;
    write_reg(REG_CMD_STATUS, ENABLE_ERROR);
    set_layout(pages, bases, (pages_last < 0) ? 1'($urandom_range(0, 1)) : 1'(pages_last));
    allowed = layout_allowed(pages, bases);

    // Load a key and INIT the new layout, which a geometry write asks for
    write_reg(REG_CMD, CMD_KEY_LOAD);
    wait_commands();
    write_reg(REG_CMD, CMD_INIT);
    wait_commands();
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);

    write_reg(REG_CTRL, ENABLE | FAIL_LOCK);
    read_reg(REG_CTRL, value);
    if (value[0] !== allowed)
      fail($sformatf("layout %s: ENABLE %0b, expected %0b", name, value[0], allowed));
    read_reg(REG_CMD_STATUS, value);
    if (((value & ENABLE_ERROR) != 0) !== !allowed)
      fail($sformatf(
           "layout %s: ENABLE_ERROR %0b, expected %0b", name, (value & ENABLE_ERROR) != 0, !allowed
           ));
    if (cfg.enable !== allowed) fail($sformatf("layout %s: enable output", name));
    write_reg(REG_CTRL, FAIL_LOCK);
    write_reg(REG_CMD_STATUS, ENABLE_ERROR);
  endtask

  // Layout checks of ENABLE, each after its own KEY_LOAD and INIT
  task automatic check_layouts();
    longint unsigned pages;
    shape_t shape;
    longint unsigned top;
    top   = 64'd1 << 40;

    // Apart, touching, overlapping by one line, and past the top
    pages = 1000;
    shape = tree_shape(pages);
    try_layout("apart", pages,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout(
        "touching", pages,
        '{64'h1000, 64'h1000 + 4096 * pages, 64'h1000 + 4160 * pages, 64'h1000 + 4672 * pages});
    try_layout("touching in reverse order", pages,
               '{
                   64'h10_0000_0000,
                   64'h10_0000_0000 - 64 * pages,
                   64'h10_0000_0000 - 576 * pages,
                   64'h10_0000_0000 - 576 * pages - shape.bytes
               });
    try_layout("data over counter", pages,
               '{
                   64'h1000,
                   64'h1000 + 4096 * pages - 64,
                   64'h1000 + 4160 * pages,
                   64'h1000 + 4672 * pages
               });
    try_layout("counter over tag", pages,
               '{
                   64'h1000,
                   64'h1000 + 4096 * pages,
                   64'h1000 + 4160 * pages - 64,
                   64'h1000 + 4672 * pages
               });
    try_layout("tag over tree", pages,
               '{
                   64'h1000,
                   64'h1000 + 4096 * pages,
                   64'h1000 + 4160 * pages,
                   64'h1000 + 4672 * pages - 64
               });
    try_layout("tree over data", pages,
               '{64'h1000 + shape.bytes - 4096, 64'h80_0000_0000, 64'h90_0000_0000, 64'h1000});
    try_layout("tree inside tag", pages,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h30_0000_0040});
    try_layout("counter inside data", pages,
               '{64'h10_0000_0000, 64'h10_0000_1000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("data over tag", pages,
               '{
                   64'h30_0000_0000 - 4096,
                   64'h20_0000_0000,
                   64'h30_0000_0000 - 4096 * 8,
                   64'h40_0000_0000
               });
    try_layout(
        "counter over tree", pages,
        '{64'h10_0000_0000, 64'h40_0000_0000 - 64 * 100, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("same base", pages,
               '{64'h10_0000_0000, 64'h10_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("data at the top", pages,
               '{top - 4096 * pages, 64'h0, 64'h1_0000_0000, 64'h2_0000_0000});
    try_layout("data past the top", pages,
               '{top - 4096 * (pages - 1), 64'h0, 64'h1_0000_0000, 64'h2_0000_0000});
    try_layout("counter at the top", pages,
               '{64'h0, top - 64 * pages, 64'h1_0000_0000, 64'h2_0000_0000});
    try_layout("counter past the top", pages,
               '{64'h0, top - 64 * pages + 64, 64'h1_0000_0000, 64'h2_0000_0000});
    try_layout("tag past the top", pages,
               '{64'h0, 64'h1_0000_0000, top - 512 * pages + 64, 64'h2_0000_0000});
    try_layout("tree at the top", pages,
               '{64'h0, 64'h1_0000_0000, 64'h2_0000_0000, top - shape.bytes});
    try_layout("tree past the top", pages,
               '{64'h0, 64'h1_0000_0000, 64'h2_0000_0000, top - shape.bytes + 64});

    // Only the page count changes, written right before ENABLE, and the tree grows into
    // the data region or past the top
    try_layout("tree just below data", 1000,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h10_0000_0000 - 9024}, 1);
    try_layout("tree grown into data", 1001,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h10_0000_0000 - 9024}, 1);
    try_layout("tree just below the top", 1000,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, top - 9024}, 1);
    try_layout("tree grown past the top", 1001,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, top - 9024}, 1);
    try_layout("tree shrunk back", 1000,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, top - 9024}, 1);

    // Page counts out of range, and the ends of the range
    try_layout("no pages", 0,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("2^24 + 1 pages", (1 << 24) + 1,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("2^24 pages", 1 << 24,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
    try_layout("one page, no tree", 1, '{64'h1000, 64'h2000, 64'h2040, 64'h2040});

    // Random layouts packed close together, so that many overlap
    for (int trial = 0; trial < 150; trial++) begin
      longint unsigned bases[4];
      pages = $urandom_range(1, 3000);
      for (int region = 0; region < 4; region++) begin
        bases[region] = 64 * longint'($urandom_range(0, 600000));
      end
      bases[0] = bases[0] & ~64'hFFF;
      if (trial % 5 == 0) bases[$urandom_range(0, 3)] = top - 64 * $urandom_range(1, 3000);
      try_layout($sformatf("random %0d", trial), pages, bases);
    end

    // Leave a valid layout behind
    try_layout("apart", 1000,
               '{64'h10_0000_0000, 64'h20_0000_0000, 64'h30_0000_0000, 64'h40_0000_0000});
  endtask

  // Model of the key state, from the Commands section
  logic model_key_valid;
  logic model_key_fresh;
  logic model_init_done;

  // Issue one command and check whether it was taken
  task automatic command(string step, logic [31:0] bits, logic [31:0] taken);
    int earlier[3];
    logic [31:0] value;
    earlier = starts;
    write_reg(REG_CMD, bits);
    repeat (2) @(negedge clk);
    for (int index = 0; index < 3; index++) begin
      if (starts[index] - earlier[index] != int'(taken[index]))
        fail($sformatf(
             "%s: command %0d started %0d times, expected %0d",
             step,
             index,
             starts[index] - earlier[index],
             taken[index]
             ));
    end
    read_reg(REG_CMD_STATUS, value);
    for (int index = 0; index < 3; index++) begin
      logic refused;
      refused = bits[index] && !taken[index];
      if (refused && !value[4*index+2])
        fail($sformatf("%s: refused command %0d has no error bit", step, index));
      if (taken[index] && !value[4*index] && command_cycles > 10)
        fail($sformatf("%s: taken command %0d not busy", step, index));
    end
  endtask

  // Finish the running command and check its done and error bits
  task automatic finish(string step, int index, logic failed);
    logic [31:0] value;
    wait_commands();
    read_reg(REG_CMD_STATUS, value);
    if (!value[4*index+1]) fail($sformatf("%s: command %0d has no done bit", step, index));
    if (value[4*index+2] !== failed)
      fail($sformatf(
           "%s: command %0d error bit %0b, expected %0b", step, index, value[4*index+2], failed));
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    expect_reg(REG_CMD_STATUS, 0, step);
  endtask

  task automatic expect_status(string step, logic busy = 1'b0);
    expect_reg(REG_STATUS,
               (cfg.enable ? ST_ENABLED : 0) | (model_key_valid ? ST_KEY_VALID : 0)
               | (model_key_fresh ? ST_KEY_FRESH : 0) | (model_init_done ? ST_INIT_DONE : 0)
               | (cfg.lockdown ? ST_LOCKDOWN : 0) | (busy ? 0 : ST_IDLE),
               step);
    if (cfg.init_done !== model_init_done)
      fail($sformatf("%s: INIT_DONE output %b, expected %b", step, cfg.init_done, model_init_done));
  endtask

  // Try ENABLE and check the result against the expected one
  task automatic try_enable(string step, logic allowed);
    logic [31:0] value;
    write_reg(REG_CTRL, ENABLE | FAIL_LOCK);
    read_reg(REG_CTRL, value);
    if (value[0] !== allowed)
      fail($sformatf("%s: ENABLE %0b, expected %0b", step, value[0], allowed));
    read_reg(REG_CMD_STATUS, value);
    if (((value & ENABLE_ERROR) != 0) !== !allowed)
      fail($sformatf(
           "%s: ENABLE_ERROR %0b, expected %0b", step, (value & ENABLE_ERROR) != 0, !allowed));
    write_reg(REG_CMD_STATUS, ENABLE_ERROR);
  endtask

  // Clear the error bits of refused commands while another one runs
  task automatic clear_errors();
    write_reg(REG_CMD_STATUS, KEY_ERROR | INIT_ERROR | FLUSH_ERROR | ENABLE_ERROR);
  endtask

  // Commands, their refusal rules and the fresh-key rules of INIT and ENABLE
  task automatic check_commands();
    longint unsigned bases[4] = '{
        64'h10_0000_0000,
        64'h20_0000_0000,
        64'h30_0000_0000,
        64'h40_0000_0000
    };
    model_key_valid = 1'b0;
    model_key_fresh = 1'b0;
    model_init_done = 1'b0;
    init_fails = 1'b0;
    flush_fails = 1'b0;
    command_cycles = 30;
    set_layout(1000, bases);

    // Nothing is allowed before the first KEY_LOAD
    command("INIT without a key", CMD_INIT, 0);
    command("FLUSH without a key", CMD_FLUSH, 0);
    try_enable("ENABLE without a key", 1'b0);
    clear_errors();
    expect_status("no key");

    // Other commands and ENABLE are refused while KEY_LOAD runs
    command("KEY_LOAD", CMD_KEY_LOAD, CMD_KEY_LOAD);
    expect_status("key loading", 1'b1);
    command("INIT while KEY_LOAD busy", CMD_INIT, 0);
    command("FLUSH while KEY_LOAD busy", CMD_FLUSH, 0);
    command("KEY_LOAD while KEY_LOAD busy", CMD_KEY_LOAD, 0);
    try_enable("ENABLE while KEY_LOAD busy", 1'b0);
    clear_errors();
    finish("KEY_LOAD", 0, 1'b0);
    model_key_valid = 1'b1;
    model_key_fresh = 1'b1;
    expect_status("key loaded");

    // ENABLE needs an INIT after the KEY_LOAD
    try_enable("ENABLE without INIT", 1'b0);
    command("INIT", CMD_INIT, CMD_INIT);
    model_key_fresh = 1'b0;
    expect_status("INIT running", 1'b1);
    command("KEY_LOAD while INIT busy", CMD_KEY_LOAD, 0);
    command("FLUSH while INIT busy", CMD_FLUSH, 0);
    try_enable("ENABLE while INIT busy", 1'b0);
    clear_errors();
    finish("INIT", 1, 1'b0);
    model_init_done = 1'b1;
    expect_status("after INIT");

    // INIT is refused under the same key
    command("second INIT under the same key", CMD_INIT, 0);
    clear_errors();
    try_enable("ENABLE after INIT", 1'b1);
    expect_status("enabled");

    // While enabled, KEY_LOAD and INIT are refused and FLUSH runs
    command("KEY_LOAD while enabled", CMD_KEY_LOAD, 0);
    command("INIT while enabled", CMD_INIT, 0);
    command("FLUSH while enabled", CMD_FLUSH, CMD_FLUSH);
    command("FLUSH while FLUSH busy", CMD_FLUSH, 0);
    clear_errors();
    finish("FLUSH", 2, 1'b0);
    flush_fails = 1'b1;
    command("failing FLUSH", CMD_FLUSH, CMD_FLUSH);
    finish("failing FLUSH", 2, 1'b1);
    flush_fails = 1'b0;

    // Disabled again: INIT under the same key is refused, ENABLE is taken
    write_reg(REG_CTRL, FAIL_LOCK);
    command("INIT again under the same key", CMD_INIT, 0);
    clear_errors();
    try_enable("ENABLE again without a new KEY_LOAD", 1'b1);
    write_reg(REG_CTRL, FAIL_LOCK);

    // A geometry write asks for a new KEY_LOAD and INIT, even with its old value
    write_reg(REG_DATA_PAGES, 1000);
    model_init_done = 1'b0;
    expect_status("after a geometry write");
    try_enable("ENABLE after a geometry write", 1'b0);
    command("FLUSH after a geometry write", CMD_FLUSH, 0);
    command("INIT after a geometry write under the same key", CMD_INIT, 0);
    clear_errors();

    // KEY_LOAD waits for the engine to be idle
    idle = 1'b0;
    command("KEY_LOAD while not idle", CMD_KEY_LOAD, 0);
    clear_errors();
    idle = 1'b1;

    // A new KEY_LOAD asks for a new INIT before ENABLE
    command("second KEY_LOAD", CMD_KEY_LOAD, CMD_KEY_LOAD);
    model_key_valid = 1'b0;
    model_key_fresh = 1'b0;
    model_init_done = 1'b0;
    expect_status("second key loading", 1'b1);
    finish("second KEY_LOAD", 0, 1'b0);
    model_key_valid = 1'b1;
    model_key_fresh = 1'b1;
    expect_status("second key");
    try_enable("ENABLE after KEY_LOAD without INIT", 1'b0);
    command("FLUSH after KEY_LOAD without INIT", CMD_FLUSH, 0);
    clear_errors();

    // A failed INIT leaves INIT_DONE clear and uses up the key
    init_fails = 1'b1;
    command("failing INIT", CMD_INIT, CMD_INIT);
    model_key_fresh = 1'b0;
    finish("failing INIT", 1, 1'b1);
    init_fails = 1'b0;
    expect_status("after a failed INIT");
    try_enable("ENABLE after a failed INIT", 1'b0);
    command("INIT after a failed INIT", CMD_INIT, 0);
    clear_errors();

    // Several command bits in one write: the lowest is considered, the rest refused
    command("KEY_LOAD and INIT together", CMD_KEY_LOAD | CMD_INIT, CMD_KEY_LOAD);
    clear_errors();
    finish("KEY_LOAD and INIT together", 0, 1'b0);
    model_key_fresh = 1'b1;
    command("INIT and FLUSH together", CMD_INIT | CMD_FLUSH, CMD_INIT);
    model_key_fresh = 1'b0;
    clear_errors();
    finish("INIT and FLUSH together", 1, 1'b0);
    model_init_done = 1'b1;
    expect_status("after INIT and FLUSH together");

    // A command bit written while nothing else is written changes nothing else
    command("no command", 0, 0);
    try_enable("ENABLE after the last INIT", 1'b1);

    // Configuration written while enabled is ignored
    write_reg(REG_DATA_PAGES, 77);
    write_reg(REG_DATA_BASE_LO, 32'h5555_5000);
    write_reg(REG_CTR_BASE_LO, 32'h5555_5000);
    write_reg(REG_TAG_BASE_HI, 32'h55);
    write_reg(REG_TREE_BASE_LO, 32'h5555_5000);
    write_reg(REG_KEY0, 32'h5555_5555);
    write_reg(REG_CTRL, ENABLE | BYPASS_EN);
    expect_reg(REG_DATA_PAGES, 1000, "pages write while enabled");
    expect_reg(REG_DATA_BASE_LO, 32'h0, "base write while enabled");
    expect_reg(REG_CTR_BASE_LO, 32'h0, "base write while enabled");
    expect_reg(REG_TAG_BASE_HI, 32'h30, "base write while enabled");
    expect_reg(REG_TREE_BASE_LO, 32'h0, "base write while enabled");
    expect_reg(REG_CTRL, ENABLE | FAIL_LOCK, "CTRL fields while enabled");
    if (key[255:224] !== 32'h0102_0304) fail("key written while enabled");
    write_reg(REG_REKEY_SHARE, 7);
    expect_reg(REG_REKEY_SHARE, 7, "share while enabled");

    // Clearing ENABLE is taken, and the fields can change again
    write_reg(REG_CTRL, BYPASS_EN);
    expect_reg(REG_CTRL, FAIL_LOCK, "disabled");
    write_reg(REG_CTRL, BYPASS_EN);
    expect_reg(REG_CTRL, BYPASS_EN, "bypass written while disabled");
    write_reg(REG_CTRL, FAIL_LOCK);
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
  endtask

  // Model of the layout registers, from the register map and the Configuration rules
  localparam int unsigned LAYOUT_REGS = 9;

  logic [31:0] model_layout[LAYOUT_REGS];
  logic model_enabled;
  logic model_busy;
  int model_running;
  int layout_taken;
  int ignored_enabled;
  int ignored_busy;
  int ignored_not_idle;

  // Layout registers in address order from DATA_BASE_LO, and the bits each keeps
  function automatic logic [11:0] layout_reg(int index);
    return REG_DATA_BASE_LO + 12'(4 * index);
  endfunction

  function automatic logic [31:0] layout_mask(int index);
    case (index)
      0: return 32'hFFFF_F000;
      2: return 32'h01FF_FFFF;
      1, 4, 6, 8: return 32'h0000_00FF;
      default: return 32'hFFFF_FFC0;
    endcase
  endfunction

  // Byte address held in a low register and the high register after it
  function automatic longint unsigned model_base(int low);
    return 64'({model_layout[low+1][7:0], model_layout[low]});
  endfunction

  function automatic longint unsigned model_pages();
    return 64'(model_layout[2]);
  endfunction

  // Every layout register, the tree shape, STATUS and the layout outputs
  task automatic expect_layout(string step);
    shape_t shape;
    logic [31:0] value;
    logic [31:0] expected;
    longint unsigned outputs[5];
    longint unsigned registers[5];
    for (int index = 0; index < LAYOUT_REGS; index++) begin
      expect_reg(layout_reg(index), model_layout[index], step);
    end
    shape = tree_shape(model_pages());
    expect_reg(REG_TREE_LEVELS, 32'(shape.levels), step);
    expect_reg(REG_TREE_BYTES_LO, 32'(shape.bytes), step);
    expect_reg(REG_TREE_BYTES_HI, 32'(shape.bytes >> 32), step);
    expected = (model_enabled ? ST_ENABLED : 0) | (model_init_done ? ST_INIT_DONE : 0)
               | ((idle && !model_busy) ? ST_IDLE : 0);
    read_reg(REG_STATUS, value);
    if ((value & (ST_ENABLED | ST_INIT_DONE | ST_IDLE)) !== expected)
      fail($sformatf("%s: STATUS %08h, expected %08h in its state bits", step, value, expected));
    if (cfg.init_done !== model_init_done) fail($sformatf("%s: INIT_DONE output", step));

    // Outputs in bytes and pages, against the registers as the model holds them
    outputs = '{
        64'(cfg.data_base) * 4096,
        64'(cfg.ctr_base) * 64,
        64'(cfg.tag_base) * 64,
        64'(cfg.tree_base) * 64,
        64'(cfg.data_pages)
    };
    registers = '{model_base(0), model_base(3), model_base(5), model_base(7), model_pages()};
    if (outputs != registers) fail($sformatf("%s: layout outputs differ from the registers", step));
  endtask

  // Write one layout register, taken only while disabled, with no command busy and idle
  task automatic layout_write(string step, int index, logic [31:0] data);
    logic taken;
    taken = !model_enabled && !model_busy && idle;
    write_reg(layout_reg(index), data);
    if (taken) begin
      model_layout[index] = data & layout_mask(index);
      model_init_done = 1'b0;
      layout_taken++;
    end else if (model_enabled) begin
      ignored_enabled++;
    end else if (model_busy) begin
      ignored_busy++;
    end else begin
      ignored_not_idle++;
    end
    step = $sformatf("%s, %08h to %03h", step, data, layout_reg(index));
    expect_layout({step, taken ? " taken" : " ignored"});
  endtask

  // Write every layout register
  task automatic layout_write_all(string step, logic [31:0] values[LAYOUT_REGS]);
    for (int index = 0; index < LAYOUT_REGS; index++) layout_write(step, index, values[index]);
  endtask

  // Start a command, taken or refused as the Commands section gives, and hold it busy
  task automatic layout_command(string step, int index);
    logic taken;
    case (index)
      0: taken = !model_enabled && !model_busy && idle;
      1: taken = !model_enabled && !model_busy && model_key_fresh;
      default: taken = !model_busy && model_init_done;
    endcase
    command(step, 32'h1 << index, taken ? 32'h1 << index : 0);
    clear_errors();
    if (taken) begin
      model_busy = 1'b1;
      model_running = index;
      if (index == 0) model_key_valid = 1'b0;
      if (index != 2) begin
        model_key_fresh = 1'b0;
        model_init_done = 1'b0;
      end
    end
    expect_layout(step);
  endtask

  // Let the held command end
  task automatic release_command(string step);
    if (!model_busy) return;
    hold_commands = 1'b0;
    wait_commands();
    hold_commands = 1'b1;
    if (model_running == 0) begin
      model_key_valid = 1'b1;
      model_key_fresh = 1'b1;
    end
    if (model_running == 1) model_init_done = 1'b1;
    model_busy = 1'b0;
    model_running = -1;
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    expect_layout(step);
  endtask

  // ENABLE as the Configuration rules give it, and clearing ENABLE
  task automatic layout_enable(string step);
    logic allowed;
    longint unsigned bases[4];
    bases   = '{model_base(0), model_base(3), model_base(5), model_base(7)};
    allowed = model_init_done && !model_busy && layout_allowed(model_pages(), bases);
    allowed = allowed || model_enabled;
    try_enable(step, allowed);
    model_enabled = allowed;
    expect_layout(step);
  endtask

  task automatic layout_disable(string step);
    write_reg(REG_CTRL, FAIL_LOCK);
    model_enabled = 1'b0;
    expect_layout(step);
  endtask

  task automatic expect_flush_busy(string step);
    logic [31:0] value;
    read_reg(REG_CMD_STATUS, value);
    if ((value & FLUSH_BUSY) == 0) fail($sformatf("%s: FLUSH not busy in %08h", step, value));
  endtask

  // Region and page count writes are ignored while a command is busy or the engine is not idle
  task automatic check_layout_refusal();
    logic [31:0] good[LAYOUT_REGS] = '{
        32'h0000_0000,
        32'h10,
        32'd1000,
        32'h0000_0000,
        32'h20,
        32'h0000_0000,
        32'h30,
        32'h0000_0000,
        32'h40
    };
    logic [31:0] other[LAYOUT_REGS];
    reset_dut();
    command_cycles = 20;
    hold_commands = 1'b1;
    idle = 1'b1;
    model_layout = '{0, 0, 1, 0, 0, 0, 0, 0, 0};
    model_enabled = 1'b0;
    model_busy = 1'b0;
    model_running = -1;
    model_key_valid = 1'b0;
    model_key_fresh = 1'b0;
    model_init_done = 1'b0;
    layout_taken = 0;
    ignored_enabled = 0;
    ignored_busy = 0;
    ignored_not_idle = 0;
    for (int index = 0; index < LAYOUT_REGS; index++) other[index] = $urandom();
    expect_layout("after reset");

    // Place the regions and bring the unit up
    layout_write_all("bring-up", good);
    layout_command("KEY_LOAD", 0);
    release_command("KEY_LOAD done");
    layout_command("INIT", 1);
    release_command("INIT done");

    // Disabled but not idle: ignored, and INIT_DONE stays set
    idle = 1'b0;
    layout_write_all("not idle", other);
    layout_write("not idle, deeper tree", 2, 32'd100000);
    idle = 1'b1;

    // A write in the transfer right after the FLUSH that makes the unit busy
    write_reg(REG_CMD, CMD_FLUSH);
    model_busy = 1'b1;
    model_running = 2;
    layout_write("right after FLUSH", 4, good[4] ^ 32'h80);
    expect_flush_busy("right after FLUSH");
    layout_write_all("FLUSH busy", other);
    expect_flush_busy("FLUSH busy");

    // FLUSH ends while other write-backs keep the engine busy
    idle = 1'b0;
    release_command("FLUSH done, not idle");
    layout_write_all("after FLUSH, not idle", other);
    idle = 1'b1;
    layout_write("idle after FLUSH, same value", 4, good[4]);

    // FLUSH under traffic, ENABLE cleared, then each base and the page count moved
    for (int index = 2; index < LAYOUT_REGS; index += 2) begin
      layout_write_all("before bring-up", good);
      layout_command("KEY_LOAD", 0);
      release_command("KEY_LOAD done");
      layout_command("INIT", 1);
      release_command("INIT done");
      layout_enable("ENABLE");
      if (!model_enabled) fail("the bring-up layout was not enabled");
      idle = 1'b0;
      layout_disable("ENABLE cleared under traffic");
      layout_command("FLUSH", 2);
      if (index == 2) begin
        layout_write("FLUSH busy, pages moved", 2, 32'd40);
      end else begin
        layout_write("FLUSH busy, base moved", index - 1, good[index-1] ^ 32'h0000_1000);
        layout_write("FLUSH busy, base moved", index, good[index] ^ 32'h80);
      end
      expect_flush_busy("base moved");
      release_command("FLUSH done, not idle");
      layout_write("FLUSH done, not idle", index, good[index] ^ 32'h80);
      idle = 1'b1;
      layout_write("idle", index, good[index] ^ 32'h80);
    end

    // KEY_LOAD and INIT held busy
    layout_write_all("before KEY_LOAD", good);
    layout_command("KEY_LOAD", 0);
    layout_write_all("KEY_LOAD busy", other);
    release_command("KEY_LOAD done");
    layout_command("INIT", 1);
    layout_write_all("INIT busy", other);
    release_command("INIT done");

    // Enabled, idle or not
    layout_enable("ENABLE");
    if (!model_enabled) fail("the bring-up layout was not enabled");
    layout_write_all("enabled", other);
    idle = 1'b0;
    layout_write_all("enabled, not idle", other);
    layout_disable("disabled, not idle");
    idle = 1'b1;

    // Random writes, idle changes, commands and ENABLE
    for (int step = 0; step < 600; step++) begin
      int action;
      int index;
      action = $urandom_range(0, 15);
      index  = $urandom_range(0, LAYOUT_REGS - 1);
      if (action < 8) begin
        layout_write("random", index, $urandom_range(0, 1) ? good[index] : $urandom());
      end else if (action < 10) begin
        idle = !idle;
      end else if (action < 12) begin
        layout_command("random", $urandom_range(0, 2));
      end else if (action < 14) begin
        release_command("random");
      end else if (action == 14) begin
        layout_enable("random");
      end else begin
        layout_disable("random");
      end
    end
    if (layout_taken < 10 || ignored_enabled < 10 || ignored_busy < 10 || ignored_not_idle < 10)
      fail($sformatf(
           "layout writes: %0d taken, %0d ignored while enabled, %0d while busy, %0d while not idle",
           layout_taken,
           ignored_enabled,
           ignored_busy,
           ignored_not_idle
           ));

    // Leave the unit disabled, idle and without a command
    idle = 1'b1;
    release_command("end");
    layout_disable("end");
    hold_commands = 1'b0;
  endtask

  // Pull the reset low at exactly one clock edge. A reset flop changes it right after the clock
  // edges, and the other style changes it at falling edges.
  task automatic reset_one_edge(logic flop_style);
    if (flop_style) begin
      @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // Load a key, INIT the layout and set ENABLE, which must be taken
  task automatic key_init_enable(string refused);
    logic [31:0] value;
    write_reg(REG_CMD, CMD_KEY_LOAD);
    wait_commands();
    write_reg(REG_CMD, CMD_INIT);
    wait_commands();
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    write_reg(REG_CTRL, ENABLE | FAIL_LOCK);
    read_reg(REG_CTRL, value);
    if (!value[0]) fail(refused);
  endtask

  // Reset for one clock edge while enabled, with a layout away from its reset values, a FLUSH
  // busy, work in flight and reports arriving
  task automatic check_short_reset(logic flop_style);
    longint unsigned bases[4] = '{
        64'h10_0000_0000,
        64'h20_0000_0000,
        64'h30_0000_0000,
        64'h40_0000_0000
    };
    logic [31:0] value;

    // Bring the unit up on its own layout
    reset_dut();
    command_cycles = 5;
    hold_commands = 1'b0;
    idle = 1'b1;
    set_layout(1000, bases);
    key_init_enable("short reset: the bring-up layout was not enabled");

    // Hold a FLUSH busy and let traffic run
    hold_commands = 1'b1;
    idle = 1'b0;
    write_reg(REG_CMD, CMD_FLUSH);
    expect_flush_busy("short reset");

    // Drive reports and events every cycle, and pull the reset low at one edge among them
    fork
      for (int step = 0; step < 24; step++) begin
        @(negedge clk);
        for (int port = 0; port < ERR_PORTS; port++) begin
          err[port] = ($urandom_range(0, 1) == 0) ? report(soft_kind(), step) : '0;
        end
        perf = perf_evt_t'(6'($urandom()));
      end
      begin
        repeat ($urandom_range(4, 16)) @(negedge clk);
        idle = 1'b1;
        reset_one_edge(flop_style);
      end
    join
    @(negedge clk);
    err = '0;
    perf = '0;
    hold_commands = 1'b0;
    settle();

    // Configuration and commands back at their reset values, and the reports after the reset kept
    expect_reg(REG_CTRL, FAIL_LOCK, "short reset");
    expect_reg(REG_STATUS, ST_IDLE, "short reset");
    expect_reg(REG_CMD_STATUS, 0, "short reset");
    for (int index = 0; index < LAYOUT_REGS; index++) begin
      expect_reg(layout_reg(index), (index == 2) ? 1 : 0, "short reset");
    end
    expect_reg(REG_TREE_LEVELS, 0, "short reset");
    if (cfg.enable !== 1'b0 || key !== '0) fail("short reset: enable or key output not cleared");
    expect_error_registers("short reset");

    // The layout is writable again, and ENABLE follows a new KEY_LOAD and INIT
    set_layout(1000, bases);
    expect_reg(REG_DATA_PAGES, 1000, "short reset: pages written after the reset");
    key_init_enable("short reset: ENABLE refused after the reset");
    write_reg(REG_CTRL, FAIL_LOCK);
  endtask

  // Reset for one clock edge under lockdown, which the reset clears
  task automatic check_short_reset_lockdown();
    reset_dut();
    @(negedge clk);
    err[4] = report(ERR_DATA_TAG, 1);
    @(negedge clk);
    err = '0;
    if (!cfg.lockdown) fail("short reset: no lockdown after a data tag report");
    reset_one_edge(1'b1);
    settle();
    if (cfg.lockdown) fail("short reset: lockdown not cleared by a reset of one edge");
    expect_reg(REG_STATUS, ST_IDLE, "short reset under lockdown");
  endtask

  // Reset for one clock edge in the setup phase, then in the wait state, of a write that the
  // requester drops with the reset. The write is not taken.
  task automatic check_short_reset_apb();
    for (int phase = 0; phase < 2; phase++) begin
      reset_dut();
      @(negedge clk);
      if (phase == 1) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = REG_IRQ_EN;
        pwdata = 32'h1F;
        pstrb = 4'hF;
      end
      @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      psel = 1'b1;
      penable = (phase == 1);
      pwrite = 1'b1;
      paddr = REG_IRQ_EN;
      pwdata = 32'h1F;
      pstrb = 4'hF;
      @(posedge clk);
      rst_n <= 1'b1;
      psel <= 1'b0;
      penable <= 1'b0;
      settle();
      expect_reg(REG_IRQ_EN, 0, $sformatf("write cut by a reset in phase %0d", phase));
    end
  endtask

  // Lockdown: the cycle after a tag report under FAIL_LOCK, until reset
  task automatic check_lockdown();
    for (int kind = 0; kind < ERR_KINDS; kind++) begin
      for (int lock = 0; lock < 2; lock++) begin
        int port;
        port = $urandom_range(0, ERR_PORTS - 1);
        reset_dut();
        if (lock == 0) write_reg(REG_CTRL, 0);
        @(negedge clk);
        err[port] = '{valid: 1'b1, kind: err_kind_e'(kind), addr: 40'h12_3456_7800};
        @(posedge clk);
        #0.1;
        err = '0;
        if (cfg.lockdown !== (lock == 1 && kind <= 1))
          fail($sformatf(
               "kind %0d, FAIL_LOCK %0d: lockdown %0b in the next cycle", kind, lock, cfg.lockdown
               ));
        repeat (20) @(negedge clk);
        if (cfg.lockdown !== (lock == 1 && kind <= 1))
          fail($sformatf("kind %0d, FAIL_LOCK %0d: lockdown %0b later", kind, lock, cfg.lockdown));
        expect_reg(REG_STATUS, ST_IDLE | (cfg.lockdown ? ST_LOCKDOWN : 0), "lockdown status");
      end
    end

    // No lockdown in the cycle of the report itself, and only reset clears it
    reset_dut();
    @(negedge clk);
    err[7] = '{valid: 1'b1, kind: ERR_NODE_TAG, addr: 40'h0};
    #0.5;
    if (cfg.lockdown) fail("lockdown in the cycle of the report");
    @(negedge clk);
    err = '0;
    if (!cfg.lockdown) fail("no lockdown after a node tag report");
    write_reg(REG_CTRL, 0);
    write_reg(REG_ERR_STATUS, 32'h1F);
    write_reg(REG_ERR_COUNT, 0);
    if (!cfg.lockdown) fail("lockdown cleared by a register write");
    reset_dut();
    if (cfg.lockdown) fail("lockdown not cleared by reset");
    expect_reg(REG_CTRL, FAIL_LOCK, "after reset");
  endtask

  // Model of the error registers, from the Errors section of the specification
  logic [ERR_KINDS-1:0] model_status;
  logic [31:0] model_count;
  addr_t model_addr_choices[$];

  always @(posedge clk) begin
    logic commit;
    logic [ERR_KINDS-1:0] cleared;
    logic [ERR_KINDS-1:0] seen;
    longint unsigned total;
    addr_t arrived[$];
    if (!rst_n) begin
      model_status = '0;
      model_count = '0;
      model_addr_choices = '{40'd0};
    end else begin
      arrived.delete();
      commit = psel && penable && pready && pwrite;
      cleared = (commit && paddr == REG_ERR_STATUS) ? ERR_KINDS'(pwdata) : '0;
      seen = '0;
      for (int port = 0; port < ERR_PORTS; port++) begin
        if (err[port].valid) begin
          seen[err[port].kind] = 1'b1;
          arrived.push_back(err[port].addr);
        end
      end
      if (arrived.size() != 0 && (model_status & ~cleared) == '0) model_addr_choices = arrived;
      model_status = (model_status & ~cleared) | seen;
      total = (commit && paddr == REG_ERR_COUNT) ? 0 : model_count;
      total += arrived.size();
      model_count = (total > COUNT_MAX) ? COUNT_MAX : 32'(total);
    end
  end

  task automatic expect_error_registers(string step);
    logic [31:0] value;
    addr_t address;
    logic address_ok;
    read_reg(REG_ERR_STATUS, value);
    if (value !== 32'(model_status))
      fail($sformatf("%s: ERR_STATUS %02h, expected %02h", step, value, model_status));
    read_reg(REG_ERR_COUNT, value);
    if (value !== model_count)
      fail($sformatf("%s: ERR_COUNT %0d, expected %0d", step, value, model_count));
    read_reg(REG_ERR_ADDR_LO, value);
    address[31:0] = value;
    read_reg(REG_ERR_ADDR_HI, value);
    address[ADDR_W-1:32] = value[ADDR_W-33:0];
    if (value[31:ADDR_W-32] !== '0) fail($sformatf("%s: ERR_ADDR_HI upper bits set", step));
    address_ok = 1'b0;
    foreach (model_addr_choices[index]) begin
      if (address === model_addr_choices[index]) address_ok = 1'b1;
    end
    if (!address_ok)
      fail($sformatf("%s: ERR_ADDR %010h is not the address of a first report", step, address));
  endtask

  function automatic err_rpt_t report(int kind, int serial);
    return
    '{valid: 1'b1, kind: err_kind_e'(kind), addr: {8'(kind + 1), 32'(serial) * 32'h0001_0040}}
    ;
  endfunction

  // Reports of any kind but the two tag kinds, so the engine stays unlocked
  function automatic int soft_kind();
    return $urandom_range(2, ERR_KINDS - 1);
  endfunction

  // Set the count between cycles, for the carries and the top
  task automatic preset_count(logic [31:0] value);
    @(negedge clk);
    u_dut.err_count_r = value;
    model_count = value;
  endtask

  // Reports several to a cycle, ERR_COUNT saturation and the first address
  task automatic check_error_reports();
    logic [31:0] count_starts[] = '{
        32'h0000_00FE,
        32'h0000_FFFA,
        32'h00FF_FFFD,
        32'h7FFF_FFFF,
        32'hFEFF_FFF9,
        32'hFFFF_FFF0,
        32'hFFFF_FFFA,
        COUNT_MAX
    };
    int serial;
    serial = 0;
    write_reg(REG_CTRL, 0);
    write_reg(REG_ERR_STATUS, 32'h1F);
    write_reg(REG_ERR_COUNT, 0);
    expect_error_registers("cleared");

    // Every port in one cycle, then random mixes
    @(negedge clk);
    for (int port = 0; port < ERR_PORTS; port++) err[port] = report(soft_kind(), ++serial);
    @(negedge clk);
    err = '0;
    expect_error_registers("every port in one cycle");
    for (int step = 0; step < 400; step++) begin
      @(negedge clk);
      for (int port = 0; port < ERR_PORTS; port++) begin
        err[port] = ($urandom_range(0, 2) == 0) ? report(soft_kind(), ++serial) : '0;
      end
    end
    @(negedge clk);
    err = '0;
    expect_error_registers("random reports");

    // The address of the first report after a clear, kept until the next clear
    write_reg(REG_ERR_STATUS, 32'h1F);
    @(negedge clk);
    err[5] = report(ERR_READ, ++serial);
    err[2] = report(ERR_WRITE, ++serial);
    @(negedge clk);
    err = '0;
    expect_error_registers("first address of two in a cycle");
    @(negedge clk);
    err[0] = report(ERR_REKEY, ++serial);
    @(negedge clk);
    err = '0;
    expect_error_registers("address kept");
    write_reg(REG_ERR_STATUS, 32'h10);
    @(negedge clk);
    err[1] = report(ERR_READ, ++serial);
    @(negedge clk);
    err = '0;
    expect_error_registers("address kept after a partial clear");

    // A report in the cycle of the clearing write
    fork
      write_reg(REG_ERR_STATUS, 32'h1F);
      begin
        repeat (3) @(negedge clk);
        err[3] = report(ERR_WRITE, ++serial);
        @(negedge clk);
        err = '0;
      end
    join
    expect_error_registers("report in the cycle of the clear");

    // Carries out of each byte and the top, with several reports in one cycle
    foreach (count_starts[index]) begin
      preset_count(count_starts[index]);
      for (int step = 0; step < 3; step++) begin
        for (int port = 0; port < ERR_PORTS; port++) err[port] = report(soft_kind(), ++serial);
        @(negedge clk);
      end
      err = '0;
      expect_error_registers($sformatf("carry case %0d", index));
    end
    if (model_count != COUNT_MAX) fail("the count did not reach the top");

    // A write clears the count, and reports of its cycle count from zero
    fork
      write_reg(REG_ERR_COUNT, 32'h1234);
      begin
        repeat (3) @(negedge clk);
        err[0] = report(ERR_READ, ++serial);
        err[6] = report(ERR_READ, ++serial);
        @(negedge clk);
        err = '0;
      end
    join
    expect_error_registers("reports in the cycle of a count write");
    if (model_count != 2) fail("model count after the clear is not 2");
    write_reg(REG_ERR_COUNT, 0);
    write_reg(REG_ERR_STATUS, 32'h1F);
  endtask

  // Interrupt from each ERR_STATUS bit and from the command bits
  task automatic check_interrupt();
    for (int kind = 0; kind < ERR_KINDS; kind++) begin
      write_reg(REG_IRQ_EN, 32'h1F & ~(32'h1 << kind));
      @(negedge clk);
      err[kind] = report(kind, kind);
      @(negedge clk);
      err = '0;
      settle();
      if (irq) fail($sformatf("interrupt for masked kind %0d", kind));
      write_reg(REG_IRQ_EN, 32'h1 << kind);
      settle();
      if (!irq) fail($sformatf("no interrupt for kind %0d", kind));
      write_reg(REG_ERR_STATUS, 32'h1F);
      settle();
      if (irq) fail($sformatf("interrupt stays after kind %0d is cleared", kind));
    end
    reset_dut();
    write_reg(REG_IRQ_EN, 32'h100);
    write_reg(REG_CMD, CMD_INIT);
    settle();
    if (!irq) fail("no interrupt for a refused command");
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    settle();
    if (irq) fail("interrupt stays after the command bits are cleared");
    write_reg(REG_CTRL, ENABLE);
    settle();
    if (!irq) fail("no interrupt for ENABLE_ERROR");
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    settle();
    if (irq) fail("interrupt stays after ENABLE_ERROR is cleared");
    command_cycles = 5;
    write_reg(REG_CMD, CMD_KEY_LOAD);
    wait_commands();
    settle();
    if (!irq) fail("no interrupt for KEY_DONE");
    write_reg(REG_IRQ_EN, 32'h0FF);
    settle();
    if (irq) fail("interrupt with bit 8 clear");
    write_reg(REG_CMD_STATUS, CMD_STATUS_ALL);
    write_reg(REG_IRQ_EN, 0);
  endtask

  // Event counters: every pulse counted, a write clears, the count wraps
  task automatic check_counters();
    longint unsigned pulses[6];
    pulses = '{default: 0};
    for (int step = 0; step < 300; step++) begin
      logic [5:0] pattern;
      pattern = 6'($urandom());
      @(negedge clk);
      perf = '{
          read: pattern[0],
          write: pattern[1],
          bypass: pattern[2],
          ctr_miss: pattern[3],
          tag_miss: pattern[4],
          rekey: pattern[5]
      };
      for (int index = 0; index < 6; index++) pulses[index] += pattern[index];
    end
    @(negedge clk);
    perf = '0;
    for (int index = 0; index < 6; index++) begin
      expect_reg(REG_CNT_READS + 12'(4 * index), 32'(pulses[index]), "event count");
    end
    write_reg(REG_CNT_READS + 12'd8, 32'h55);
    expect_reg(REG_CNT_READS + 12'd8, 0, "cleared counter");
    expect_reg(REG_CNT_READS + 12'd4, 32'(pulses[1]), "neighbour of a cleared counter");
    @(negedge clk);
    u_dut.counter_r[5] = COUNT_MAX;
    perf.rekey = 1'b1;
    @(negedge clk);
    perf = '0;
    expect_reg(REG_CNT_READS + 12'd20, 0, "wrapped counter");
  endtask

  // Root window: low and high halves of all 64 counters
  task automatic check_root();
    for (int index = 0; index < ROOT_CTRS; index++) begin
      root[index] = {$urandom(), $urandom()};
    end
    for (int index = 0; index < ROOT_CTRS; index++) begin
      expect_reg(REG_ROOT + 12'(8 * index), root[index][31:0], $sformatf("root %0d low", index));
      expect_reg(REG_ROOT + 12'(8 * index + 4), 32'(root[index][55:32]), $sformatf(
                 "root %0d high", index));
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    idle = 1'b1;
    err = '0;
    perf = '0;
    root = '0;
    command_cycles = 20;
    hold_commands = 1'b0;
    init_fails = 1'b0;
    flush_fails = 1'b0;
    repeat (3) @(negedge clk);

    // First transfer set up in the first cycle after reset
    rst_n = 1'b1;
    expect_reg(REG_ID, 32'h4D45_4501, "first cycle after reset");

    $display("reset values");
    check_reset_values();
    $display("unmapped addresses");
    check_unmapped();
    $display("configuration");
    check_config();
    $display("tree geometry");
    check_geometry();
    $display("commands and fresh-key rules");
    check_commands();
    $display("region checks of ENABLE");
    check_layouts();
    $display("error reports");
    check_error_reports();
    $display("interrupt");
    check_interrupt();
    $display("event counters");
    check_counters();
    $display("root window");
    check_root();
    $display("lockdown");
    check_lockdown();
    $display("layout writes while busy or not idle");
    check_layout_refusal();
    $display("reset of one edge in mid-operation, released at a falling edge");
    check_short_reset(1'b0);
    $display("reset of one edge in mid-operation, released after a clock edge");
    check_short_reset(1'b1);
    $display("reset of one edge under lockdown");
    check_short_reset_lockdown();
    $display("reset of one edge in an APB transfer");
    check_short_reset_apb();
    $display("reset values after every test");
    reset_dut();
    check_reset_values();

    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
