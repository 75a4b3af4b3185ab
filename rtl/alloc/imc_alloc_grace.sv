// Grace list for freed chunks

module imc_alloc_grace
  import imc_pkg::*;
#(
  parameter int unsigned DEPTH   = 32,
  parameter int unsigned EPOCH_W = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_free_valid,
  input chunk_t i_free_chunk,
  output logic o_free_ready,
  input logic [EPOCH_W-1:0] i_epoch_gen,
  output logic o_valid,
  output chunk_t o_chunk,
  input logic i_pop,
  output logic o_empty
);

  localparam int unsigned ENTRY_W = EPOCH_W + CHUNK_W;
  localparam logic [EPOCH_W-1:0] GRACE_EPOCHS = EPOCH_W'(2);

  logic full;
  logic [ENTRY_W-1:0] head;
  logic [EPOCH_W-1:0] head_tag;
  logic [EPOCH_W-1:0] age;

  assign o_free_ready = !full;
  assign {head_tag, o_chunk} = head;

  // Release the head once two read epochs have closed since its free
  assign age = i_epoch_gen - head_tag;
  assign o_valid = !o_empty && (age >= GRACE_EPOCHS);

  // Frees arrive in tag order, so only the head needs a check
  imc_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH)
  ) u_list (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_free_valid && !full),
    .i_data ({i_epoch_gen, i_free_chunk}),
    .o_full (full),
    .i_pop  (i_pop),
    .o_data (head),
    .o_empty(o_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("grace list released a chunk too early");
  a_list_in_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(u_list.count_r) <= DEPTH)
  else $error("grace list count past its depth");
  a_list_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(u_list.rd_ptr_r) + 32'(u_list.count_r)) % DEPTH == 32'(u_list.wr_ptr_r))
  else $error("grace list pointers differ from the count");
`endif

endmodule
