// APB register block

module imc_regs
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned BASE_ENTRIES = 64,
  parameter int unsigned REGIONS = 8,
  parameter int unsigned PAGE_BITS = 24,
  parameter int unsigned ERR_SOURCES = 5
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input logic i_apb_psel,
  input logic i_apb_penable,
  input logic i_apb_pwrite,
  input logic [APB_ADDR_W-1:0] i_apb_paddr,
  input logic [APB_DATA_W-1:0] i_apb_pwdata,
  // Writes take the whole word whatever the strobes, and protection restricts no register
  // verilator lint_off UNUSEDSIGNAL
  input logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input logic [2:0] i_apb_pprot,
  // verilator lint_on UNUSEDSIGNAL
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,

  // Configuration and commands
  output cfg_t o_cfg,
  output cmd_args_t o_cmd_args,
  output region_t [REGIONS-1:0] o_active_regions,
  output logic [CMD_COUNT-1:0] o_cmd_start,
  input logic [CMD_COUNT-1:0] i_cmd_busy,
  input logic [CMD_COUNT-1:0] i_cmd_done,
  input logic [CMD_COUNT-1:0] i_cmd_error,

  // Status sources
  input err_report_t [ERR_SOURCES-1:0] i_err,
  // Live-value indexes have no pulse
  // verilator lint_off UNUSEDSIGNAL
  input logic [CNT_COUNT-1:0] i_cnt_pulse,
  // verilator lint_on UNUSEDSIGNAL
  input logic [DN_ERR_REPORTS-1:0] i_dn_dropped,
  input logic [31:0] i_free_chunks,
  input logic [31:0] i_pool_chunks,
  input logic [31:0] i_ring_head,
  input logic [31:0] i_ring_tail,
  input logic i_pool_low,
  input logic i_dn_quiet,

  output logic o_irq
);

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned REGION_WORDS = 4;
  localparam int unsigned REGION_STRIDE = 4 * REGION_WORDS;
  localparam int unsigned BASE_WORDS = LINE_BYTES / 4;
  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_CMD_ERROR = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_POOL_LOW = 3;
  localparam int unsigned META_ALIGN_BITS = $clog2(ENTRY_BYTES);
  localparam int unsigned RING_ALIGN_BITS = $clog2(LINE_BYTES);
  localparam int unsigned RING_ENTRY_ALIGN_BITS = 4;
  localparam int unsigned ADDR_HI_W = ADDR_W - 32;
  localparam int unsigned REPORTS_W = $clog2(ERR_SOURCES + 1);
  localparam int unsigned COUNT_BYTE_W = 8;
  localparam int unsigned STEP_W = $clog2(DN_ERR_REPORTS + 1);
  localparam logic [31:0] RESERVE_MIN = 32'd8;
  localparam logic [31:0] RESERVE_RESET = 32'd8;
  localparam logic [31:0] MIG_SHARE_MAX = 32'd8;
  localparam logic [3:0] MIG_SHARE_RESET = 4'd2;
  localparam logic [15:0] HOT_RESET = 16'd64;
  localparam logic [15:0] COLD_RESET = 16'd4;
  localparam logic [DEAD_W-1:0] DEAD_RESET = DEAD_W'(64);
  localparam logic [11:0] REG_SHADOW_END = REG_SHADOW_BASE + 12'(REGION_STRIDE * REGIONS);
  localparam logic [11:0] REG_ACTIVE_END = REG_ACTIVE_BASE + 12'(REGION_STRIDE * REGIONS);
  localparam logic [11:0] REG_BASE_DATA_END = REG_BASE_DATA + 12'(4 * BASE_WORDS);
  localparam logic [11:0] REG_CNT_END = REG_CNT_BASE + 12'(4 * CNT_COUNT);

  // Counters fed by pulses, as opposed to live values
  localparam logic [CNT_COUNT-1:0] CNT_EVENT_MASK = CNT_COUNT'(
    (1 << CNT_RD_LINES) | (1 << CNT_WR_LINES) | (1 << CNT_META_HIT) | (1 << CNT_META_MISS)
    | (1 << CNT_GROW) | (1 << CNT_UNPACK) | (1 << CNT_PACK) | (1 << CNT_REPACK));

  // Build constants
  localparam logic [31:0] PARAMS0 = {8'(WRITE_TRACKERS), 8'(READ_TRACKERS), 16'(META_ENTRIES)};
  localparam logic [31:0] PARAMS1 = {8'd0, 8'(PAGE_BITS), 8'(REGIONS), 8'(BASE_ENTRIES)};

  // APB access decode
  logic setup;
  logic access;
  logic write;
  logic [11:0] addr;
  logic [11:0] addr_r;
  logic [ERR_KINDS-1:0] write_bits;
  logic in_plain;
  logic mapped;
  logic mapped_r;
  logic [WORD_W-1:0] read_data;
  logic in_base_data;
  logic in_counters;
  logic in_shadow;
  logic in_active;
  logic [$clog2(BASE_WORDS)-1:0] base_word;
  logic [3:0] counter_index;
  logic [3:0] counter_index_r;
  logic in_base_data_r;
  logic in_counters_r;
  logic in_shadow_r;
  logic in_active_r;
  logic [3:0] region_index;
  logic [WORD_W-1:0] counter_value;
  region_t shadow_region;
  region_t active_region;
  logic [1:0] region_word;

  // Configuration registers
  logic enable_r;
  logic [31-META_ALIGN_BITS:0] meta_base_lo_r;
  logic [ADDR_HI_W-1:0] meta_base_hi_r;
  logic [31-RING_ALIGN_BITS:0] ring_base_lo_r;
  logic [ADDR_HI_W-1:0] ring_base_hi_r;
  logic [31-RING_ENTRY_ALIGN_BITS:0] ring_entries_r;
  logic [31:0] page_count_r;
  logic [31:0] reserve_r;
  logic [3:0] mig_share_r;
  logic [15:0] hot_threshold_r;
  logic [15:0] cold_threshold_r;
  logic [DEAD_W-1:0] dead_threshold_r;

  // Command arguments
  page_t init_first_r;
  logic [31:0] init_count_r;
  chunk_t pool_base_r;
  logic [31:0] pool_count_r;
  page_t walk_first_r;
  logic [31:0] walk_count_r;
  page_t op_page_r;
  logic [2:0] op_kind_r;
  logic [BASE_IDX_W-1:0] base_index_r;
  logic [BASE_WORDS-1:0][WORD_W-1:0] base_data_r;

  // Commands, errors, interrupts and counters
  logic [CMD_COUNT-1:0] cmd_start_r;
  logic [CMD_COUNT-1:0] cmd_done_r;
  logic [CMD_COUNT-1:0] cmd_error_r;
  logic [CMD_COUNT-1:0] cmd_request;
  logic [CMD_COUNT-1:0] cmd_accept;
  logic [CMD_COUNT-1:0] cmd_refuse;
  logic [ERR_SOURCES-1:0] report_valid_r;
  logic [ERR_SOURCES-1:0][3:0] report_kind_r;
  addr_t [ERR_SOURCES-1:0] report_addr_r;
  logic [ERR_KINDS-1:0] err_status_r;
  logic [ERR_KINDS-1:0] err_status_nxt;
  logic [ERR_KINDS-1:0] err_seen;
  logic [ERR_KINDS-1:0] err_clear;
  logic err_any;
  logic [REPORTS_W-1:0] err_reports;
  addr_t err_first_addr;
  addr_t err_addr_r;
  logic [31:0] err_count_r;
  logic [WORD_W-1:0] setup_data_r;
  logic [31:0] err_count_nxt;
  (* keep *) logic [31:COUNT_BYTE_W] count_ones_below;
  (* keep *) logic [31:COUNT_BYTE_W] setup_ones_below;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_enable_nxt;
  logic [IRQ_POOL_LOW-1:0] irq_status_r;
  logic [IRQ_POOL_LOW-1:0] irq_status_nxt;
  logic irq_r;
  logic [CNT_COUNT-1:0][31:0] counter_r;
  logic [CNT_COUNT-1:0] cnt_pulse_r;
  logic [DN_ERR_REPORTS-1:0] dn_dropped_r;
  logic [CNT_COUNT-1:0][STEP_W-1:0] cnt_step;
  region_t [REGIONS-1:0] shadow_r;
  region_t [REGIONS-1:0] active_r;

  // Decode the address in the setup phase
  assign setup = i_apb_psel && !i_apb_penable;
  assign addr = i_apb_paddr;
  assign in_base_data = (addr >= REG_BASE_DATA) && (addr < REG_BASE_DATA_END);
  assign in_counters = (addr >= REG_CNT_BASE) && (addr < REG_CNT_END);
  assign in_shadow = (addr >= REG_SHADOW_BASE) && (addr < REG_SHADOW_END);
  assign in_active = (addr >= REG_ACTIVE_BASE) && (addr < REG_ACTIVE_END);
  assign counter_index = 4'((addr - REG_CNT_BASE) >> 2);

  // Check the map in the setup phase as well, because the access phase gates every
  // read bit, the writes and PSLVERR with it. The list holds the read mux's single
  // registers, and the unit testbench reads each of them and probes the gaps.
  assign in_plain = addr inside {
      REG_ID, REG_VERSION, REG_PARAMS0, REG_PARAMS1, REG_CTRL, REG_STATUS,
      REG_META_BASE_LO, REG_META_BASE_HI, REG_RING_BASE_LO, REG_RING_BASE_HI,
      REG_RING_ENTRIES, REG_PAGE_COUNT, REG_RESERVE, REG_MIG_SHARE,
      REG_HOT_THRESH, REG_COLD_THRESH, REG_DEAD_THRESH,
      REG_CMD, REG_CMD_BUSY, REG_CMD_DONE, REG_CMD_ERROR,
      REG_INIT_FIRST, REG_INIT_COUNT, REG_POOL_BASE, REG_POOL_COUNT,
      REG_WALK_FIRST, REG_WALK_COUNT, REG_PAGE_OP_PAGE, REG_PAGE_OP_KIND, REG_BASE_INDEX,
      REG_ERR_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_COUNT,
      REG_IRQ_ENABLE, REG_IRQ_STATUS};
  assign mapped = (addr[1:0] == 2'b00)
      && (in_plain || in_base_data || in_counters || in_shadow || in_active);

  // Hold the decode for the access phase, which then only muxes. The setup phase of the
  // first transfer can fall in the last cycle of reset, so these registers take no reset.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      addr_r <= addr;
      in_base_data_r <= in_base_data;
      in_counters_r <= in_counters;
      in_shadow_r <= in_shadow;
      in_active_r <= in_active;
      counter_index_r <= counter_index;
      mapped_r <= mapped;
    end
  end

  // Hold the write data as well, so a write to ERR_COUNT adds its reports to flops. APB keeps
  // the data stable from the setup phase to the access phase.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      setup_data_r <= i_apb_pwdata;
    end
  end

  // Decode the access phase. A write needs no reset term, because every register
  // it changes takes the reset first.
  assign access = i_apb_psel && i_apb_penable && i_rst_n;
  assign write = i_apb_psel && i_apb_penable && i_apb_pwrite && mapped_r;
  assign o_apb_pready = i_rst_n;
  assign write_bits = ERR_KINDS'(i_apb_pwdata);

  // Split the held address into fields
  assign base_word = addr_r[2+:$clog2(BASE_WORDS)];
  assign region_index = addr_r[7:4];
  assign region_word = addr_r[3:2];

  // Select the addressed counter and regions without reading past the arrays
  always_comb begin
    counter_value = '0;
    for (int index = 0; index < CNT_COUNT; index++) begin
      if (counter_index_r == 4'(index)) counter_value = counter_r[index];
    end
    shadow_region = '0;
    active_region = '0;
    for (int region = 0; region < REGIONS; region++) begin
      if (region_index == 4'(region)) begin
        shadow_region = shadow_r[region];
        active_region = active_r[region];
      end
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    if (in_base_data_r) begin
      read_data = base_data_r[base_word];
    end else if (in_counters_r) begin
      case (int'(counter_index_r))
        CNT_FREE_CHUNKS: read_data = i_free_chunks;
        CNT_POOL_CHUNKS: read_data = i_pool_chunks;
        CNT_RING_HEAD: read_data = i_ring_head;
        CNT_RING_TAIL: read_data = i_ring_tail;
        default: read_data = counter_value;
      endcase
    end else if (in_shadow_r || in_active_r) begin
      read_data = region_word_value(in_shadow_r ? shadow_region : active_region, region_word);
    end else begin
      case (addr_r)
        REG_ID: read_data = IMC_ID;
        REG_VERSION: read_data = IMC_VERSION;
        REG_PARAMS0: read_data = PARAMS0;
        REG_PARAMS1: read_data = PARAMS1;
        REG_CTRL: read_data = 32'(enable_r);
        REG_STATUS: read_data = {29'd0, i_dn_quiet, i_pool_low, enable_r};
        REG_META_BASE_LO: read_data = {meta_base_lo_r, META_ALIGN_BITS'(0)};
        REG_META_BASE_HI: read_data = 32'(meta_base_hi_r);
        REG_RING_BASE_LO: read_data = {ring_base_lo_r, RING_ALIGN_BITS'(0)};
        REG_RING_BASE_HI: read_data = 32'(ring_base_hi_r);
        REG_RING_ENTRIES: read_data = {ring_entries_r, RING_ENTRY_ALIGN_BITS'(0)};
        REG_PAGE_COUNT: read_data = page_count_r;
        REG_RESERVE: read_data = reserve_r;
        REG_MIG_SHARE: read_data = 32'(mig_share_r);
        REG_HOT_THRESH: read_data = 32'(hot_threshold_r);
        REG_COLD_THRESH: read_data = 32'(cold_threshold_r);
        REG_DEAD_THRESH: read_data = 32'(dead_threshold_r);
        REG_CMD: read_data = '0;
        REG_CMD_BUSY: read_data = 32'(i_cmd_busy);
        REG_CMD_DONE: read_data = 32'(cmd_done_r);
        REG_CMD_ERROR: read_data = 32'(cmd_error_r);
        REG_INIT_FIRST: read_data = 32'(init_first_r);
        REG_INIT_COUNT: read_data = init_count_r;
        REG_POOL_BASE: read_data = 32'(pool_base_r);
        REG_POOL_COUNT: read_data = pool_count_r;
        REG_WALK_FIRST: read_data = 32'(walk_first_r);
        REG_WALK_COUNT: read_data = walk_count_r;
        REG_PAGE_OP_PAGE: read_data = 32'(op_page_r);
        REG_PAGE_OP_KIND: read_data = 32'(op_kind_r);
        REG_BASE_INDEX: read_data = 32'(base_index_r);
        REG_ERR_STATUS: read_data = 32'(err_status_r);
        REG_ERR_ADDR_LO: read_data = err_addr_r[31:0];
        REG_ERR_ADDR_HI: read_data = 32'(err_addr_r[ADDR_W-1:32]);
        REG_ERR_COUNT: read_data = err_count_r;
        REG_IRQ_ENABLE: read_data = 32'(irq_enable_r);
        REG_IRQ_STATUS: read_data = {28'd0, i_pool_low, irq_status_r};
        default: read_data = '0;
      endcase
    end
  end

  // Leave reset out of the read data, which PREADY low already marks as invalid in reset.
  // The reset net fans out to every register, and its buffer tree cost the read path 0.5 ns.
  assign o_apb_prdata = (i_apb_psel && i_apb_penable && !i_apb_pwrite && mapped_r) ? read_data : '0;
  assign o_apb_pslverr = access && !mapped_r;

  // One word of a region entry
  function automatic logic [WORD_W-1:0] region_word_value(region_t region, logic [1:0] word);
    case (word)
      2'd0: region_word_value = 32'(region.first);
      2'd1: region_word_value = 32'(region.count);
      2'd2: region_word_value = 32'(region.mode);
      default: region_word_value = {23'd0, region.base_enable, 2'd0, region.base_idx};
    endcase
  endfunction

  // Configuration and argument writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      meta_base_lo_r <= '0;
      meta_base_hi_r <= '0;
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_entries_r <= '0;
      page_count_r <= '0;
      reserve_r <= RESERVE_RESET;
      mig_share_r <= MIG_SHARE_RESET;
      hot_threshold_r <= HOT_RESET;
      cold_threshold_r <= COLD_RESET;
      dead_threshold_r <= DEAD_RESET;
      init_first_r <= '0;
      init_count_r <= '0;
      pool_base_r <= '0;
      pool_count_r <= '0;
      walk_first_r <= '0;
      walk_count_r <= '0;
      op_page_r <= '0;
      op_kind_r <= '0;
      base_index_r <= '0;
      base_data_r <= '0;
    end else if (write) begin
      if (in_base_data_r) base_data_r[base_word] <= i_apb_pwdata;
      case (addr_r)
        REG_CTRL: enable_r <= i_apb_pwdata[0];
        REG_META_BASE_LO: meta_base_lo_r <= i_apb_pwdata[31:META_ALIGN_BITS];
        REG_META_BASE_HI: meta_base_hi_r <= ADDR_HI_W'(i_apb_pwdata);
        REG_RING_BASE_LO: ring_base_lo_r <= i_apb_pwdata[31:RING_ALIGN_BITS];
        REG_RING_BASE_HI: ring_base_hi_r <= ADDR_HI_W'(i_apb_pwdata);
        REG_RING_ENTRIES: ring_entries_r <= i_apb_pwdata[31:RING_ENTRY_ALIGN_BITS];
        REG_PAGE_COUNT: page_count_r <= i_apb_pwdata;
        REG_RESERVE: reserve_r <= (i_apb_pwdata < RESERVE_MIN) ? RESERVE_MIN : i_apb_pwdata;
        REG_MIG_SHARE:
        mig_share_r <= (i_apb_pwdata > MIG_SHARE_MAX) ? 4'(MIG_SHARE_MAX) : i_apb_pwdata[3:0];
        REG_HOT_THRESH: hot_threshold_r <= 16'(i_apb_pwdata);
        REG_COLD_THRESH: cold_threshold_r <= 16'(i_apb_pwdata);
        REG_DEAD_THRESH: dead_threshold_r <= DEAD_W'(i_apb_pwdata);
        REG_INIT_FIRST: init_first_r <= PAGE_W'(i_apb_pwdata);
        REG_INIT_COUNT: init_count_r <= i_apb_pwdata;
        REG_POOL_BASE: pool_base_r <= CHUNK_W'(i_apb_pwdata);
        REG_POOL_COUNT: pool_count_r <= i_apb_pwdata;
        REG_WALK_FIRST: walk_first_r <= PAGE_W'(i_apb_pwdata);
        REG_WALK_COUNT: walk_count_r <= i_apb_pwdata;
        REG_PAGE_OP_PAGE: op_page_r <= PAGE_W'(i_apb_pwdata);
        REG_PAGE_OP_KIND: op_kind_r <= 3'(i_apb_pwdata);
        REG_BASE_INDEX: base_index_r <= BASE_IDX_W'(i_apb_pwdata);
        default: ;
      endcase
    end
  end

  // Start a command unless it is busy
  assign cmd_request = (write && addr_r == REG_CMD) ? CMD_COUNT'(write_bits) : '0;
  assign cmd_refuse  = cmd_request & i_cmd_busy;
  assign cmd_accept  = cmd_request & ~cmd_refuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_start_r <= '0;
      cmd_done_r  <= '0;
      cmd_error_r <= '0;
    end else begin
      cmd_start_r <= cmd_accept;
      cmd_done_r <= (cmd_done_r & ~((write && addr_r == REG_CMD_DONE) ? CMD_COUNT'(write_bits) : '0))
                    | i_cmd_done;
      cmd_error_r <= (cmd_error_r & ~((write && addr_r == REG_CMD_ERROR) ? CMD_COUNT'(write_bits) : '0))
                     | i_cmd_error | cmd_refuse;
    end
  end

  assign o_cmd_start = cmd_start_r;

  // Copy the shadow regions in the cycle the commit is accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      active_r <= '0;
    end else begin
      for (int region = 0; region < REGIONS; region++) begin
        if (write && in_shadow_r && region_index == 4'(region)) begin
          case (region_word)
            2'd0: shadow_r[region].first <= PAGE_W'(i_apb_pwdata);
            2'd1: shadow_r[region].count <= PAGE_W'(i_apb_pwdata);
            2'd2: shadow_r[region].mode <= 2'(i_apb_pwdata);
            default: begin
              shadow_r[region].base_idx <= BASE_IDX_W'(i_apb_pwdata);
              shadow_r[region].base_enable <= i_apb_pwdata[8];
            end
          endcase
        end
      end
      if (cmd_accept[CMD_REGION_COMMIT]) active_r <= shadow_r;
    end
  end

  // Register the reports at the boundary before counting them. They come out of deep
  // logic in their units, and counting them in the same cycle missed the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= '0;
    end else begin
      for (int source = 0; source < ERR_SOURCES; source++) begin
        report_valid_r[source] <= i_err[source].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (i_err[source].valid) begin
        report_kind_r[source] <= i_err[source].kind;
        report_addr_r[source] <= i_err[source].addr;
      end
    end
  end

  // Count the registered reports and pick the address of the lowest source
  always_comb begin
    err_seen = '0;
    err_any = 1'b0;
    err_reports = '0;
    err_first_addr = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (report_valid_r[source]) begin
        if (int'(report_kind_r[source]) < ERR_KINDS) err_seen[report_kind_r[source]] = 1'b1;
        err_any = 1'b1;
        err_reports = err_reports + 1'b1;
        err_first_addr = report_addr_r[source];
      end
    end
  end

  // A report sets its bit even in the cycle a write clears it
  assign err_clear = (write && addr_r == REG_ERR_STATUS) ? ERR_KINDS'(write_bits) : '0;
  assign err_status_nxt = (err_status_r & ~err_clear) | err_seen;

  // Mark the bits above the low byte whose lower bits are all ones, from flops alone. Each
  // mark is a wide AND of its own, kept as a net, because synthesis otherwise threaded the
  // low byte's carry through a chain of them.
  assign count_ones_below[COUNT_BYTE_W] = 1'b1;
  assign setup_ones_below[COUNT_BYTE_W] = 1'b1;
  for (genvar bit_index = COUNT_BYTE_W + 1; bit_index < 32; bit_index++) begin : g_ones_below
    assign count_ones_below[bit_index] = &err_count_r[bit_index-1:COUNT_BYTE_W];
    assign setup_ones_below[bit_index] = &setup_data_r[bit_index-1:COUNT_BYTE_W];
  end

  // Reports add on top of a value written in the same cycle, and the sum saturates
  assign err_count_nxt = (write && addr_r == REG_ERR_COUNT) ? add_reports(
      setup_data_r, setup_ones_below, err_reports
  ) : add_reports(
      err_count_r, count_ones_below, err_reports
  );

  // Add the reports of one cycle to a count, saturating
  // Only the low byte adds the reports. A bit above it flips when the low byte carries out
  // and every bit between them is one.
  function automatic logic [31:0] add_reports(
      logic [31:0] value, logic [31:COUNT_BYTE_W] ones_below, logic [REPORTS_W-1:0] reports);
    logic [COUNT_BYTE_W:0] low;
    logic [31:0] sum;

    low = {1'b0, value[COUNT_BYTE_W-1:0]} + (COUNT_BYTE_W + 1)'(reports);
    sum[COUNT_BYTE_W-1:0] = low[COUNT_BYTE_W-1:0];
    for (int bit_index = COUNT_BYTE_W; bit_index < 32; bit_index++) begin
      sum[bit_index] = value[bit_index] ^ (low[COUNT_BYTE_W] && ones_below[bit_index]);
    end
    add_reports = (low[COUNT_BYTE_W] && ones_below[31] && value[31]) ? '1 : sum;
  endfunction

  // Sticky error status, the address of the first error and the report count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      err_addr_r   <= '0;
      err_count_r  <= '0;
    end else begin
      err_status_r <= err_status_nxt;
      if (err_any && (err_status_r & ~err_clear) == '0) err_addr_r <= err_first_addr;
      err_count_r <= err_count_nxt;
    end
  end

  // Interrupt status and the registered interrupt line
  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (write && addr_r == REG_IRQ_ENABLE) irq_enable_nxt = IRQ_BITS'(i_apb_pwdata);
    irq_status_nxt = irq_status_r;
    if (write && addr_r == REG_IRQ_STATUS)
      irq_status_nxt = irq_status_nxt & ~IRQ_POOL_LOW'(write_bits);
    if (i_cmd_done != '0) irq_status_nxt[IRQ_DONE] = 1'b1;
    if (i_cmd_error != '0 || cmd_refuse != '0) irq_status_nxt[IRQ_CMD_ERROR] = 1'b1;
    if (err_any) irq_status_nxt[IRQ_ERROR] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_enable_r <= irq_enable_nxt;
      irq_status_r <= irq_status_nxt;
      irq_r <= |({i_pool_low, irq_status_nxt} & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // Register the event pulses, so the counters count a cycle late but start from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_pulse_r  <= '0;
      dn_dropped_r <= '0;
    end else begin
      cnt_pulse_r  <= i_cnt_pulse & CNT_EVENT_MASK;
      dn_dropped_r <= i_dn_dropped;
    end
  end

  // Both downstream channels can drop a response in the same cycle
  always_comb begin
    for (int index = 0; index < CNT_COUNT; index++) begin
      cnt_step[index] = STEP_W'(cnt_pulse_r[index]);
    end
    cnt_step[CNT_DN_DROPPED] = '0;
    for (int channel = 0; channel < DN_ERR_REPORTS; channel++) begin
      cnt_step[CNT_DN_DROPPED] = cnt_step[CNT_DN_DROPPED] + STEP_W'(dn_dropped_r[channel]);
    end
  end

  // Event counters wrap at 32 bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int index = 0; index < CNT_COUNT; index++) begin
        counter_r[index] <= counter_r[index] + 32'(cnt_step[index]);
      end
    end
  end

  // Configuration outputs
  always_comb begin
    o_cfg.enable = enable_r;
    o_cfg.meta_base = {meta_base_hi_r, meta_base_lo_r, META_ALIGN_BITS'(0)};
    o_cfg.ring_base = {ring_base_hi_r, ring_base_lo_r, RING_ALIGN_BITS'(0)};
    o_cfg.ring_entries = {ring_entries_r, RING_ENTRY_ALIGN_BITS'(0)};
    o_cfg.page_count = page_count_r;
    o_cfg.reserve = reserve_r;
    o_cfg.mig_share = mig_share_r;
    o_cfg.hot_threshold = hot_threshold_r;
    o_cfg.cold_threshold = cold_threshold_r;
    o_cfg.dead_threshold = dead_threshold_r;
    o_cmd_args.init_first = init_first_r;
    o_cmd_args.init_count = init_count_r;
    o_cmd_args.pool_base = pool_base_r;
    o_cmd_args.pool_count = pool_count_r;
    o_cmd_args.walk_first = walk_first_r;
    o_cmd_args.walk_count = walk_count_r;
    o_cmd_args.op_page = op_page_r;
    o_cmd_args.op_kind = op_kind_r;
    o_cmd_args.base_index = base_index_r;
    o_cmd_args.base_data = base_data_r;
  end

  assign o_active_regions = active_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_share_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mig_share_r <= 4'(MIG_SHARE_MAX))
    else $error("MIG_SHARE above its limit");
  a_reserve_min: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve_r >= RESERVE_MIN)
    else $error("RESERVE below its minimum");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_apb_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable
                                     && $stable({i_apb_paddr, i_apb_pwrite, i_apb_pwdata}))
    else $error("APB setup phase not followed by its access phase");
  for (genvar source = 0; source < ERR_SOURCES; source++) begin : g_err_check
    a_err_kind: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err[source].valid |-> int'(i_err[source].kind) < ERR_KINDS)
      else $error("error source %0d reports unknown kind %0d", source, i_err[source].kind);
  end

  // A report reaches the registers a cycle after the port. Check that every report is counted
  // and sets its bit then, and that ERR_ADDR takes the address of one that found ERR_STATUS clear.
  logic [ERR_SOURCES-1:0] err_valid;
  logic [ERR_SOURCES-1:0] err_arriving;
  logic [ERR_KINDS-1:0] err_port_seen;
  err_report_t [1:0][ERR_SOURCES-1:0] err_past_r;
  logic [ERR_SOURCES-1:0] err_addr_hit;

  always_ff @(posedge i_clk) err_past_r <= {err_past_r[0], i_err};

  always_comb begin
    err_port_seen = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      err_valid[source] = i_err[source].valid;
      err_arriving[source] = i_err[source].valid && i_rst_n;
      if (err_arriving[source] && int'(i_err[source].kind) < ERR_KINDS) begin
        err_port_seen[i_err[source].kind] = 1'b1;
      end
      err_addr_hit[source] = err_past_r[1][source].valid
          && err_past_r[1][source].addr == err_addr_r;
    end
  end

  a_err_recorded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && |err_valid |-> ##2 err_status_r != '0 && err_count_r != '0)
    else $error("error report left no trace in ERR_STATUS or ERR_COUNT");

  a_err_counted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !(write && addr_r == REG_ERR_COUNT)
    |=> err_count_r == ((33'($past(err_count_r)) + 33'($countones($past(err_arriving, 2)))
                         > 33'(32'hFFFF_FFFF))
                        ? '1 : $past(err_count_r) + 32'($countones($past(err_arriving, 2)))))
    else $error("ERR_COUNT %0d does not add the reports of two cycles before", err_count_r);
  a_err_bits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |err_arriving |-> ##2 (err_status_r & $past(err_port_seen, 2)) == $past(err_port_seen, 2))
    else $error("a reported error kind has no bit in ERR_STATUS");
  a_err_addr_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && $past(|err_arriving) && (err_status_r & ~err_clear) == '0 |=> |err_addr_hit)
    else $error("ERR_ADDR does not hold the address of a first report");
`endif
  // verilog_format: on

endmodule
