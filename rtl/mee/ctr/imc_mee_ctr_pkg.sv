// Counter cache local definitions

package imc_mee_ctr_pkg;
  import imc_mee_pkg::*;

  // Sizes shared by the cache's modules
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned MAX_ROW_W = 9;
  localparam int unsigned MAX_SET_W = MAX_ROW_W - WAY_W;
  localparam int unsigned MAX_MSHR_W = 5;
  localparam int unsigned JOBS = 8;
  localparam int unsigned JOB_W = 3;
  localparam int unsigned WAITERS = 32;
  localparam int unsigned WAITER_W = 5;
  localparam int unsigned WB_SLOTS = 8;
  localparam int unsigned WB_W = 3;
  localparam int unsigned PATH_NODES = 8;
  localparam int unsigned ENTRY_W = BODY_W + NODE_CTR_W;

  // AES tags: fills carry their MSHR, write-backs their slot with the top bit set
  localparam int unsigned AES_TAG_WB_BIT = REQ_TAG_W - 1;

  // Request of a client, kept while it waits on a walk
  typedef struct packed {
    logic leaf_port;
    op_t op;
    logic inc;
    line_t line;
    logic slot;
    ctr_leaf_kind_e leaf_kind;
  } client_t;

  typedef enum logic [2:0] {
    PK_CLIENT  = 3'd0,
    PK_REPLAY  = 3'd1,
    PK_PROBE   = 3'd2,
    PK_STEP    = 3'd3,
    PK_INSTALL = 3'd4,
    PK_FLUSH   = 3'd5
  } pipe_kind_e;

  // One operation of the cache pipeline
  typedef struct packed {
    pipe_kind_e kind;
    client_t client;
    node_id_t node;
    logic [ROOT_IDX_W-1:0] child;
    logic [JOB_W-1:0] job;
    logic pin;
    logic alloc;
    logic fail;
    ctr_status_e fail_status;
    logic [MAX_MSHR_W-1:0] mshr;
    node_ctr_t nonce;
    logic top;
    logic [MAX_ROW_W-1:0] row;
    logic [MAX_SET_W-1:0] set;
  } pipe_op_t;

  // Outcome of an operation in the decision stage, for the walks
  typedef enum logic [2:0] {
    RES_DONE    = 3'd0,
    RES_HIT     = 3'd1,
    RES_ROOT    = 3'd2,
    RES_FETCH   = 3'd3,
    RES_RETRY   = 3'd4,
    RES_REJECT  = 3'd5,
    RES_PIN_OUT = 3'd6,
    RES_MISS    = 3'd7
  } pipe_res_e;

  typedef struct packed {
    logic valid;
    pipe_kind_e kind;
    logic [JOB_W-1:0] job;
    pipe_res_e res;
    logic dirty;
    logic [MAX_MSHR_W-1:0] mshr;
    logic want_dirty;
  } pipe_result_t;

  // Counter plus one. The carries come from a tree of prefix ANDs, because synthesis builds
  // the adder of a plain increment as a slow chain here.
  localparam int unsigned COUNTER_W = 64;

  function automatic logic [COUNTER_W-1:0] count_up(logic [COUNTER_W-1:0] value);
    logic [COUNTER_W-1:0] ones;
    ones = value;
    for (int span = 1; span < COUNTER_W; span = 2 * span) begin
      for (int position = COUNTER_W - 1; position >= span; position--) begin
        ones[position] = ones[position] && ones[position-span];
      end
    end
    return value ^ {ones[COUNTER_W-2:0], 1'b1};
  endfunction

  // Set of a node: the low index bits, spread by level
  function automatic logic [MAX_ROW_W-1:0] node_set(node_id_t node, int unsigned set_w);
    logic [MAX_ROW_W-1:0] spread;
    spread = {node.level, node.level, node.level};
    return (MAX_ROW_W'(node.index) ^ spread) & MAX_ROW_W'((1 << set_w) - 1);
  endfunction

  // Sum of two line addresses, its carries from a tree of prefix terms. Synthesis would share
  // a plain adder between the selected inputs of a multiplexer and so put it after the select.
  function automatic line_addr_t line_sum(line_addr_t left, line_addr_t right);
    line_addr_t carry_out;
    line_addr_t carry_pass;
    carry_out  = left & right;
    carry_pass = left ^ right;
    for (int span = 1; span < LINE_ADDR_W; span = 2 * span) begin
      for (int position = LINE_ADDR_W - 1; position >= span; position--) begin
        carry_out[position]  = carry_out[position]
                               || (carry_pass[position] && carry_out[position-span]);
        carry_pass[position] = carry_pass[position] && carry_pass[position-span];
      end
    end
    return (left ^ right) ^ {carry_out[LINE_ADDR_W-2:0], 1'b0};
  endfunction

  // Byte address of a node. The bases of every level sit in one array of eight, so that the
  // level never reads past its end.
  function automatic addr_t node_addr(mee_cfg_t cfg, node_id_t node);
    logic [MAX_LEVELS:0][LINE_ADDR_W-1:0] bases;
    bases = {cfg.level_base, cfg.ctr_base};
    return {line_sum(bases[node.level], LINE_ADDR_W'(node.index)), 6'b0};
  endfunction

  // Index of a leaf's ancestor at a level, as a choice of fixed shifts
  function automatic page_t path_index(page_t page, level_t level);
    page_t index;
    index = page;
    for (int step = 1; step <= MAX_LEVELS; step++) begin
      if (level == level_t'(step)) index = page >> (3 * step);
    end
    return index;
  endfunction

  // Set of a leaf's ancestor, picked from fixed shifts of the page, so that it is known soon
  // after the level
  function automatic logic [MAX_SET_W-1:0] path_set(page_t page, level_t level);
    logic [MAX_SET_W-1:0] set;
    set = '0;
    for (int step = 0; step <= MAX_LEVELS; step++) begin
      if (level == level_t'(step)) begin
        set = MAX_SET_W'(node_set({level_t'(step), path_index(page, level_t'(step))}, MAX_SET_W));
      end
    end
    return set;
  endfunction

endpackage
