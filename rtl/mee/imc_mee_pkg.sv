// Memory encryption engine shared definitions

package imc_mee_pkg;

  // Bus widths
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Lines, pages and protected geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned PAGE_LINES = 64;
  localparam int unsigned LINE_ADDR_W = ADDR_W - 6;
  localparam int unsigned PAGE_ADDR_W = ADDR_W - 12;
  localparam int unsigned PAGE_W = 24;
  localparam int unsigned PAGES_W = PAGE_W + 1;
  localparam int unsigned LINE_W = 6;
  localparam int unsigned RLINE_W = PAGE_W + LINE_W;
  localparam int unsigned TAGBLK_W = RLINE_W - 3;

  // Counters, nodes and tags
  localparam int unsigned MAJOR_W = 64;
  localparam int unsigned MINOR_W = 6;
  localparam int unsigned MINOR_MAX = (1 << MINOR_W) - 1;
  localparam int unsigned NODE_CTR_W = 56;
  localparam int unsigned NODE_ARITY = 8;
  localparam int unsigned BODY_W = 448;
  localparam int unsigned MAC_W = 64;
  localparam int unsigned TAGS_PER_BLOCK = 8;
  localparam int unsigned MAX_LEVELS = 7;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned ROOT_CTRS = 64;
  localparam int unsigned ROOT_IDX_W = 6;

  // Crypto
  localparam int unsigned KEY_W = 256;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned KS_BLOCKS = 4;
  localparam int unsigned HASH_POWERS = 8;
  localparam int unsigned NONCE_W = 72;
  localparam logic [7:0] DOMAIN_KEYSTREAM = 8'h01;
  localparam logic [7:0] DOMAIN_DATA_TAG = 8'h02;
  localparam logic [7:0] DOMAIN_NODE_TAG = 8'h03;
  localparam logic [7:0] DOMAIN_HASH_KEY = 8'h04;

  // Fixed pipeline latencies, request to response
  localparam int unsigned AES_LAT = 16;
  localparam int unsigned HASH_LAT = 3;
  localparam int unsigned RD_EARLY = 2;

  // Line operation identifiers, sized for the largest build
  localparam int unsigned OP_IDX_W = 7;
  localparam int unsigned OP_W = OP_IDX_W + 1;
  localparam int unsigned REQ_TAG_W = 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [RLINE_W-1:0] rline_t;
  typedef logic [MAJOR_W-1:0] major_t;
  typedef logic [MINOR_W-1:0] minor_t;
  typedef logic [NODE_CTR_W-1:0] node_ctr_t;
  typedef logic [MAC_W-1:0] mac_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [REQ_TAG_W-1:0] req_tag_t;

  // Line operation: write flag and tracker index
  typedef struct packed {
    logic write;
    logic [OP_IDX_W-1:0] index;
  } op_t;

  // Line counter
  typedef struct packed {
    major_t major;
    minor_t minor;
  } line_ctr_t;

  // Node in the tree: level 0 is the leaf block of a page
  typedef struct packed {
    level_t level;
    page_t index;
  } node_id_t;

  // Leaf block and internal node bodies
  typedef struct packed {
    logic [PAGE_LINES-1:0][MINOR_W-1:0] minors;
    major_t major;
  } leaf_body_t;

  typedef logic [NODE_ARITY-1:0][NODE_CTR_W-1:0] node_body_t;

  // Configuration from the registers
  typedef struct packed {
    logic enable;
    logic bypass_en;
    logic lockdown;
    logic init_done;
    logic [PAGE_ADDR_W-1:0] data_base;
    logic [PAGES_W-1:0] data_pages;
    line_addr_t ctr_base;
    line_addr_t tag_base;
    line_addr_t tree_base;
    level_t tree_levels;
    logic [MAX_LEVELS:1][LINE_ADDR_W-1:0] level_base;
    logic [MAX_LEVELS:0][PAGES_W-1:0] level_nodes;
    logic [2:0] rekey_share;
  } mee_cfg_t;

  // Counter cache requests from the upstream unit
  typedef enum logic [1:0] {
    CTR_LOOKUP = 2'd0,
    CTR_INC    = 2'd1
  } ctr_kind_e;

  typedef enum logic [2:0] {
    CTR_OK        = 3'd0,
    CTR_MISS      = 3'd1,
    CTR_OVERFLOW  = 3'd2,
    CTR_FAIL_TAG  = 3'd3,
    CTR_FAIL_READ = 3'd4
  } ctr_status_e;

  typedef struct packed {
    op_t op;
    ctr_kind_e kind;
    page_t page;
    line_t line;
  } ctr_req_t;

  typedef struct packed {
    op_t op;
    ctr_status_e status;
    line_ctr_t ctr;
  } ctr_rsp_t;

  // Counter cache requests from the re-encryption engine
  typedef enum logic [1:0] {
    CTR_LEAF_GET  = 2'd0,
    CTR_LEAF_BUMP = 2'd1,
    CTR_LEAF_DROP = 2'd2
  } ctr_leaf_kind_e;

  typedef struct packed {
    logic slot;
    ctr_leaf_kind_e kind;
    page_t page;
  } ctr_leaf_req_t;

  typedef struct packed {
    logic slot;
    ctr_status_e status;
    leaf_body_t leaf;
  } ctr_leaf_rsp_t;

  // Tag cache requests
  typedef enum logic [1:0] {
    TAG_READ  = 2'd0,
    TAG_WRITE = 2'd1
  } tag_kind_e;

  typedef enum logic [1:0] {
    TAG_OK        = 2'd0,
    TAG_FAIL_READ = 2'd1
  } tag_status_e;

  typedef struct packed {
    req_tag_t tag;
    tag_kind_e kind;
    rline_t line;
    mac_t mac;
  } tag_req_t;

  typedef struct packed {
    req_tag_t tag;
    tag_status_e status;
    mac_t mac;
  } tag_rsp_t;

  // AES engine requests and responses
  typedef enum logic [1:0] {
    AES_SRC_UP    = 2'd0,
    AES_SRC_CTR   = 2'd1,
    AES_SRC_REKEY = 2'd2
  } aes_src_e;

  typedef enum logic {
    AES_DATA = 1'b0,
    AES_NODE = 1'b1
  } aes_kind_e;

  typedef struct packed {
    req_tag_t tag;
    aes_kind_e kind;
    level_t level;
    line_addr_t where;
    logic [NONCE_W-1:0] nonce;
  } aes_req_t;

  typedef struct packed {
    aes_src_e src;
    req_tag_t tag;
    data_t keystream;
    mac_t mask;
  } aes_rsp_t;

  // Downstream requests and responses
  typedef enum logic [1:0] {
    DN_SRC_UP    = 2'd0,
    DN_SRC_CTR   = 2'd1,
    DN_SRC_TAG   = 2'd2,
    DN_SRC_REKEY = 2'd3
  } dn_src_e;

  typedef enum logic [1:0] {
    DN_DATA   = 2'd0,
    DN_NODE   = 2'd1,
    DN_TAGBLK = 2'd2,
    DN_PLAIN  = 2'd3
  } dn_kind_e;

  typedef struct packed {
    req_tag_t tag;
    dn_kind_e kind;
    addr_t addr;
  } dn_rd_req_t;

  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
    data_t data;
    mac_t hash;
    logic error;
  } dn_rd_rsp_t;

  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
  } dn_early_t;

  typedef struct packed {
    req_tag_t tag;
    dn_kind_e kind;
    addr_t addr;
    data_t data;
    strb_t strb;
    mac_t mask;
  } dn_wr_req_t;

  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
    mac_t mac;
  } dn_sig_t;

  // Write answers. A write that lockdown keeps from DRAM is answered as unsent, never as an
  // error, because its owner must fail it without reporting a DRAM error.
  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
    logic error;
    logic unsent;
  } dn_b_t;

  // Re-encryption handshakes with the upstream unit
  localparam int unsigned REKEY_SLOTS = 2;

  typedef struct packed {
    op_t op;
    page_t page;
  } rekey_req_t;

  typedef struct packed {
    logic valid;
    page_t page;
  } rekey_lock_t;

  typedef struct packed {
    logic slot;
    logic ok;
    page_t page;
  } rekey_done_t;

  // Error reports
  typedef enum logic [2:0] {
    ERR_DATA_TAG  = 3'd0,
    ERR_NODE_TAG  = 3'd1,
    ERR_READ      = 3'd2,
    ERR_WRITE     = 3'd3,
    ERR_REKEY     = 3'd4
  } err_kind_e;

  localparam int unsigned ERR_KINDS = 5;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    addr_t addr;
  } err_rpt_t;

  // Event counts for the registers, one pulse per event
  typedef struct packed {
    logic read;
    logic write;
    logic bypass;
    logic ctr_miss;
    logic tag_miss;
    logic rekey;
  } perf_evt_t;

  // Node address of level k, index i, from the geometry
  function automatic line_addr_t node_line(mee_cfg_t cfg, level_t level, page_t index);
    if (level == '0) begin
      return cfg.ctr_base + LINE_ADDR_W'(index);
    end
    return cfg.level_base[level] + LINE_ADDR_W'(index);
  endfunction

  // Leaf block fields
  function automatic minor_t leaf_minor(leaf_body_t leaf, line_t line);
    return leaf.minors[line];
  endfunction

endpackage
