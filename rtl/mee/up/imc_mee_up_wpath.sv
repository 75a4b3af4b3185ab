// Write beats gathered into line operations

module imc_mee_up_wpath
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS),
  localparam int unsigned WR_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Line operations of accepted AWs, in order
  input logic i_op_push,
  input logic [WR_W-1:0] i_op_index,
  input logic [7:0] i_op_beats,
  output logic o_op_full,

  input  data_t i_wdata,
  input  strb_t i_wstrb,
  input  logic  i_wvalid,
  output logic  o_wready,

  // Completed lines to the data path
  output logic o_line_valid,
  output logic [WR_W-1:0] o_line_index,
  output logic o_line_full,
  output data_t o_line_data,
  output strb_t o_line_strb,
  input logic i_line_ready,
  output logic o_wdata_valid,
  output logic [SLOT_W-1:0] o_wdata_slot
);

  localparam int unsigned REC_W = WR_W + 8;
  localparam int unsigned OP_DEPTH = 128;

  logic rec_empty;
  logic [REC_W-1:0] rec;
  logic [WR_W-1:0] rec_index;
  logic [7:0] rec_beats;
  logic rec_pop;
  logic [$clog2(OP_DEPTH+1)-1:0] rec_count;

  // Beats of the line gathered so far
  logic [7:0] beat_r;
  data_t acc_data_r;
  strb_t acc_strb_r;
  data_t merged_data;
  strb_t merged_strb;
  logic beat_take;
  logic line_end;
  logic line_valid_r;

  // Write the record a cycle after the AW side makes it, off the burst arithmetic
  logic op_push_r;
  logic [REC_W-1:0] op_new_r;
  logic op_fifo_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_push_r <= 1'b0;
    else op_push_r <= i_op_push;
  end

  always_ff @(posedge i_clk) begin
    if (i_op_push) op_new_r <= {i_op_index, i_op_beats};
  end

  assign o_op_full = (32'(rec_count) + 32'(op_push_r)) >= OP_DEPTH;

  imc_fifo #(
    .WIDTH(REC_W),
    .DEPTH(OP_DEPTH)
  ) u_op_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (op_push_r),
    .i_data (op_new_r),
    .o_full (op_fifo_full),
    .i_pop  (rec_pop),
    .o_data (rec),
    .o_empty(rec_empty),
    .o_count(rec_count)
  );

  assign {rec_index, rec_beats} = rec;

  // Take a beat while the finished line can leave
  assign o_wready = i_rst_n && !rec_empty && (!line_valid_r || i_line_ready);
  assign beat_take = i_wvalid && o_wready;
  assign line_end = (beat_r == rec_beats);
  assign rec_pop = beat_take && line_end;

  always_comb begin
    merged_data = (beat_r == '0) ? '0 : acc_data_r;
    merged_strb = (beat_r == '0) ? '0 : acc_strb_r;
    for (int b = 0; b < STRB_W; b++) begin
      if (i_wstrb[b]) merged_data[8*b+:8] = i_wdata[8*b+:8];
    end
    merged_strb = merged_strb | i_wstrb;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      line_valid_r <= 1'b0;
    end else begin
      if (beat_take) beat_r <= line_end ? '0 : beat_r + 8'd1;
      if (beat_take && line_end) line_valid_r <= 1'b1;
      else if (i_line_ready) line_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      acc_data_r <= merged_data;
      acc_strb_r <= merged_strb;
    end
    if (beat_take && line_end) begin
      o_line_index <= rec_index;
    end
  end

  assign o_line_valid  = line_valid_r;
  assign o_line_data   = acc_data_r;
  assign o_line_strb   = acc_strb_r;
  assign o_line_full   = &acc_strb_r;
  assign o_wdata_valid = line_valid_r && i_line_ready;
  assign o_wdata_slot  = SLOT_W'(o_line_index) + SLOT_W'(READ_TRACKERS);

`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_op_push |-> !o_op_full) and (op_push_r |-> !op_fifo_full))
  else $error("write line record queue overflow");
  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rec_empty |-> beat_r <= rec_beats)
  else $error("beat count past its line");
  a_rec_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rec_count) <= OP_DEPTH)
  else $error("record count out of range");
`endif

endmodule
