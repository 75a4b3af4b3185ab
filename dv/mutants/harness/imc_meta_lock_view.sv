// Lock slots as the metadata cache sees them

module imc_meta_lock_view
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned SLOTS = 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_req_valid,
  input logic i_req_slot,
  input page_t i_req_page,
  output logic o_req_ready,
  output logic o_lookup_valid,
  output logic o_lookup_slot,
  output page_t o_lookup_page,
  input logic i_lookup_take,
  input logic i_result_valid,
  input logic i_result_slot,
  input logic [ROW_W-1:0] i_result_row,
  input logic i_result_locked,
  input logic i_retry,
  input logic i_fill_fail,
  input page_t i_fill_page,
  output logic [SLOTS-1:0][ROW_W-1:0] o_row,
  input logic [SLOTS-1:0] i_pins_clear,
  output logic o_read_valid,
  output logic o_read_slot,
  input logic i_read_take,
  output logic o_refuse_valid,
  output logic o_refuse_slot,
  output page_t o_refuse_page,
  input logic i_refuse_take,
  output logic [SLOTS-1:0] o_held,
  input logic i_unlock_take,
  input logic i_unlock_slot
);

  logic read_valid;
  logic read_slot;

  // Every output but the read slot goes out as it is
  imc_meta_lock #(
    .META_ENTRIES(META_ENTRIES)
  ) u_lock (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(i_req_valid),
    .i_req_slot(i_req_slot),
    .i_req_page(i_req_page),
    .o_req_ready(o_req_ready),
    .o_lookup_valid(o_lookup_valid),
    .o_lookup_slot(o_lookup_slot),
    .o_lookup_page(o_lookup_page),
    .i_lookup_take(i_lookup_take),
    .i_result_valid(i_result_valid),
    .i_result_slot(i_result_slot),
    .i_result_row(i_result_row),
    .i_result_locked(i_result_locked),
    .i_retry(i_retry),
    .i_fill_fail(i_fill_fail),
    .i_fill_page(i_fill_page),
    .o_row(o_row),
    .i_pins_clear(i_pins_clear),
    .o_read_valid(read_valid),
    .o_read_slot(read_slot),
    .i_read_take(i_read_take),
    .o_refuse_valid(o_refuse_valid),
    .o_refuse_slot(o_refuse_slot),
    .o_refuse_page(o_refuse_page),
    .i_refuse_take(i_refuse_take),
    .o_held(o_held),
    .i_unlock_take(i_unlock_take),
    .i_unlock_slot(i_unlock_slot)
  );

  // Show the read slot only while a read is requested, as the cache reads it
  assign o_read_valid = read_valid;
  assign o_read_slot  = read_valid && read_slot;

endmodule
