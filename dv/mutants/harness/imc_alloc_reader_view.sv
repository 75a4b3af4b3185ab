// Free ring reader as the allocator drives and reads it

module imc_alloc_reader_view
  import imc_pkg::*;
#(
  parameter  int unsigned RING_COUNT_W = CHUNK_W + 1,
  localparam int unsigned LINE_ENTRIES = LINE_BYTES / 4,
  localparam int unsigned ENTRY_IDX_W  = $clog2(LINE_ENTRIES),
  localparam int unsigned ENTRY_CNT_W  = ENTRY_IDX_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input addr_t i_ring_base,
  input logic [31:0] i_head,
  input logic [RING_COUNT_W-1:0] i_readable,
  input logic i_hole_valid,
  input logic [31:0] i_hole_start,
  input logic i_hole_skip,
  input logic i_hold,
  input logic i_room,
  output logic o_ar_valid,
  output dn_ar_t o_ar,
  input logic i_ar_ready,
  input logic i_r_valid,
  input data_t i_r_data,
  input logic i_r_error,
  output logic o_busy,
  output logic o_done,
  output logic o_error,
  output logic [ENTRY_CNT_W-1:0] o_count,
  output addr_t o_addr,
  input logic i_advance,
  output chunk_t o_stage_chunk,
  output logic [ENTRY_CNT_W-1:0] o_stage_left
);

  chunk_t stage_chunk;

  // Advance only while an entry is staged, as the allocator does
  imc_alloc_reader #(
    .RING_COUNT_W(RING_COUNT_W)
  ) u_reader (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_base(i_ring_base),
    .i_head(i_head),
    .i_readable(i_readable),
    .i_hole_valid(i_hole_valid),
    .i_hole_start(i_hole_start),
    .i_hole_skip(i_hole_skip),
    .i_hold(i_hold),
    .i_room(i_room),
    .o_ar_valid(o_ar_valid),
    .o_ar(o_ar),
    .i_ar_ready(i_ar_ready),
    .i_r_valid(i_r_valid && o_busy && !o_ar_valid),
    .i_r_data(i_r_data),
    .i_r_error(i_r_error),
    .o_busy(o_busy),
    .o_done(o_done),
    .o_error(o_error),
    .o_count(o_count),
    .o_addr(o_addr),
    .i_advance(i_advance && (o_stage_left != '0)),
    .o_stage_chunk(stage_chunk),
    .o_stage_left(o_stage_left)
  );

  // Show the staged chunk only while an entry is staged, as the allocator reads it
  assign o_stage_chunk = (o_stage_left != '0) ? stage_chunk : '0;

endmodule
