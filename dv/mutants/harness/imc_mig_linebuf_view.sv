// Line buffer as its slots see it

module imc_mig_linebuf_view
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic [1:0] i_valid,
  input id_t [1:0] i_id,
  input logic [1:0] i_error,
  input logic [SLOTS-1:0][READ_ID_W-1:0] i_next_id,
  output logic [SLOTS-1:0] o_taken,
  output logic o_valid,
  output logic o_slot,
  output logic [READ_ID_W-1:0] o_id,
  output logic o_error,
  input logic i_pop
);

  logic line_valid;
  logic line_slot;
  logic [READ_ID_W-1:0] line_id;
  logic line_error;
  data_t line_data;

  // Line data never steers the buffer and the head tag never reaches it, so the data
  // path is left out with its inputs held at zero
  imc_mig_linebuf u_linebuf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_id(i_id),
    .i_data('0),
    .i_error(i_error),
    .i_next_id(i_next_id),
    .o_taken(o_taken),
    .o_valid(line_valid),
    .o_slot(line_slot),
    .o_id(line_id),
    .o_error(line_error),
    .o_data(line_data),
    .i_pop(i_pop)
  );

  // Show the head line only while it is valid, as every reader qualifies it
  assign o_valid = line_valid;
  assign o_slot = line_valid && line_slot;
  assign o_id = line_valid ? line_id : '0;
  assign o_error = line_valid && line_error;

endmodule
