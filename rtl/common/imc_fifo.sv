// Synchronous FIFO

module imc_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic o_full,
  input  logic i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic o_empty,
  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;
  assign o_full = (count_r == CNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_data = mem_r[rd_ptr_r];

  // Advance a pointer with wrap at DEPTH
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    next_ptr = (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      if (push && !pop) count_r <= count_r + 1'b1;
      else if (pop && !push) count_r <= count_r - 1'b1;
    end
  end

  // Storage needs no reset
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

`ifndef SYNTHESIS
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
    else $error("push into a full FIFO");
  a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
    else $error("pop from an empty FIFO");
`endif

endmodule
