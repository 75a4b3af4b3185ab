// Onehunga-IMC shared definitions

package imc_pkg;

  // Bus widths
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Geometry of the flat space and of the chunk pool
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned PAGE_LINES = 64;
  localparam int unsigned GRANULE_BYTES = 16;
  localparam int unsigned LINE_GRANULES = LINE_BYTES / GRANULE_BYTES;
  localparam int unsigned CHUNK_BYTES = 512;
  localparam int unsigned CHUNK_GRANULES = CHUNK_BYTES / GRANULE_BYTES;
  localparam int unsigned PAGE_CHUNKS = 8;
  localparam int unsigned PAGE_GRANULES = PAGE_CHUNKS * CHUNK_GRANULES;
  localparam int unsigned ENTRY_BYTES = 128;
  localparam int unsigned ENTRY_BITS = ENTRY_BYTES * 8;

  localparam int unsigned LINE_W = 6;
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned CHUNK_W = 28;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned BUMP_W = 9;
  localparam int unsigned DEAD_W = 9;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BASE_IDX_W = 6;
  localparam int unsigned GRAN_W = 3;

  // Tracker tags, sized for the largest build
  localparam int unsigned RTAG_W = 7;
  localparam int unsigned WTAG_W = 6;
  localparam int unsigned TAG_W = 7;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Line encodings
  typedef enum logic [3:0] {
    CODE_ZERO   = 4'd0,
    CODE_REPEAT = 4'd1,
    CODE_B8D1   = 4'd2,
    CODE_B8D2   = 4'd3,
    CODE_B8D4   = 4'd4,
    CODE_B4D1   = 4'd5,
    CODE_B4D2   = 4'd6,
    CODE_B2D1   = 4'd7,
    CODE_BASE1  = 4'd8,
    CODE_BASE2  = 4'd9,
    CODE_BASE3  = 4'd10,
    CODE_RAW    = 4'd11,
    CODE_POISON = 4'd15
  } code_e;

  // Encoded length in bytes of every code
  function automatic logic [6:0] code_bytes(logic [3:0] code);
    unique case (code)
      CODE_ZERO:   code_bytes = 7'd0;
      CODE_REPEAT: code_bytes = 7'd8;
      CODE_B8D1:   code_bytes = 7'd17;
      CODE_B8D2:   code_bytes = 7'd25;
      CODE_B8D4:   code_bytes = 7'd41;
      CODE_B4D1:   code_bytes = 7'd22;
      CODE_B4D2:   code_bytes = 7'd38;
      CODE_B2D1:   code_bytes = 7'd38;
      CODE_BASE1:  code_bytes = 7'd16;
      CODE_BASE2:  code_bytes = 7'd32;
      CODE_BASE3:  code_bytes = 7'd48;
      CODE_RAW:    code_bytes = 7'd64;
      default:     code_bytes = 7'd0;
    endcase
  endfunction

  // Slot size in granules of every code
  function automatic logic [GRAN_W-1:0] code_granules(logic [3:0] code);
    unique case (code)
      CODE_ZERO:   code_granules = 3'd0;
      CODE_REPEAT: code_granules = 3'd1;
      CODE_B8D1:   code_granules = 3'd2;
      CODE_B8D2:   code_granules = 3'd2;
      CODE_B8D4:   code_granules = 3'd3;
      CODE_B4D1:   code_granules = 3'd2;
      CODE_B4D2:   code_granules = 3'd3;
      CODE_B2D1:   code_granules = 3'd3;
      CODE_BASE1:  code_granules = 3'd1;
      CODE_BASE2:  code_granules = 3'd2;
      CODE_BASE3:  code_granules = 3'd3;
      CODE_RAW:    code_granules = 3'd4;
      default:     code_granules = 3'd0;
    endcase
  endfunction

  // Codes 12 to 14 are unassigned and decode as an error
  function automatic logic code_is_valid(logic [3:0] code);
    code_is_valid = (code <= CODE_RAW) || (code == CODE_POISON);
  endfunction

  // Metadata entry
  typedef enum logic {
    PAGE_PACKED   = 1'b0,
    PAGE_UNPACKED = 1'b1
  } page_state_e;

  typedef struct packed {
    logic [3:0] code;
    logic [OFFSET_W-1:0] offset;
  } field_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic [DEAD_W-1:0] dead;
    logic [BUMP_W-1:0] bump;
    logic base_valid;
    logic [BASE_IDX_W-1:0] base_idx;
    logic [COUNT_W-1:0] chunks;
    logic state;
  } header_t;

  // Bit 0 of the entry is bit 0 of line 0's field; the header is the top word
  typedef struct packed {
    header_t header;
    chunk_t [PAGE_CHUNKS-1:0] ptr;
    field_t [PAGE_LINES-1:0] field;
  } entry_t;

  localparam int unsigned FIELD_BITS = $bits(field_t);
  localparam int unsigned HEADER_BITS = $bits(header_t);

  // Region modes
  typedef enum logic [1:0] {
    MODE_UNCOMPRESSED = 2'd0,
    MODE_COMPRESSED   = 2'd1,
    MODE_ADAPTIVE     = 2'd2
  } region_mode_e;

  typedef struct packed {
    logic [PAGE_W-1:0] first;
    logic [PAGE_W-1:0] count;
    logic [1:0] mode;
    logic base_enable;
    logic [BASE_IDX_W-1:0] base_idx;
  } region_t;

  // Page operations
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_INIT   = 3'd1,
    OP_PACK   = 3'd2,
    OP_UNPACK = 3'd3,
    OP_REPACK = 3'd4
  } page_op_e;

  // Downstream IDs
  // Read channel:  0xxxxxxx foreground read (read tracker)
  //                10xxxxxx read of a partial write (write tracker)
  //                11000xxx metadata fill (MSHR)
  //                11001000 free-ring read
  //                111sxxxx migration read (operation slot s)
  // Write channel: 10xxxxxx foreground write (write tracker)
  //                11000xxx metadata write-back (buffer)
  //                11001000 free-ring write
  //                1101000s migration write (operation slot s)
  localparam id_t DNID_RMW_BASE = 8'h80;
  localparam id_t DNID_FILL_BASE = 8'hC0;
  localparam id_t DNID_RING = 8'hC8;
  localparam id_t DNID_MIG_WR_BASE = 8'hD0;
  localparam id_t DNID_MIG_RD_BASE = 8'hE0;

  typedef enum logic [2:0] {
    DNC_FG_READ,
    DNC_RMW_READ,
    DNC_FG_WRITE,
    DNC_META,
    DNC_RING,
    DNC_MIG,
    DNC_NONE
  } dn_class_e;

  // Classify a read-channel ID
  function automatic dn_class_e dn_rd_class(id_t id);
    if (!id[7]) dn_rd_class = DNC_FG_READ;
    else if (!id[6]) dn_rd_class = DNC_RMW_READ;
    else if (id[5]) dn_rd_class = DNC_MIG;
    else if (id[4:3] == 2'b00) dn_rd_class = DNC_META;
    else if (id == DNID_RING) dn_rd_class = DNC_RING;
    else dn_rd_class = DNC_NONE;
  endfunction

  // Classify a write-channel ID
  function automatic dn_class_e dn_wr_class(id_t id);
    if (id[7:6] == 2'b10) dn_wr_class = DNC_FG_WRITE;
    else if (id[7:3] == 5'b11000) dn_wr_class = DNC_META;
    else if (id == DNID_RING) dn_wr_class = DNC_RING;
    else if (id[7:1] == 7'b1101000) dn_wr_class = DNC_MIG;
    else dn_wr_class = DNC_NONE;
  endfunction

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Read context that travels with a downstream read and comes back with its data
  typedef struct packed {
    logic [3:0] code;
    logic [1:0] gran;
    logic base_valid;
    logic [BASE_IDX_W-1:0] base_idx;
    logic counted;
    logic epoch;
  } rd_ctx_t;

  // Downstream requester ports (one per requester, valid/ready)
  typedef struct packed {
    addr_t addr;
    id_t id;
    logic [0:0] len;
    rd_ctx_t ctx;
  } dn_ar_t;

  // A write request carries one beat; a two-beat burst presents its beats back to back
  typedef struct packed {
    addr_t addr;
    id_t id;
    logic [0:0] len;
    data_t data;
    strb_t strb;
    logic last;
  } dn_w_t;

  typedef struct packed {
    id_t id;
    data_t data;
    logic [1:0] resp;
    logic last;
    rd_ctx_t ctx;
  } dn_r_t;

  typedef struct packed {
    id_t id;
    logic [1:0] resp;
  } dn_b_t;

  // Tracker to metadata cache: read lookups and reads of partial writes
  typedef enum logic [1:0] {
    LK_READ  = 2'd0,
    LK_RMW   = 2'd1,
    LK_WRITE = 2'd2
  } lookup_kind_e;

  typedef struct packed {
    logic [1:0] kind;
    tag_t tag;
    page_t page;
    line_t line;
  } meta_rd_req_t;

  // Compressor input and output
  typedef enum logic {
    SRC_FG  = 1'b0,
    SRC_MIG = 1'b1
  } comp_src_e;

  typedef struct packed {
    logic src;
    tag_t tag;
    page_t page;
    line_t line;
    data_t data;
    logic base_valid;
    logic [BASE_IDX_W-1:0] base_idx;
  } comp_req_t;

  // Encoded bytes start at byte 0 of data; bytes past the code's length are zero.
  // The line itself travels beside them, since an unpacked page stores it raw.
  typedef struct packed {
    logic src;
    tag_t tag;
    page_t page;
    line_t line;
    logic [3:0] code;
    data_t data;
    data_t raw;
    logic base_valid;
    logic [BASE_IDX_W-1:0] base_idx;
  } comp_rsp_t;

  // Metadata cache answers to the tracker
  typedef enum logic [2:0] {
    MRSP_ISSUED = 3'd0,
    MRSP_ZERO   = 3'd1,
    MRSP_ERROR  = 3'd2,
    MRSP_PARK   = 3'd3,
    MRSP_DONE   = 3'd4
  } meta_status_e;

  typedef enum logic [2:0] {
    PARK_MSHR_FILL = 3'd0,
    PARK_MSHR_FREE = 3'd1,
    PARK_WAY_FREE  = 3'd2,
    PARK_LOCK      = 3'd3,
    PARK_CHUNK     = 3'd4,
    PARK_REPLAY    = 3'd5
  } park_reason_e;

  typedef struct packed {
    logic [1:0] kind;
    tag_t tag;
    logic [2:0] status;
    logic [2:0] reason;
    logic [2:0] mshr;
    logic [3:0] code;
    logic [1:0] gran;
  } meta_rsp_t;

  // Foreground write finished downstream and in the metadata
  typedef struct packed {
    logic [WTAG_W-1:0] wtag;
    logic error;
  } meta_wdone_t;

  // Wake events broadcast to parked operations
  typedef struct packed {
    logic fill;
    logic [2:0] fill_mshr;
    logic fill_error;
    logic mshr_free;
    logic way_free;
    logic unlock;
    page_t unlock_page;
    logic chunk_refill;
  } wake_t;

  // Downstream error kinds reported to the registers
  typedef enum logic [3:0] {
    ERR_FG_READ    = 4'd0,
    ERR_FG_WRITE   = 4'd1,
    ERR_FILL       = 4'd2,
    ERR_CODE       = 4'd3,
    ERR_UNMATCHED  = 4'd4,
    ERR_MIG_READ   = 4'd5,
    ERR_MIG_WRITE  = 4'd6,
    ERR_WRITEBACK  = 4'd7,
    ERR_RING       = 4'd8
  } err_kind_e;

  localparam int unsigned ERR_KINDS = 9;

  typedef struct packed {
    logic valid;
    logic [3:0] kind;
    addr_t addr;
  } err_report_t;

  // Downstream master reports: R channel, then B channel
  localparam int unsigned DN_ERR_REPORTS = 2;
  localparam int unsigned DN_REPORT_R = 0;
  localparam int unsigned DN_REPORT_B = 1;

  // Reports the metadata cache can make in one cycle
  localparam int unsigned META_ERR_REPORTS = 4;

  // Allocator reports: ring reads, then ring writes
  localparam int unsigned ALLOC_ERR_REPORTS = 2;

  // Configuration held in the registers
  typedef struct packed {
    logic enable;
    addr_t meta_base;
    addr_t ring_base;
    logic [31:0] ring_entries;
    logic [31:0] page_count;
    logic [31:0] reserve;
    logic [3:0] mig_share;
    logic [15:0] hot_threshold;
    logic [15:0] cold_threshold;
    logic [DEAD_W-1:0] dead_threshold;
  } cfg_t;

  // Command arguments held in the registers
  typedef struct packed {
    page_t init_first;
    logic [31:0] init_count;
    chunk_t pool_base;
    logic [31:0] pool_count;
    page_t walk_first;
    logic [31:0] walk_count;
    page_t op_page;
    logic [2:0] op_kind;
    logic [BASE_IDX_W-1:0] base_index;
    data_t base_data;
  } cmd_args_t;

  // Register map
  localparam logic [11:0] REG_ID           = 12'h000;
  localparam logic [11:0] REG_VERSION      = 12'h004;
  localparam logic [11:0] REG_PARAMS0      = 12'h008;
  localparam logic [11:0] REG_PARAMS1      = 12'h00C;
  localparam logic [11:0] REG_CTRL         = 12'h010;
  localparam logic [11:0] REG_STATUS       = 12'h014;
  localparam logic [11:0] REG_META_BASE_LO = 12'h020;
  localparam logic [11:0] REG_META_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h028;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h02C;
  localparam logic [11:0] REG_RING_ENTRIES = 12'h030;
  localparam logic [11:0] REG_PAGE_COUNT   = 12'h034;
  localparam logic [11:0] REG_RESERVE      = 12'h038;
  localparam logic [11:0] REG_MIG_SHARE    = 12'h03C;
  localparam logic [11:0] REG_HOT_THRESH   = 12'h040;
  localparam logic [11:0] REG_COLD_THRESH  = 12'h044;
  localparam logic [11:0] REG_DEAD_THRESH  = 12'h048;
  localparam logic [11:0] REG_CMD          = 12'h060;
  localparam logic [11:0] REG_CMD_BUSY     = 12'h064;
  localparam logic [11:0] REG_CMD_DONE     = 12'h068;
  localparam logic [11:0] REG_CMD_ERROR    = 12'h06C;
  localparam logic [11:0] REG_INIT_FIRST   = 12'h080;
  localparam logic [11:0] REG_INIT_COUNT   = 12'h084;
  localparam logic [11:0] REG_POOL_BASE    = 12'h088;
  localparam logic [11:0] REG_POOL_COUNT   = 12'h08C;
  localparam logic [11:0] REG_WALK_FIRST   = 12'h090;
  localparam logic [11:0] REG_WALK_COUNT   = 12'h094;
  localparam logic [11:0] REG_PAGE_OP_PAGE = 12'h098;
  localparam logic [11:0] REG_PAGE_OP_KIND = 12'h09C;
  localparam logic [11:0] REG_BASE_INDEX   = 12'h0A0;
  localparam logic [11:0] REG_BASE_DATA    = 12'h0C0;
  localparam logic [11:0] REG_ERR_STATUS   = 12'h100;
  localparam logic [11:0] REG_ERR_ADDR_LO  = 12'h104;
  localparam logic [11:0] REG_ERR_ADDR_HI  = 12'h108;
  localparam logic [11:0] REG_ERR_COUNT    = 12'h10C;
  localparam logic [11:0] REG_IRQ_ENABLE   = 12'h110;
  localparam logic [11:0] REG_IRQ_STATUS   = 12'h114;
  localparam logic [11:0] REG_CNT_BASE     = 12'h180;
  localparam logic [11:0] REG_SHADOW_BASE  = 12'h200;
  localparam logic [11:0] REG_ACTIVE_BASE  = 12'h300;

  localparam logic [31:0] IMC_ID = 32'h494D_4301;
  localparam logic [31:0] IMC_VERSION = 32'h0001_0000;

  // Command bits of REG_CMD, REG_CMD_BUSY, REG_CMD_DONE and REG_CMD_ERROR
  localparam int unsigned CMD_INIT = 0;
  localparam int unsigned CMD_POOL_ADD = 1;
  localparam int unsigned CMD_FLUSH = 2;
  localparam int unsigned CMD_REGION_COMMIT = 3;
  localparam int unsigned CMD_WALK = 4;
  localparam int unsigned CMD_PAGE_OP = 5;
  localparam int unsigned CMD_BASE_LOAD = 6;
  localparam int unsigned CMD_BASE_RETIRE = 7;
  localparam int unsigned CMD_COUNT = 8;

  // Counters at REG_CNT_BASE + 4 * index
  localparam int unsigned CNT_RD_LINES = 0;
  localparam int unsigned CNT_WR_LINES = 1;
  localparam int unsigned CNT_META_HIT = 2;
  localparam int unsigned CNT_META_MISS = 3;
  localparam int unsigned CNT_GROW = 4;
  localparam int unsigned CNT_UNPACK = 5;
  localparam int unsigned CNT_PACK = 6;
  localparam int unsigned CNT_REPACK = 7;
  localparam int unsigned CNT_FREE_CHUNKS = 8;
  localparam int unsigned CNT_POOL_CHUNKS = 9;
  localparam int unsigned CNT_RING_HEAD = 10;
  localparam int unsigned CNT_RING_TAIL = 11;
  localparam int unsigned CNT_DN_DROPPED = 12;
  localparam int unsigned CNT_COUNT = 13;

endpackage
