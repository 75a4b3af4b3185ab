// Encryption engine registers

module imc_mee_regs
  import imc_mee_pkg::*;
#(
  parameter int unsigned ERR_PORTS = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input logic i_apb_psel,
  input logic i_apb_penable,
  input logic i_apb_pwrite,
  input logic [APB_ADDR_W-1:0] i_apb_paddr,
  input logic [APB_DATA_W-1:0] i_apb_pwdata,
  // Writes take the whole word, and protection restricts no register
  // verilator lint_off UNUSEDSIGNAL
  input logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input logic [2:0] i_apb_pprot,
  // verilator lint_on UNUSEDSIGNAL
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,

  // Configuration and commands
  output mee_cfg_t o_cfg,
  output logic [KEY_W-1:0] o_key,
  output logic o_key_load,
  input logic i_key_busy,
  input logic i_key_done,
  output logic o_init_start,
  input logic i_init_busy,
  input logic i_init_done,
  input logic i_init_error,
  output logic o_flush_start,
  input logic i_flush_busy,
  input logic i_flush_done,
  input logic i_flush_error,

  // Status sources
  input logic i_idle,
  input err_rpt_t [ERR_PORTS-1:0] i_err,
  input perf_evt_t i_perf,
  input logic [ROOT_CTRS-1:0][NODE_CTR_W-1:0] i_root,

  output logic o_irq
);

  // Register offsets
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
  localparam logic [11:0] REG_CNT_REKEY = 12'h0B4;

  localparam logic [31:0] ID_VALUE = 32'h4D45_4501;
  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned KEY_WORDS = KEY_W / WORD_W;
  localparam int unsigned ADDR_HI_W = ADDR_W - 32;
  localparam int unsigned EVENTS = 6;

  // CTRL, STATUS and CMD_STATUS bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_BYPASS_EN = 1;
  localparam int unsigned CTRL_FAIL_LOCK = 2;
  localparam int unsigned CMD_KEY_LOAD = 0;
  localparam int unsigned CMD_INIT = 1;
  localparam int unsigned CMD_FLUSH = 2;
  localparam int unsigned COMMANDS = 3;
  localparam int unsigned CMD_STATUS_STRIDE = 4;
  localparam int unsigned CMD_STATUS_ENABLE_ERROR = 12;
  localparam int unsigned IRQ_EN_CMD = 8;
  localparam int unsigned IRQ_EN_W = IRQ_EN_CMD + 1;
  localparam logic [IRQ_EN_W-1:0] IRQ_EN_MASK = IRQ_EN_W'((1 << IRQ_EN_CMD) | ((1 << ERR_KINDS) - 1));

  localparam int unsigned REPORTS_W = $clog2(ERR_PORTS + 1);
  localparam int unsigned COUNT_BYTE_W = 8;

  // APB access
  logic setup;
  logic access;
  logic ready_r;
  logic commit;
  logic write;
  logic [11:0] addr;
  logic [11:0] addr_r;
  logic mapped;
  logic mapped_r;
  logic in_key;
  logic in_counters;
  logic in_root;
  logic in_key_r;
  logic in_counters_r;
  logic in_root_r;
  logic [WORD_W-1:0] wdata;
  logic [WORD_W-1:0] wdata_r;
  logic write_r;
  logic [WORD_W-1:0] read_data;
  logic [WORD_W-1:0] prdata_r;
  logic [WORD_W-1:0] root_word;
  logic [WORD_W-1:0] counter_word;
  logic config_write;

  // Configuration registers
  logic enable_r;
  logic bypass_en_r;
  logic fail_lock_r;
  logic lockdown_r;
  logic [KEY_WORDS-1:0][WORD_W-1:0] key_r;
  logic [PAGE_ADDR_W-1:0] data_base_r;
  logic [PAGES_W-1:0] data_pages_r;
  line_addr_t ctr_base_r;
  line_addr_t tag_base_r;
  line_addr_t tree_base_r;
  logic [2:0] rekey_share_r;
  logic [IRQ_EN_W-1:0] irq_en_r;

  // Geometry
  logic [MAX_LEVELS:1][PAGES_W-1:0] nodes;
  level_t tree_levels;
  logic [PAGES_W-1:0] tree_lines;
  logic [MAX_LEVELS:1][LINE_ADDR_W-1:0] level_base;
  logic layout_ok;
  logic pages_ok;

  // Commands
  logic [COMMANDS-1:0] cmd_request;
  logic [COMMANDS-1:0] cmd_first;
  logic [COMMANDS-1:0] cmd_allowed;
  logic [COMMANDS-1:0] cmd_accept;
  logic [COMMANDS-1:0] cmd_refuse;
  logic [COMMANDS-1:0] cmd_busy_r;
  logic [COMMANDS-1:0] cmd_done_r;
  logic [COMMANDS-1:0] cmd_error_r;
  logic [COMMANDS-1:0] cmd_start_r;
  logic [COMMANDS-1:0] cmd_end;
  logic [COMMANDS-1:0] cmd_fail;
  logic [COMMANDS-1:0] clear_done;
  logic [COMMANDS-1:0] clear_error;
  logic any_busy;
  logic key_valid_r;
  logic key_fresh_r;
  logic init_ok_r;
  logic idle_r;
  logic geometry_allowed;
  logic geometry_write;
  logic enable_request;
  logic enable_allowed;
  logic enable_error_r;
  logic [WORD_W-1:0] cmd_status;

  // Errors, events and interrupt
  logic [ERR_KINDS-1:0] err_seen;
  logic [ERR_KINDS-1:0] err_clear;
  logic [ERR_KINDS-1:0] err_status_r;
  logic err_any;
  logic err_integrity;
  logic [REPORTS_W-1:0] err_reports;
  addr_t err_first_addr;
  addr_t err_addr_r;
  logic [31:0] err_count_r;
  logic [EVENTS-1:0] perf_r;
  logic [EVENTS-1:0][31:0] counter_r;
  logic [2:0] counter_index;
  logic irq_r;

  // Decode the address in the setup phase
  assign setup = i_apb_psel && !i_apb_penable;
  assign addr = i_apb_paddr;
  assign in_key = (addr[11:5] == REG_KEY0[11:5]);
  assign in_counters = (addr >= REG_CNT_READS) && (addr <= REG_CNT_REKEY);
  assign in_root = (addr[11:9] == 3'b100);
  assign mapped = (addr[1:0] == 2'b00) && (in_key || in_counters || in_root || addr inside {
      REG_ID, REG_CTRL, REG_STATUS, REG_CMD, REG_CMD_STATUS,
      REG_DATA_BASE_LO, REG_DATA_BASE_HI, REG_DATA_PAGES,
      REG_CTR_BASE_LO, REG_CTR_BASE_HI, REG_TAG_BASE_LO, REG_TAG_BASE_HI,
      REG_TREE_BASE_LO, REG_TREE_BASE_HI, REG_TREE_LEVELS,
      REG_TREE_BYTES_LO, REG_TREE_BYTES_HI, REG_REKEY_SHARE,
      REG_ERR_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_COUNT, REG_IRQ_EN});

  // Hold the decode, direction and write data for the access phase, which APB keeps
  // stable. The setup phase of the first transfer can fall in the last cycle of reset,
  // so these registers take no reset.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      addr_r <= addr;
      mapped_r <= mapped;
      in_key_r <= in_key;
      in_counters_r <= in_counters;
      in_root_r <= in_root;
      write_r <= i_apb_pwrite;
      wdata_r <= i_apb_pwdata;
    end
  end

  // Complete every access after one wait state
  assign access = i_apb_psel && i_apb_penable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= access && !ready_r;
    end
  end

  // The access completes in the cycle after its wait state. Writes take effect from
  // flops only, because the select and data inputs arrive late in the cycle.
  assign commit = ready_r;
  assign write = ready_r && write_r && mapped_r;
  assign wdata = wdata_r;
  assign config_write = write && !enable_r;
  assign o_apb_pready = ready_r && i_rst_n;
  assign o_apb_pslverr = commit && !mapped_r;

  // Select a root counter half and an event counter
  assign counter_index = 3'((addr_r - REG_CNT_READS) >> 2);

  always_comb begin
    logic [NODE_CTR_W-1:0] counter;
    counter = i_root[addr_r[8:3]];
    root_word = addr_r[2] ? WORD_W'(counter[NODE_CTR_W-1:WORD_W]) : counter[WORD_W-1:0];
    counter_word = '0;
    for (int index = 0; index < EVENTS; index++) begin
      if (counter_index == 3'(index)) counter_word = counter_r[index];
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    if (in_root_r) begin
      read_data = root_word;
    end else if (in_counters_r) begin
      read_data = counter_word;
    end else if (!in_key_r) begin
      case (addr_r)
        REG_ID: read_data = ID_VALUE;
        REG_CTRL: read_data = {29'd0, fail_lock_r, bypass_en_r, enable_r};
        REG_STATUS:
        read_data = {
          26'd0, i_idle && !any_busy, lockdown_r, init_ok_r, key_fresh_r, key_valid_r, enable_r
        };
        REG_CMD_STATUS: read_data = cmd_status;
        REG_DATA_BASE_LO: read_data = {data_base_r[19:0], 12'd0};
        REG_DATA_BASE_HI: read_data = 32'(data_base_r[PAGE_ADDR_W-1:20]);
        REG_DATA_PAGES: read_data = 32'(data_pages_r);
        REG_CTR_BASE_LO: read_data = {ctr_base_r[25:0], 6'd0};
        REG_CTR_BASE_HI: read_data = 32'(ctr_base_r[LINE_ADDR_W-1:26]);
        REG_TAG_BASE_LO: read_data = {tag_base_r[25:0], 6'd0};
        REG_TAG_BASE_HI: read_data = 32'(tag_base_r[LINE_ADDR_W-1:26]);
        REG_TREE_BASE_LO: read_data = {tree_base_r[25:0], 6'd0};
        REG_TREE_BASE_HI: read_data = 32'(tree_base_r[LINE_ADDR_W-1:26]);
        REG_TREE_LEVELS: read_data = 32'(tree_levels);
        REG_TREE_BYTES_LO: read_data = 32'({tree_lines, 6'd0});
        REG_TREE_BYTES_HI: read_data = 32'(ADDR_W'({tree_lines, 6'd0}) >> 32);
        REG_REKEY_SHARE: read_data = 32'(rekey_share_r);
        REG_ERR_STATUS: read_data = 32'(err_status_r);
        REG_ERR_ADDR_LO: read_data = err_addr_r[31:0];
        REG_ERR_ADDR_HI: read_data = 32'(err_addr_r[ADDR_W-1:32]);
        REG_ERR_COUNT: read_data = err_count_r;
        REG_IRQ_EN: read_data = 32'(irq_en_r);
        default: read_data = '0;
      endcase
    end
  end

  // Register the read data in the wait state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else begin
      prdata_r <= (access && !ready_r && !i_apb_pwrite && mapped_r) ? read_data : '0;
    end
  end

  assign o_apb_prdata = prdata_r;

  // Take the idle check in the wait state, so the engine-wide idle reaches one flop and not
  // the layout enables. Nothing that reads the layout can start in the cycle between, because
  // while disabled only a command starts such work, and commands arrive over this same port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= i_idle && !any_busy;
    end
  end

  // Region and page count writes, taken only while disabled and idle
  assign geometry_allowed = !enable_r && idle_r;

  always_comb begin
    case (addr_r)
      REG_DATA_BASE_LO, REG_DATA_BASE_HI, REG_DATA_PAGES, REG_CTR_BASE_LO, REG_CTR_BASE_HI,
      REG_TAG_BASE_LO, REG_TAG_BASE_HI, REG_TREE_BASE_LO, REG_TREE_BASE_HI:
      geometry_write = write && geometry_allowed;
      default: geometry_write = 1'b0;
    endcase
  end

  // Key, regions and page count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
      data_base_r <= '0;
      data_pages_r <= PAGES_W'(1);
      ctr_base_r <= '0;
      tag_base_r <= '0;
      tree_base_r <= '0;
    end else begin
      if (config_write && in_key_r) key_r[addr_r[4:2]] <= wdata;
      if (geometry_write) begin
        case (addr_r)
          REG_DATA_BASE_LO: data_base_r[19:0] <= wdata[31:12];
          REG_DATA_BASE_HI: data_base_r[PAGE_ADDR_W-1:20] <= wdata[ADDR_HI_W-1:0];
          REG_DATA_PAGES: data_pages_r <= wdata[PAGES_W-1:0];
          REG_CTR_BASE_LO: ctr_base_r[25:0] <= wdata[31:6];
          REG_CTR_BASE_HI: ctr_base_r[LINE_ADDR_W-1:26] <= wdata[ADDR_HI_W-1:0];
          REG_TAG_BASE_LO: tag_base_r[25:0] <= wdata[31:6];
          REG_TAG_BASE_HI: tag_base_r[LINE_ADDR_W-1:26] <= wdata[ADDR_HI_W-1:0];
          REG_TREE_BASE_LO: tree_base_r[25:0] <= wdata[31:6];
          REG_TREE_BASE_HI: tree_base_r[LINE_ADDR_W-1:26] <= wdata[ADDR_HI_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Key byte 0 sits in bits 31:24 of KEY0 and in bits 255:248 of the key
  always_comb begin
    for (int word = 0; word < KEY_WORDS; word++) begin
      o_key[KEY_W-1-WORD_W*word-:WORD_W] = key_r[word];
    end
  end

  // Share and interrupt enables, writable at any time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rekey_share_r <= 3'd2;
      irq_en_r <= '0;
    end else if (write) begin
      if (addr_r == REG_REKEY_SHARE) rekey_share_r <= wdata[2:0];
      if (addr_r == REG_IRQ_EN) irq_en_r <= wdata[IRQ_EN_W-1:0] & IRQ_EN_MASK;
    end
  end

  // Tree shape, level bases and the layout checks of ENABLE
  imc_mee_regs_geometry u_geometry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_capture(i_apb_psel),
    .i_setup_pages(i_apb_pwdata[PAGES_W-1:0]),
    .i_load(geometry_write && addr_r == REG_DATA_PAGES),
    .i_data_pages(data_pages_r),
    .i_data_base(data_base_r),
    .i_ctr_base(ctr_base_r),
    .i_tag_base(tag_base_r),
    .i_tree_base(tree_base_r),
    .o_nodes(nodes),
    .o_tree_levels(tree_levels),
    .o_tree_lines(tree_lines),
    .o_level_base(level_base),
    .o_layout_ok(layout_ok),
    .o_pages_ok(pages_ok)
  );

  // Commands: the lowest bit of a write is considered first, and the others of the
  // same write are refused as it makes a command busy
  assign any_busy = (cmd_busy_r != '0) || i_key_busy || i_init_busy || i_flush_busy;
  assign cmd_request = (write && addr_r == REG_CMD) ? wdata[COMMANDS-1:0] : '0;
  assign cmd_first = cmd_request & (~cmd_request + 1'b1);
  assign cmd_allowed[CMD_KEY_LOAD] = !enable_r && !any_busy && i_idle;
  assign cmd_allowed[CMD_INIT] = !enable_r && !any_busy && key_fresh_r;
  assign cmd_allowed[CMD_FLUSH] = !any_busy && init_ok_r;
  assign cmd_accept = cmd_first & cmd_allowed;
  assign cmd_refuse = cmd_request & ~cmd_accept;

  // Completion pulses of the three commands
  assign cmd_end = {i_flush_done, i_init_done, i_key_done};
  assign cmd_fail = {i_flush_done && i_flush_error, i_init_done && i_init_error, 1'b0};

  // Done and error bits, cleared by writing one
  always_comb begin
    for (int command = 0; command < COMMANDS; command++) begin
      clear_done[command] = write && addr_r == REG_CMD_STATUS && wdata[CMD_STATUS_STRIDE*command+1];
      clear_error[command] = write && addr_r == REG_CMD_STATUS
                             && wdata[CMD_STATUS_STRIDE*command+2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r  <= '0;
      cmd_done_r  <= '0;
      cmd_error_r <= '0;
      cmd_start_r <= '0;
    end else begin
      cmd_busy_r  <= (cmd_busy_r & ~cmd_end) | cmd_accept;
      cmd_done_r  <= (cmd_done_r & ~clear_done) | (cmd_end & cmd_busy_r);
      cmd_error_r <= (cmd_error_r & ~clear_error) | (cmd_fail & cmd_busy_r) | cmd_refuse;
      cmd_start_r <= cmd_accept;
    end
  end

  assign o_key_load = cmd_start_r[CMD_KEY_LOAD];
  assign o_init_start = cmd_start_r[CMD_INIT];
  assign o_flush_start = cmd_start_r[CMD_FLUSH];

  always_comb begin
    cmd_status = '0;
    for (int command = 0; command < COMMANDS; command++) begin
      cmd_status[CMD_STATUS_STRIDE*command]   = cmd_busy_r[command];
      cmd_status[CMD_STATUS_STRIDE*command+1] = cmd_done_r[command];
      cmd_status[CMD_STATUS_STRIDE*command+2] = cmd_error_r[command];
    end
    cmd_status[CMD_STATUS_ENABLE_ERROR] = enable_error_r;
  end

  // Key state. A KEY_LOAD drops the key until it ends and asks for a new INIT. An INIT
  // uses up the key when it starts, so a failed INIT also needs a new KEY_LOAD.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
      key_fresh_r <= 1'b0;
      init_ok_r   <= 1'b0;
    end else begin
      if (cmd_accept[CMD_KEY_LOAD]) begin
        key_valid_r <= 1'b0;
        key_fresh_r <= 1'b0;
        init_ok_r   <= 1'b0;
      end else if (i_key_done && cmd_busy_r[CMD_KEY_LOAD]) begin
        key_valid_r <= 1'b1;
        key_fresh_r <= 1'b1;
      end
      if (cmd_accept[CMD_INIT]) begin
        key_fresh_r <= 1'b0;
        init_ok_r   <= 1'b0;
      end else if (i_init_done && !i_init_error && cmd_busy_r[CMD_INIT]) begin
        init_ok_r <= 1'b1;
      end

      // A new geometry leaves the tree in DRAM and the root describing the old one
      if (geometry_write) begin
        init_ok_r <= 1'b0;
      end
    end
  end

  // CTRL: enabling needs every check, and clearing ENABLE is always taken
  assign enable_request = write && addr_r == REG_CTRL && wdata[CTRL_ENABLE] && !enable_r;
  assign enable_allowed = init_ok_r && !any_busy && pages_ok && layout_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      bypass_en_r <= 1'b0;
      fail_lock_r <= 1'b1;
      enable_error_r <= 1'b0;
    end else begin
      if (write && addr_r == REG_CTRL) begin
        if (!wdata[CTRL_ENABLE]) enable_r <= 1'b0;
        else if (enable_request && enable_allowed) enable_r <= 1'b1;
        if (!enable_r) begin
          bypass_en_r <= wdata[CTRL_BYPASS_EN];
          fail_lock_r <= wdata[CTRL_FAIL_LOCK];
        end
      end
      if (enable_request && !enable_allowed) begin
        enable_error_r <= 1'b1;
      end else if (write && addr_r == REG_CMD_STATUS && wdata[CMD_STATUS_ENABLE_ERROR]) begin
        enable_error_r <= 1'b0;
      end
    end
  end

  // Count the reports of this cycle and take the address of the lowest port
  always_comb begin
    err_seen = '0;
    err_any = 1'b0;
    err_integrity = 1'b0;
    err_reports = '0;
    err_first_addr = '0;
    for (int port = ERR_PORTS - 1; port >= 0; port--) begin
      if (i_err[port].valid) begin
        err_seen[i_err[port].kind] = 1'b1;
        err_any = 1'b1;
        err_reports = err_reports + 1'b1;
        err_first_addr = i_err[port].addr;
        if (i_err[port].kind inside {ERR_DATA_TAG, ERR_NODE_TAG}) err_integrity = 1'b1;
      end
    end
  end

  // A report sets its bit even in the cycle a write clears it
  assign err_clear = (write && addr_r == REG_ERR_STATUS) ? wdata[ERR_KINDS-1:0] : '0;

  // Add the reports of one cycle to a count, saturating
  // Only the low byte adds. The bits above flip along the run of ones above the
  // low byte when it carries, which avoids a full 32-bit carry chain.
  function automatic logic [31:0] add_reports(logic [31:0] value, logic [REPORTS_W-1:0] reports);
    logic [COUNT_BYTE_W:0] low;
    logic [31:0] ones_below;
    logic [31:0] sum;

    low = {1'b0, value[COUNT_BYTE_W-1:0]} + (COUNT_BYTE_W + 1)'(reports);
    sum[COUNT_BYTE_W-1:0] = low[COUNT_BYTE_W-1:0];
    ones_below = '0;
    ones_below[COUNT_BYTE_W] = 1'b1;
    for (int bit_index = COUNT_BYTE_W + 1; bit_index < 32; bit_index++) begin
      ones_below[bit_index] = ones_below[bit_index-1] && value[bit_index-1];
    end
    for (int bit_index = COUNT_BYTE_W; bit_index < 32; bit_index++) begin
      sum[bit_index] = value[bit_index] ^ (low[COUNT_BYTE_W] && ones_below[bit_index]);
    end
    add_reports = (low[COUNT_BYTE_W] && ones_below[31] && value[31]) ? '1 : sum;
  endfunction

  // Error status, first address, report count and lockdown
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      err_addr_r   <= '0;
      err_count_r  <= '0;
      lockdown_r   <= 1'b0;
    end else begin
      err_status_r <= (err_status_r & ~err_clear) | err_seen;
      if (err_any && (err_status_r & ~err_clear) == '0) err_addr_r <= err_first_addr;
      err_count_r <= add_reports(
          (write && addr_r == REG_ERR_COUNT) ? '0 : err_count_r, err_reports
      );
      if (err_integrity && fail_lock_r) lockdown_r <= 1'b1;
    end
  end

  // Event counters count a cycle late from flops and wrap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_r <= '0;
      counter_r <= '0;
    end else begin
      perf_r <= {
        i_perf.rekey, i_perf.tag_miss, i_perf.ctr_miss, i_perf.bypass, i_perf.write, i_perf.read
      };
      for (int index = 0; index < EVENTS; index++) begin
        if (write && in_counters_r && counter_index == 3'(index)) begin
          counter_r[index] <= 32'(perf_r[index]);
        end else begin
          counter_r[index] <= counter_r[index] + 32'(perf_r[index]);
        end
      end
    end
  end

  // Interrupt line from the status bits and their enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= ((err_status_r & irq_en_r[ERR_KINDS-1:0]) != '0)
               || (irq_en_r[IRQ_EN_CMD] && (cmd_done_r != '0 || cmd_error_r != '0
                                            || enable_error_r));
    end
  end

  assign o_irq = irq_r;

  // Configuration outputs
  always_comb begin
    o_cfg.enable = enable_r;
    o_cfg.bypass_en = bypass_en_r;
    o_cfg.lockdown = lockdown_r;
    o_cfg.init_done = init_ok_r;
    o_cfg.data_base = data_base_r;
    o_cfg.data_pages = data_pages_r;
    o_cfg.ctr_base = ctr_base_r;
    o_cfg.tag_base = tag_base_r;
    o_cfg.tree_base = tree_base_r;
    o_cfg.tree_levels = tree_levels;
    o_cfg.level_base = level_base;
    o_cfg.level_nodes[0] = data_pages_r;
    for (int level = 1; level <= MAX_LEVELS; level++) o_cfg.level_nodes[level] = nodes[level];
    o_cfg.rekey_share = rekey_share_r;
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_apb_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && access && !ready_r |=> access && $stable({i_apb_paddr, i_apb_pwrite, i_apb_pwdata}))
    else $error("APB transfer changed in its wait state");
  a_access_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r |-> access)
    else $error("APB transfer dropped before it completed");
  a_setup_access: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && setup |=> access)
    else $error("APB setup phase not followed by its access phase");
  a_lockdown_sticky: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && lockdown_r |=> lockdown_r)
    else $error("lockdown cleared without reset");
  a_lockdown_cause: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !lockdown_r ##1 lockdown_r |-> $past(err_integrity && fail_lock_r))
    else $error("lockdown without an integrity report under FAIL_LOCK");
  a_enable_checked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !enable_r ##1 enable_r |-> $past(enable_allowed))
    else $error("engine enabled with a failed check");
  a_config_frozen: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && enable_r |=> $stable({key_r, data_base_r, data_pages_r, ctr_base_r, tag_base_r,
                                     tree_base_r, bypass_en_r, fail_lock_r}))
    else $error("configuration changed while enabled");
  // The reset itself moves the layout, so the edge after it is left out. A write in the first
  // cycle out of reset is refused, because the reset clears the idle check.
  a_layout_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$stable({data_base_r, data_pages_r, ctr_base_r, tag_base_r, tree_base_r})
    |-> $past(!enable_r && !any_busy) && $past(i_rst_n && !enable_r && !any_busy && i_idle, 2))
    else $error("layout changed while enabled, with a command busy or with work in flight");
  a_one_start: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(cmd_start_r))
    else $error("two commands started together");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_accept != '0 |-> cmd_busy_r == '0)
    else $error("command started while another is busy");
  a_init_fresh: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_accept[CMD_INIT] |-> key_fresh_r && !enable_r)
    else $error("INIT started without a fresh key or while enabled");
  a_end_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_end != '0 |-> (cmd_end & ~cmd_busy_r) == '0)
    else $error("command ended while not busy");
  for (genvar port = 0; port < ERR_PORTS; port++) begin : g_err_check
    a_err_kind: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err[port].valid |-> int'(i_err[port].kind) < ERR_KINDS)
      else $error("error port %0d reports unknown kind %0d", port, i_err[port].kind);
  end
  a_err_recorded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && err_any |=> (err_status_r & $past(err_seen)) == $past(err_seen) && err_count_r != '0)
    else $error("error report left no trace in ERR_STATUS or ERR_COUNT");
`endif
  // verilog_format: on

endmodule
