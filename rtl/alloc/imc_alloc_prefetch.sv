// Chunk prefetch buffer

module imc_alloc_prefetch
  import imc_pkg::*;
#(
  parameter  int unsigned DEPTH = 32,
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_push0,
  input chunk_t i_chunk0,
  input logic i_push1,
  input chunk_t i_chunk1,
  input logic i_pop,
  output chunk_t o_chunk,
  output logic o_from_ring,
  output logic o_empty,
  output logic [CNT_W-1:0] o_count
);

  chunk_t mem_r[DEPTH];
  logic [DEPTH-1:0] from_ring_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [PTR_W-1:0] second_ptr;
  logic [1:0] pushes;
  (* keep *) logic [CNT_W-1:0] count_pushed;
  (* keep *) logic [CNT_W-1:0] count_popped;
  (* keep *) logic [PTR_W-1:0] rd_ptr_next;
  logic [PTR_W-1:0] wr_ptr_next;
  logic tail_free;
  logic next_free;

  assign o_chunk = mem_r[rd_ptr_r];
  assign o_from_ring = from_ring_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign pushes = {1'b0, i_push0} + {1'b0, i_push1};

  // Port 1 lands behind port 0 when both push
  assign second_ptr = i_push0 ? wr_ptr_next : wr_ptr_r;

  // Pointers and occupancy. The pop comes late, so it only picks the count and head with or
  // without it, and the kept nets stop synthesis from folding it back into the adders.
  assign count_pushed = count_r + CNT_W'(pushes);
  assign count_popped = count_pushed - CNT_W'(1);
  assign rd_ptr_next = rd_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(pushes);
      if (i_pop) rd_ptr_r <= rd_ptr_next;
      count_r <= i_pop ? count_popped : count_pushed;
    end
  end

  // Storage needs no reset. Port 0 carries ring lines, port 1 everything else. The two free
  // slots at the tail are written every cycle, so the late push decisions stay off the wide
  // write enables: the first with port 0's chunk when it pushes, else port 1's, the second
  // with port 1's. A slot that no push fills is still free.
  assign wr_ptr_next = wr_ptr_r + 1'b1;
  assign tail_free   = count_r < CNT_W'(DEPTH);
  assign next_free   = count_r < CNT_W'(DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (tail_free) begin
      mem_r[wr_ptr_r] <= i_push0 ? i_chunk0 : i_chunk1;
      from_ring_r[wr_ptr_r] <= i_push0;
    end
    if (next_free) begin
      mem_r[wr_ptr_next] <= i_chunk1;
      from_ring_r[wr_ptr_next] <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "prefetch depth must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(count_r) + 32'(pushes) - 32'(i_pop)) <= DEPTH)
  else $error("push into a full prefetch buffer");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty prefetch buffer");
  a_count_in_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("prefetch count past its depth");
  a_port1_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push1 |=> mem_r[$past(
      second_ptr
  )] == $past(
      i_chunk1
  ) && !from_ring_r[$past(
      second_ptr
  )])
  else $error("port 1 chunk not at its slot");
  a_write_behind_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == rd_ptr_r + PTR_W'(count_r))
  else $error("prefetch pointers differ from the count");
`endif

endmodule
