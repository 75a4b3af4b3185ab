// Migration engine definitions

package imc_mig_pkg;
  import imc_pkg::*;

  localparam int unsigned SLOTS = 2;
  localparam int unsigned READ_IDS = 16;
  localparam int unsigned READ_ID_W = $clog2(READ_IDS);

  // One queued or running page operation
  typedef struct packed {
    page_t page;
    logic [2:0] kind;
    logic full;
    logic cmd;
  } mig_req_t;

  // Kinds that the engine runs
  function automatic logic kind_supported(logic [2:0] kind);
    kind_supported = (kind == OP_UNPACK);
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
