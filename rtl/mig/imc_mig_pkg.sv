// Migration engine definitions

package imc_mig_pkg;
  import imc_pkg::*;

  localparam int unsigned SLOTS = 2;
  localparam int unsigned READ_IDS = 16;
  localparam int unsigned READ_ID_W = $clog2(READ_IDS);
  localparam int unsigned BASE_SLOTS = 2 ** BASE_IDX_W;
  localparam int unsigned MAX_REGIONS = 8;
  localparam int unsigned REGION_IDX_W = $clog2(MAX_REGIONS);

  // A walker visit asks the slot to pick the operation under the lock
  localparam logic [2:0] OP_DECIDE = OP_NONE;

  // One queued or running page operation
  typedef struct packed {
    page_t page;
    logic [2:0] kind;
    logic full;
    logic cmd;
    logic walk;
  } mig_req_t;

  // Policy request waiting for a free slot
  typedef struct packed {
    page_t page;
    logic [2:0] kind;
    logic [REGION_IDX_W-1:0] region;
  } policy_req_t;

  // What the region table says about one page
  typedef struct packed {
    logic hit;
    logic [REGION_IDX_W-1:0] index;
    logic [1:0] mode;
    logic base_enable;
    logic [BASE_IDX_W-1:0] base_idx;
  } region_info_t;

  // Region table as the lookups use it, with the end page precomputed
  typedef struct packed {
    page_t first;
    logic [PAGE_W:0] last;
    logic [1:0] mode;
    logic base_enable;
    logic [BASE_IDX_W-1:0] base_idx;
  } region_span_t;

  // One block write of a page operation, kept until its B
  typedef struct packed {
    line_t first;
    line_t last;
    logic [GRAN_W-1:0] granules;
  } write_rec_t;

  // Compressed line with its slot size, decoded before the line is buffered. Only the
  // fields a slot uses are kept, so the queue of these stays within a flop array.
  typedef struct packed {
    logic [GRAN_W-1:0] granules;
    tag_t tag;
    line_t line;
    logic [3:0] code;
    data_t data;
  } mig_rsp_t;

  // Pick between two requesters, turn about when both ask
  function automatic logic pick_of_two(logic [1:0] request, logic last);
    pick_of_two = request[1] && (!request[0] || !last);
  endfunction

  // Kinds that firmware may force with PAGE_OP
  function automatic logic kind_supported(logic [2:0] kind);
    kind_supported = (kind == OP_PACK) || (kind == OP_UNPACK) || (kind == OP_REPACK);
  endfunction

  // DRAM address of a line in an unpacked page, from its chunk and its place in the chunk
  function automatic addr_t unpacked_addr(chunk_t chunk, logic [2:0] place);
    unpacked_addr = ADDR_W'({chunk, place, 6'b0});
  endfunction

  // Flat address of a line, for error reports
  function automatic addr_t flat_addr(page_t page, line_t line);
    flat_addr = ADDR_W'({page, line, 6'b0});
  endfunction

endpackage
