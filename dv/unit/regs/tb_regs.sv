// Register block unit testbench

module tb_regs;
  import imc_pkg::*;

  localparam int unsigned REGIONS = 8;
  localparam int unsigned ERR_SOURCES = 7;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] COUNT_CARRY_STARTS[5] = '{
      32'h0000_00FE,
      32'h0000_FFFF,
      32'h00FF_FFFD,
      32'h7FFF_FFFF,
      32'hFEFF_FFFF
  };
  localparam int unsigned WATCHDOG_CYCLES = 100000;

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
  cfg_t cfg;
  cmd_args_t cmd_args;
  region_t [REGIONS-1:0] active_regions;
  logic [CMD_COUNT-1:0] cmd_start;
  logic [CMD_COUNT-1:0] cmd_busy;
  logic [CMD_COUNT-1:0] cmd_done;
  logic [CMD_COUNT-1:0] cmd_error;
  err_report_t [ERR_SOURCES-1:0] err;
  logic [CNT_COUNT-1:0] cnt_pulse;
  logic [DN_ERR_REPORTS-1:0] dn_dropped;
  logic [31:0] free_chunks;
  logic [31:0] pool_chunks;
  logic [31:0] ring_head;
  logic [31:0] ring_tail;
  logic pool_low;
  logic dn_quiet;
  logic irq;

  imc_regs #(
    .META_ENTRIES(512),
    .READ_TRACKERS(96),
    .WRITE_TRACKERS(48),
    .BASE_ENTRIES(64),
    .REGIONS(REGIONS),
    .PAGE_BITS(24),
    .ERR_SOURCES(ERR_SOURCES)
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
    .o_cmd_args(cmd_args),
    .o_active_regions(active_regions),
    .o_cmd_start(cmd_start),
    .i_cmd_busy(cmd_busy),
    .i_cmd_done(cmd_done),
    .i_cmd_error(cmd_error),
    .i_err(err),
    .i_cnt_pulse(cnt_pulse),
    .i_dn_dropped(dn_dropped),
    .i_free_chunks(free_chunks),
    .i_pool_chunks(pool_chunks),
    .i_ring_head(ring_head),
    .i_ring_tail(ring_tail),
    .i_pool_low(pool_low),
    .i_dn_quiet(dn_quiet),
    .o_irq(irq)
  );

  always #1 clk = !clk;

  int errors;
  longint cycle;
  logic [CMD_COUNT-1:0] starts_seen;

  // Count cycles and command start pulses
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (rst_n) starts_seen |= cmd_start;
  end


  // Reference model of the error registers, from the Errors section of the specification.
  // The block registers its report inputs, so a report reaches the registers a cycle later.
  logic [ERR_KINDS-1:0] model_status;
  logic [31:0] model_count;
  addr_t model_addr_choices[$];
  int model_reports;
  err_report_t [ERR_SOURCES-1:0] model_err;

  always @(posedge clk) begin
    logic access_write;
    logic [ERR_KINDS-1:0] cleared;
    logic [ERR_KINDS-1:0] seen;
    longint unsigned total;
    addr_t arrived[$];
    if (!rst_n) begin
      model_status = '0;
      model_count = '0;
      model_addr_choices = '{40'd0};
      model_err = '0;
    end else begin
      arrived.delete();
      access_write = psel && penable && pwrite;
      cleared = (access_write && paddr == REG_ERR_STATUS) ? ERR_KINDS'(pwdata) : '0;
      seen = '0;
      for (int source = 0; source < ERR_SOURCES; source++) begin
        if (model_err[source].valid) begin
          seen[model_err[source].kind] = 1'b1;
          arrived.push_back(model_err[source].addr);
          model_reports++;
        end
      end
      model_err = err;
      if (arrived.size() != 0 && (model_status & ~cleared) == '0) model_addr_choices = arrived;
      model_status = (model_status & ~cleared) | seen;
      total = (access_write && paddr == REG_ERR_COUNT) ? pwdata : model_count;
      total += arrived.size();
      model_count = (total > COUNT_MAX) ? COUNT_MAX : 32'(total);
    end
  end

  // Report a mismatch
  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // One APB transfer with zero wait states, driven on falling edges
  task automatic apb(input logic is_write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobes, output logic [31:0] read_value, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = address;
    pwdata = data;
    pstrb = is_write ? strobes : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    if (!pready) fail("pready low in the access phase");
    read_value = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_value;
    logic error;
    apb(1'b1, address, data, 4'hF, unused_value, error);
    if (error) fail($sformatf("write to %03h got PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] value;
    logic error;
    apb(1'b0, address, '0, 4'h0, value, error);
    if (error) fail($sformatf("read of %03h got PSLVERR", address));
    if (value !== expected)
      fail($sformatf("register %03h reads %08h, expected %08h", address, value, expected));
  endtask

  task automatic expect_unmapped(input logic [11:0] address);
    logic [31:0] value;
    logic error;
    apb(1'b1, address, 32'hFFFF_FFFF, 4'hF, value, error);
    if (!error) fail($sformatf("write to unmapped %03h got no PSLVERR", address));
    apb(1'b0, address, '0, 4'h0, value, error);
    if (!error) fail($sformatf("read of unmapped %03h got no PSLVERR", address));
    if (value !== '0) fail($sformatf("read of unmapped %03h is not zero", address));
  endtask

  // Register and its value after reset
  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
  } reset_entry_t;

  // Reset values, from the register map of the specification
  task automatic check_reset_values();
    reset_entry_t table_entries[$];

    // List the single registers
    table_entries = '{
        '{REG_ID, 32'h494D_4301},
        '{REG_VERSION, 32'h0001_0000},
        '{REG_PARAMS0, {8'd48, 8'd96, 16'd512}},
        '{REG_PARAMS1, {8'd0, 8'd24, 8'd8, 8'd64}},
        '{REG_CTRL, 32'd0},
        '{REG_META_BASE_LO, 32'd0},
        '{REG_META_BASE_HI, 32'd0},
        '{REG_RING_BASE_LO, 32'd0},
        '{REG_RING_BASE_HI, 32'd0},
        '{REG_RING_ENTRIES, 32'd0},
        '{REG_PAGE_COUNT, 32'd0},
        '{REG_RESERVE, 32'd8},
        '{REG_MIG_SHARE, 32'd2},
        '{REG_HOT_THRESH, 32'd64},
        '{REG_COLD_THRESH, 32'd4},
        '{REG_DEAD_THRESH, 32'd64},
        '{REG_CMD, 32'd0},
        '{REG_CMD_BUSY, 32'd0},
        '{REG_CMD_DONE, 32'd0},
        '{REG_CMD_ERROR, 32'd0},
        '{REG_INIT_FIRST, 32'd0},
        '{REG_INIT_COUNT, 32'd0},
        '{REG_POOL_BASE, 32'd0},
        '{REG_POOL_COUNT, 32'd0},
        '{REG_WALK_FIRST, 32'd0},
        '{REG_WALK_COUNT, 32'd0},
        '{REG_PAGE_OP_PAGE, 32'd0},
        '{REG_PAGE_OP_KIND, 32'd0},
        '{REG_BASE_INDEX, 32'd0},
        '{REG_ERR_STATUS, 32'd0},
        '{REG_ERR_ADDR_LO, 32'd0},
        '{REG_ERR_ADDR_HI, 32'd0},
        '{REG_ERR_COUNT, 32'd0},
        '{REG_IRQ_ENABLE, 32'd0},
        '{REG_IRQ_STATUS, 32'd0}
    };

    // Add the arrays: base data, counters and both region tables
    for (int word = 0; word < 16; word++) begin
      table_entries.push_back('{REG_BASE_DATA + 12'(4 * word), 32'd0});
    end
    for (int index = 0; index < CNT_COUNT; index++) begin
      table_entries.push_back('{REG_CNT_BASE + 12'(4 * index), 32'd0});
    end
    for (int region = 0; region < REGIONS; region++) begin
      for (int word = 0; word < 4; word++) begin
        table_entries.push_back('{REG_SHADOW_BASE + 12'(16 * region + 4 * word), 32'd0});
        table_entries.push_back('{REG_ACTIVE_BASE + 12'(16 * region + 4 * word), 32'd0});
      end
    end

    // Read every entry back
    foreach (table_entries[index]) begin
      expect_reg(table_entries[index].address, table_entries[index].value);
    end

    // STATUS follows the pool-low and quiet inputs, which the testbench holds low
    expect_reg(REG_STATUS, {29'd0, dn_quiet, pool_low, 1'b0});

    // Check the outputs that the registers drive
    if (cfg.reserve !== 8 || cfg.mig_share !== 2 || cfg.enable !== 1'b0)
      fail("configuration reset values wrong");
    if (cfg.meta_base !== '0 || cfg.ring_base !== '0 || cfg.ring_entries !== '0 || cfg.page_count !== '0)
      fail("configuration addresses not zero after reset");
    if (cfg.hot_threshold !== 16'd64 || cfg.cold_threshold !== 16'd4 || cfg.dead_threshold !== 9'd64)
      fail("threshold reset values wrong");
    if (cmd_args !== '0) fail($sformatf("command arguments not zero after reset: %h", cmd_args));
    if (active_regions !== '0) fail("active regions not zero after reset");
    if (irq !== 1'b0) fail("interrupt high after reset");
  endtask

  // Read-write registers, alignment bits and clamps
  task automatic check_config();
    logic [31:0] value;
    logic error;
    write_reg(REG_META_BASE_LO, 32'hDEAD_BEEF);
    write_reg(REG_META_BASE_HI, 32'h1234_56A5);
    expect_reg(REG_META_BASE_LO, 32'hDEAD_BE80);
    expect_reg(REG_META_BASE_HI, 32'h0000_00A5);
    if (cfg.meta_base !== 40'hA5_DEAD_BE80) fail($sformatf("meta base %h", cfg.meta_base));
    write_reg(REG_RING_BASE_LO, 32'h1357_9BDF);
    write_reg(REG_RING_BASE_HI, 32'h0000_0003);
    expect_reg(REG_RING_BASE_LO, 32'h1357_9BC0);
    if (cfg.ring_base !== 40'h03_1357_9BC0) fail($sformatf("ring base %h", cfg.ring_base));
    write_reg(REG_RING_ENTRIES, 32'h0001_0007);
    expect_reg(REG_RING_ENTRIES, 32'h0001_0000);
    if (cfg.ring_entries !== 32'h0001_0000) fail("ring entries output");
    write_reg(REG_PAGE_COUNT, 32'h0000_4000);
    expect_reg(REG_PAGE_COUNT, 32'h0000_4000);
    if (cfg.page_count !== 32'h4000) fail("page count output");
    write_reg(REG_RESERVE, 3);
    expect_reg(REG_RESERVE, 8);
    write_reg(REG_RESERVE, 100);
    expect_reg(REG_RESERVE, 100);
    if (cfg.reserve !== 100) fail("reserve output");
    write_reg(REG_MIG_SHARE, 9);
    expect_reg(REG_MIG_SHARE, 8);
    write_reg(REG_MIG_SHARE, 5);
    expect_reg(REG_MIG_SHARE, 5);
    if (cfg.mig_share !== 5) fail("share output");
    write_reg(REG_HOT_THRESH, 32'h0001_0200);
    expect_reg(REG_HOT_THRESH, 32'h0000_0200);
    write_reg(REG_COLD_THRESH, 7);
    write_reg(REG_DEAD_THRESH, 32'h0000_0FFF);
    expect_reg(REG_DEAD_THRESH, 32'h0000_01FF);
    if (cfg.hot_threshold !== 16'h200 || cfg.cold_threshold !== 16'd7 || cfg.dead_threshold !== 9'h1FF) begin
      fail("threshold outputs");
    end

    // A write takes the whole word whatever its strobes
    apb(1'b1, REG_PAGE_COUNT, 32'hAABB_CCDD, 4'b0101, value, error);
    expect_reg(REG_PAGE_COUNT, 32'hAABB_CCDD);

    // Command arguments
    write_reg(REG_INIT_FIRST, 32'hFFFF_FFFF);
    expect_reg(REG_INIT_FIRST, 32'h0FFF_FFFF);
    write_reg(REG_INIT_COUNT, 32'h8000_0001);
    write_reg(REG_POOL_BASE, 32'hF123_4567);
    expect_reg(REG_POOL_BASE, 32'h0123_4567);
    write_reg(REG_POOL_COUNT, 77);
    write_reg(REG_WALK_FIRST, 12);
    write_reg(REG_WALK_COUNT, 34);
    write_reg(REG_PAGE_OP_PAGE, 56);
    write_reg(REG_PAGE_OP_KIND, 32'hF);
    expect_reg(REG_PAGE_OP_KIND, 7);
    write_reg(REG_BASE_INDEX, 32'h7F);
    expect_reg(REG_BASE_INDEX, 32'h3F);
    for (int word = 0; word < 16; word++) begin
      write_reg(REG_BASE_DATA + 12'(4 * word), 32'h0302_0100 + 32'h0404_0404 * word);
    end
    for (int word = 0; word < 16; word++) begin
      expect_reg(REG_BASE_DATA + 12'(4 * word), 32'h0302_0100 + 32'h0404_0404 * word);
    end
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      if (cmd_args.base_data[byte_index*8+:8] !== 8'(byte_index))
        fail($sformatf("base data byte %0d", byte_index));
    end
    if (cmd_args.init_first !== 28'hFFF_FFFF || cmd_args.init_count !== 32'h8000_0001
        || cmd_args.pool_base !== 28'h123_4567 || cmd_args.pool_count !== 77 || cmd_args.walk_first !== 12
        || cmd_args.walk_count !== 34 || cmd_args.op_page !== 56 || cmd_args.op_kind !== 3'd7
        || cmd_args.base_index !== 6'h3F) begin
      fail("command argument outputs");
    end

    // Read-only registers ignore writes
    write_reg(REG_ID, 0);
    expect_reg(REG_ID, 32'h494D_4301);
    write_reg(REG_CTRL, 1);
    expect_reg(REG_CTRL, 1);
    if (!cfg.enable) fail("enable output");
    expect_reg(REG_STATUS, 32'h1);
    pool_low <= 1'b1;
    dn_quiet <= 1'b1;
    expect_reg(REG_STATUS, 32'h7);
    pool_low <= 1'b0;
    dn_quiet <= 1'b0;
    write_reg(REG_CTRL, 0);
  endtask

  // Unmapped and unaligned addresses
  task automatic check_unmapped();
    logic [31:0] page_count;
    expect_unmapped(12'h018);
    expect_unmapped(12'h04C);
    expect_unmapped(12'h0A4);
    expect_unmapped(REG_CNT_BASE + 4 * CNT_COUNT);
    expect_unmapped(REG_SHADOW_BASE + 12'h10 * REGIONS);
    expect_unmapped(REG_ACTIVE_BASE + 12'h10 * REGIONS);
    expect_unmapped(12'h3FC);
    expect_unmapped(REG_PAGE_COUNT + 1);
    expect_reg(REG_PAGE_COUNT, 32'hAABB_CCDD);
  endtask

  // Commands: start, refusal, completion and error bits
  task automatic check_commands();
    starts_seen = '0;
    write_reg(REG_CMD, 32'h0000_0005);
    repeat (2) @(posedge clk);
    if (starts_seen !== 8'h05) fail($sformatf("start pulses %02h", starts_seen));
    expect_reg(REG_CMD, 0);
    cmd_busy <= 8'h02;
    expect_reg(REG_CMD_BUSY, 8'h02);
    starts_seen = '0;
    write_reg(REG_CMD, 32'h0000_0003);
    repeat (2) @(posedge clk);
    if (starts_seen !== 8'h01) fail($sformatf("start pulses %02h with POOL_ADD busy", starts_seen));
    expect_reg(REG_CMD_ERROR, 8'h02);
    cmd_busy <= 8'h00;
    @(posedge clk);
    cmd_done  <= 8'h10;
    cmd_error <= 8'h40;
    @(posedge clk);
    cmd_done  <= 8'h00;
    cmd_error <= 8'h00;
    expect_reg(REG_CMD_DONE, 8'h10);
    expect_reg(REG_CMD_ERROR, 8'h42);
    write_reg(REG_CMD_ERROR, 8'h02);
    expect_reg(REG_CMD_ERROR, 8'h40);
    write_reg(REG_CMD_DONE, 8'hFF);
    write_reg(REG_CMD_ERROR, 8'hFF);
    expect_reg(REG_CMD_DONE, 0);
    expect_reg(REG_CMD_ERROR, 0);
  endtask

  // Shadow and active region tables
  task automatic check_regions();
    for (int region = 0; region < REGIONS; region++) begin
      write_reg(REG_SHADOW_BASE + 12'(16 * region), 32'h100 * region + 1);
      write_reg(REG_SHADOW_BASE + 12'(16 * region) + 4, 32'h40 + region);
      write_reg(REG_SHADOW_BASE + 12'(16 * region) + 8, 32'hFFFF_FFFC | region);
      write_reg(REG_SHADOW_BASE + 12'(16 * region) + 12, 32'h0000_0100 | (32'hC0 + region));
    end
    for (int region = 0; region < REGIONS; region++) begin
      expect_reg(REG_SHADOW_BASE + 12'(16 * region), 32'h100 * region + 1);
      expect_reg(REG_SHADOW_BASE + 12'(16 * region) + 8, region % 4);
      expect_reg(REG_SHADOW_BASE + 12'(16 * region) + 12, 32'h0000_0100 | region);
      expect_reg(REG_ACTIVE_BASE + 12'(16 * region), 0);
    end
    if (active_regions !== '0) fail("active table changed before the commit");
    write_reg(REG_ACTIVE_BASE, 32'h55);
    expect_reg(REG_ACTIVE_BASE, 0);
    write_reg(REG_CMD, 1 << CMD_REGION_COMMIT);
    for (int region = 0; region < REGIONS; region++) begin
      expect_reg(REG_ACTIVE_BASE + 12'(16 * region), 32'h100 * region + 1);
      expect_reg(REG_ACTIVE_BASE + 12'(16 * region) + 4, 32'h40 + region);
      expect_reg(REG_ACTIVE_BASE + 12'(16 * region) + 8, region % 4);
      expect_reg(REG_ACTIVE_BASE + 12'(16 * region) + 12, 32'h0000_0100 | region);
      if (active_regions[region].first !== 28'(32'h100 * region + 1) || active_regions[region].count !== 28'(32'h40 + region)
          || active_regions[region].mode !== 2'(region) || active_regions[region].base_enable !== 1'b1
          || active_regions[region].base_idx !== 6'(region)) begin
        fail($sformatf("active region %0d output", region));
      end
    end

    // A refused commit leaves the active table alone
    write_reg(REG_SHADOW_BASE, 32'h999);
    cmd_busy <= 1 << CMD_REGION_COMMIT;
    write_reg(REG_CMD, 1 << CMD_REGION_COMMIT);
    cmd_busy <= '0;
    expect_reg(REG_ACTIVE_BASE, 1);
    write_reg(REG_CMD_ERROR, 8'hFF);
  endtask

  // Error status, its address and the interrupt
  task automatic check_errors();
    write_reg(REG_IRQ_STATUS, 32'hF);
    err <= '0;
    err[1] <= '{valid: 1'b1, kind: ERR_FILL, addr: 40'h12_3456_7880};
    err[3] <= '{valid: 1'b1, kind: ERR_UNMATCHED, addr: 40'h0};
    @(posedge clk);
    err <= '0;
    err[0] <= '{valid: 1'b1, kind: ERR_FG_READ, addr: 40'h99_9999_9999};
    @(posedge clk);
    err <= '0;
    expect_reg(REG_ERR_STATUS, (1 << ERR_FILL) | (1 << ERR_UNMATCHED) | (1 << ERR_FG_READ));
    expect_reg(REG_ERR_ADDR_LO, 32'h3456_7880);
    expect_reg(REG_ERR_ADDR_HI, 32'h12);
    expect_reg(REG_IRQ_STATUS, 32'h4);
    if (irq) fail("interrupt raised while disabled");
    write_reg(REG_IRQ_ENABLE, 32'hF);
    @(posedge clk);
    if (!irq) fail("interrupt not raised for an error");
    write_reg(REG_ERR_STATUS, 32'h1FF);
    write_reg(REG_IRQ_STATUS, 32'h4);
    @(posedge clk);
    if (irq) fail("interrupt still high after clearing");
    err[4] <= '{valid: 1'b1, kind: ERR_CODE, addr: 40'h0};
    @(posedge clk);
    err <= '0;
    expect_reg(REG_ERR_STATUS, 1 << ERR_CODE);
    expect_reg(REG_ERR_ADDR_LO, 0);
    write_reg(REG_ERR_STATUS, 32'h1FF);
    write_reg(REG_IRQ_STATUS, 32'hF);

    // Command completion, refusal and pool low
    cmd_done <= 8'h01;
    @(posedge clk);
    cmd_done <= 8'h00;
    @(posedge clk);
    if (!irq) fail("interrupt not raised for a completion");
    expect_reg(REG_IRQ_STATUS, 32'h1);
    write_reg(REG_IRQ_STATUS, 32'h1);
    cmd_busy <= 8'h04;
    write_reg(REG_CMD, 8'h04);
    cmd_busy <= 8'h00;
    expect_reg(REG_IRQ_STATUS, 32'h2);
    write_reg(REG_IRQ_STATUS, 32'h2);
    write_reg(REG_CMD_ERROR, 32'hFF);
    @(posedge clk);
    if (irq) fail("interrupt high with nothing pending");
    pool_low <= 1'b1;
    repeat (2) @(posedge clk);
    if (!irq) fail("interrupt not raised for pool low");
    write_reg(REG_IRQ_STATUS, 32'h8);
    expect_reg(REG_IRQ_STATUS, 32'h8);
    write_reg(REG_IRQ_ENABLE, 32'h7);
    @(posedge clk);
    if (irq) fail("pool low raised the interrupt while masked");
    pool_low <= 1'b0;
    write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Event counters and live values
  task automatic check_counters();
    int pulses[CNT_COUNT];
    for (int index = 0; index < CNT_COUNT; index++) pulses[index] = 0;
    for (int step = 0; step < 200; step++) begin
      logic [CNT_COUNT-1:0] pattern;
      logic [DN_ERR_REPORTS-1:0] drops;
      pattern = CNT_COUNT'($urandom());
      drops   = DN_ERR_REPORTS'($urandom());
      cnt_pulse  <= pattern;
      dn_dropped <= drops;
      @(posedge clk);
      for (int index = 0; index < CNT_COUNT; index++) begin
        if (index != CNT_DN_DROPPED) pulses[index] += pattern[index];
      end
      for (int channel = 0; channel < DN_ERR_REPORTS; channel++) begin
        pulses[CNT_DN_DROPPED] += drops[channel];
      end
    end
    cnt_pulse   <= '0;
    dn_dropped  <= '0;
    free_chunks <= 32'h1111_0001;
    pool_chunks <= 32'h2222_0002;
    ring_head   <= 32'h3333_0003;
    ring_tail   <= 32'h4444_0004;
    @(posedge clk);
    for (int index = 0; index < CNT_COUNT; index++) begin
      logic [31:0] expected;
      unique case (index)
        CNT_FREE_CHUNKS: expected = 32'h1111_0001;
        CNT_POOL_CHUNKS: expected = 32'h2222_0002;
        CNT_RING_HEAD: expected = 32'h3333_0003;
        CNT_RING_TAIL: expected = 32'h4444_0004;
        default: expected = pulses[index];
      endcase
      expect_reg(REG_CNT_BASE + 12'(4 * index), expected);
    end
    write_reg(REG_CNT_BASE, 0);
    expect_reg(REG_CNT_BASE, pulses[0]);
  endtask


  // Compare the error registers with the model while no report is arriving
  task automatic expect_error_registers(string step);
    logic [31:0] value;
    logic error;
    addr_t address;
    logic address_ok;
    apb(1'b0, REG_ERR_STATUS, '0, 4'h0, value, error);
    if (value !== 32'(model_status))
      fail($sformatf("%s: ERR_STATUS %03h, expected %03h", step, value, model_status));
    apb(1'b0, REG_ERR_COUNT, '0, 4'h0, value, error);
    if (value !== model_count)
      fail($sformatf("%s: ERR_COUNT %0d, expected %0d", step, value, model_count));
    apb(1'b0, REG_ERR_ADDR_LO, '0, 4'h0, value, error);
    address[31:0] = value;
    apb(1'b0, REG_ERR_ADDR_HI, '0, 4'h0, value, error);
    address[ADDR_W-1:32] = value[ADDR_W-33:0];
    if (value[31:ADDR_W-32] !== '0) fail($sformatf("%s: ERR_ADDR_HI upper bits set", step));
    address_ok = 1'b0;
    foreach (model_addr_choices[index]) begin
      if (address === model_addr_choices[index]) address_ok = 1'b1;
    end
    if (!address_ok)
      fail($sformatf("%s: ERR_ADDR %010h is not the address of a first report", step, address));
  endtask

  // One report for a source, with an address that tells the reports apart
  function automatic err_report_t report(int kind, int serial);
    return '{valid: 1'b1, kind: 4'(kind), addr: {8'(kind + 1), 32'(serial) * 32'h0001_0040}};
  endfunction

  // Drive reports for one cycle, from a falling edge to the next
  task automatic pulse_reports(err_report_t [ERR_SOURCES-1:0] reports);
    @(negedge clk);
    err = reports;
    @(negedge clk);
    err = '0;
  endtask

  // An APB write with reports that reach the registers in its access phase, so they are
  // driven in its setup phase
  task automatic write_with_reports(input logic [11:0] address, input logic [31:0] data,
                                    input logic [3:0] strobes,
                                    input err_report_t [ERR_SOURCES-1:0] reports);
    logic [31:0] unused_value;
    logic error;
    fork
      apb(1'b1, address, data, strobes, unused_value, error);
      begin
        @(negedge clk);
        err = reports;
        @(negedge clk);
        err = '0;
      end
    join
  endtask

  // Lossless reports, ERR_COUNT and the address rule
  task automatic check_error_reports();
    err_report_t [ERR_SOURCES-1:0] reports;
    int serial;
    serial = 0;
    write_reg(REG_ERR_STATUS, 32'h1FF);
    write_reg(REG_ERR_COUNT, 0);
    model_reports = 0;
    expect_error_registers("cleared");

    // Two, three and many reports of one source in consecutive cycles
    for (int run = 2; run <= 40; run = (run < 3) ? run + 1 : run * 4) begin
      @(negedge clk);
      for (int step = 0; step < run; step++) begin
        err = '0;
        err[2] = report(step % ERR_KINDS, ++serial);
        @(negedge clk);
      end
      err = '0;
      expect_error_registers($sformatf("%0d reports in a row from one source", run));
      if (model_reports != model_count) fail("model lost count of the reports");
    end

    // Every source in one cycle, then several in a row, then a random mix
    reports = '0;
    for (int source = 0; source < ERR_SOURCES; source++) reports[source] = report(source, ++serial);
    pulse_reports(reports);
    expect_error_registers("every source in one cycle");
    @(negedge clk);
    for (int step = 0; step < 5; step++) begin
      for (int source = 0; source < ERR_SOURCES; source++) err[source] = report(step, ++serial);
      @(negedge clk);
    end
    err = '0;
    expect_error_registers("every source for five cycles");
    @(negedge clk);
    for (int step = 0; step < 300; step++) begin
      for (int source = 0; source < ERR_SOURCES; source++) begin
        if ($urandom_range(0, 2) == 0) begin
          serial++;
          err[source] = report($urandom_range(0, ERR_KINDS - 1), serial);
        end else begin
          err[source] = '0;
        end
      end
      @(negedge clk);
    end
    err = '0;
    expect_error_registers("random reports from every source");

    // The address comes from a report while ERR_STATUS is 0, and stays until it is cleared
    write_reg(REG_ERR_STATUS, 32'h1FF);
    reports = '0;
    reports[5] = report(ERR_RING, ++serial);
    reports[1] = report(ERR_FILL, ++serial);
    reports[3] = report(ERR_UNMATCHED, ++serial);
    pulse_reports(reports);
    expect_error_registers("address of one of three reports in one cycle");
    reports = '0;
    reports[0] = report(ERR_FG_WRITE, ++serial);
    pulse_reports(reports);
    expect_error_registers("address kept while ERR_STATUS is not 0");

    // A write that clears only some bits keeps the address
    write_with_reports(REG_ERR_STATUS, 1 << ERR_RING, 4'hF, '0);
    reports = '0;
    reports[4] = report(ERR_WRITEBACK, ++serial);
    pulse_reports(reports);
    expect_error_registers("address kept after a partial clear");

    // A report in the cycle a write clears ERR_STATUS to 0 takes the address and keeps its bit
    reports = '0;
    reports[6] = report(ERR_FILL, ++serial);
    write_with_reports(REG_ERR_STATUS, 32'h1FF, 4'hF, reports);
    expect_error_registers("report in the cycle of the clear");
    if (model_status !== ERR_KINDS'(1 << ERR_FILL)) fail("model lost the bit set during the clear");

    // A report of a bit that the write clears, while other bits stay set
    write_reg(REG_ERR_STATUS, 32'h1FF);
    reports = '0;
    reports[2] = report(ERR_MIG_READ, ++serial);
    reports[4] = report(ERR_MIG_WRITE, ++serial);
    pulse_reports(reports);
    reports = '0;
    reports[0] = report(ERR_MIG_READ, ++serial);
    write_with_reports(REG_ERR_STATUS, 1 << ERR_MIG_READ, 4'hF, reports);
    expect_error_registers("report of the bit being cleared");

    // A report that reaches the registers in the setup phase of a clear is cleared with the rest
    reports = '0;
    reports[1] = report(ERR_CODE, ++serial);
    @(negedge clk);
    err = reports;
    fork
      write_reg(REG_ERR_STATUS, 32'h1FF);
      begin
        @(negedge clk);
        err = '0;
      end
    join
    expect_error_registers("report in the setup phase of a clear");
    if (model_status !== '0) fail("clear did not clear a report of the cycle before");

    // A report driven in the access phase of a clear reaches the registers after it
    reports = '0;
    reports[3] = report(ERR_RING, ++serial);
    fork
      write_reg(REG_ERR_STATUS, 32'h1FF);
      begin
        @(negedge clk);
        @(negedge clk);
        err = reports;
        @(negedge clk);
        err = '0;
      end
    join
    expect_error_registers("report driven in the access phase of a clear");
    if (model_status !== ERR_KINDS'(1 << ERR_RING))
      fail("model lost a report that followed a clear");

    // A write stores its value and reports of the same cycle add to it
    write_reg(REG_ERR_COUNT, 32'd1000);
    expect_error_registers("written count");
    reports = '0;
    reports[0] = report(ERR_FG_READ, ++serial);
    reports[3] = report(ERR_UNMATCHED, ++serial);
    reports[6] = report(ERR_CODE, ++serial);
    write_with_reports(REG_ERR_COUNT, 32'd77, 4'hF, reports);
    expect_error_registers("reports in the cycle of a count write");
    if (model_count != 80) fail("model count after the write is not 80");

    // A count write takes the whole word whatever its strobes
    write_with_reports(REG_ERR_COUNT, 32'hAABB_CCDD, 4'b1010, '0);
    expect_error_registers("count write with partial strobes");
    if (model_count != 32'hAABB_CCDD) fail("model count did not take the whole word");

    // Carries out of each byte of the count, from several reports in one cycle
    foreach (COUNT_CARRY_STARTS[start]) begin
      write_reg(REG_ERR_COUNT, COUNT_CARRY_STARTS[start]);
      reports = '0;
      for (int source = 0; source < 3; source++) reports[source] = report(ERR_FILL, ++serial);
      pulse_reports(reports);
      expect_error_registers($sformatf(
                             "reports carried out of count %08h", COUNT_CARRY_STARTS[start]));
    end

    // Saturation from a written value near the top, also with several reports at once
    write_reg(REG_ERR_COUNT, COUNT_MAX - 2);
    @(negedge clk);
    for (int step = 0; step < 5; step++) begin
      err = '0;
      err[step%ERR_SOURCES] = report(ERR_RING, ++serial);
      @(negedge clk);
      err = '0;
      expect_error_registers($sformatf("count near the top, step %0d", step));
    end
    if (model_count != COUNT_MAX) fail("model count did not reach the top");
    write_reg(REG_ERR_COUNT, COUNT_MAX - 1);
    reports = '0;
    for (int source = 0; source < ERR_SOURCES; source++)
      reports[source] = report(ERR_FILL, ++serial);
    pulse_reports(reports);
    expect_error_registers("several reports past the top");
    reports = '0;
    reports[0] = report(ERR_FILL, ++serial);
    reports[1] = report(ERR_FILL, ++serial);
    write_with_reports(REG_ERR_COUNT, COUNT_MAX, 4'hF, reports);
    expect_error_registers("reports on top of a written maximum");

    // Writing 0 clears the count, even at the top
    write_reg(REG_ERR_COUNT, 0);
    expect_error_registers("count cleared");
    if (model_count != 0) fail("model count not cleared");
    write_reg(REG_ERR_STATUS, 32'h1FF);
    expect_error_registers("status cleared");
  endtask

  // Resets of one clock edge, which change just after clock edges as a reset flop drives them:
  // while reports arrive in every cycle, just after the first report into a clear ERR_STATUS,
  // and in the setup phase of a write that the requester drops with the reset
  task automatic check_short_resets();
    err_report_t [ERR_SOURCES-1:0] reports;
    int serial;
    serial = 1000;
    for (int trial = 0; trial < 6; trial++) begin
      write_reg(REG_ERR_COUNT, 32'd500);
      fork
        begin
          @(negedge clk);
          for (int step = 0; step < 40; step++) begin
            for (int source = 0; source < ERR_SOURCES; source++) begin
              err[source] = '0;
              if ($urandom_range(0, 1) == 0) begin
                serial++;
                err[source] = report($urandom_range(0, ERR_KINDS - 1), serial);
              end
            end
            @(negedge clk);
          end
          err = '0;
        end
        begin
          repeat ($urandom_range(5, 30)) @(posedge clk);
          rst_n <= 1'b0;
          @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      expect_error_registers($sformatf("reports around a reset of one edge, trial %0d", trial));
    end

    write_reg(REG_ERR_STATUS, 32'h1FF);
    reports = '0;
    reports[2] = report(ERR_FILL, ++serial);
    reports[5] = report(ERR_RING, ++serial);
    @(negedge clk);
    err = reports;
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    err = '0;
    @(posedge clk);
    rst_n <= 1'b1;
    expect_error_registers("first reports just before a reset of one edge");

    write_reg(REG_ERR_COUNT, 32'd77);
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_ERR_COUNT;
    pwdata = 32'd123;
    pstrb = 4'hF;
    @(posedge clk);
    rst_n  <= 1'b1;
    psel   <= 1'b0;
    pwrite <= 1'b0;
    @(negedge clk);
    expect_error_registers("write cut by a reset of one edge in its setup phase");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    starts_seen = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    cmd_busy = '0;
    cmd_done = '0;
    cmd_error = '0;
    err = '0;
    cnt_pulse = '0;
    dn_dropped = '0;
    free_chunks = '0;
    pool_chunks = '0;
    ring_head = '0;
    ring_tail = '0;
    pool_low = 1'b0;
    dn_quiet = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Set up the first transfer so that its access phase is the first cycle after reset
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= REG_ID;
    @(negedge clk);
    if (pready) fail("pready high in reset");
    @(posedge clk);
    rst_n   <= 1'b1;
    penable <= 1'b1;
    @(negedge clk);
    if (!pready || prdata !== 32'h494D_4301)
      fail("register not readable in the first cycle after reset");
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;

    $display("reset values");
    check_reset_values();
    $display("configuration and arguments");
    check_config();
    $display("unmapped addresses");
    check_unmapped();
    $display("commands");
    check_commands();
    $display("region tables");
    check_regions();
    $display("errors and interrupts");
    check_errors();
    $display("error reports and ERR_COUNT");
    check_error_reports();
    $display("counters");
    check_counters();
    $display("resets of one edge");
    check_short_resets();

    // Reset after every register was written, with the live counter inputs back at their reset values
    $display("reset clears the registers");
    free_chunks <= '0;
    pool_chunks <= '0;
    ring_head <= '0;
    ring_tail <= '0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_reset_values();

    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
