// Counter cache FLUSH

module imc_mee_ctr_flush #(
  parameter  int unsigned ENTRIES = 256,
  localparam int unsigned ROW_W   = $clog2(ENTRIES)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_clear,

  input logic i_start,
  input logic [ENTRIES-1:0] i_valid,
  input logic [ENTRIES-1:0] i_dirty,
  output logic [ENTRIES-1:0] o_mark,

  // Write-back operations for the pipeline
  output logic o_op_valid,
  output logic [ROW_W-1:0] o_op_row,
  input logic i_op_grant,
  input logic i_mark_clear,
  input logic [ROW_W-1:0] i_mark_clear_row,

  // Write-backs of marked entries still waiting for their response
  input logic i_wb_busy,
  input logic i_wb_error,

  output logic o_done,
  output logic o_error,
  output logic o_active
);

  logic [ENTRIES-1:0] mark_r;
  logic active_r;
  logic error_r;
  logic [1:0] wait_r;
  logic found;
  logic [ROW_W-1:0] row;
  logic found_r;
  logic [ROW_W-1:0] row_r;

  assign o_mark   = mark_r;
  assign o_active = active_r;

  // Lowest marked entry, by a tree of pairs. Each level halves the nodes in place, and a node
  // takes its lower half whenever that holds a mark.
  always_comb begin
    logic [ENTRIES-1:0] marked;
    logic [ENTRIES-1:0][ROW_W-1:0] lowest;
    marked = mark_r;
    lowest = '0;
    for (int level = 0; level < ROW_W; level++) begin
      for (int node = 0; node < (ENTRIES >> (level + 1)); node++) begin
        lowest[node] = marked[2*node] ? lowest[2*node] : lowest[2*node+1] | ROW_W'(1 << level);
        marked[node] = marked[2*node] || marked[2*node+1];
      end
    end
    found = marked[0];
    row   = lowest[0];
  end

  // One write-back operation at a time from a registered pick. Its mark clears in the
  // decision stage, a cycle after the grant, and the pick sees that two cycles later.
  always_ff @(posedge i_clk) begin
    found_r <= found;
    row_r   <= row;
  end

  assign o_op_valid = active_r && found_r && wait_r == '0;
  assign o_op_row = row_r;

  assign o_done = active_r && !found && !found_r && wait_r == '0 && !i_wb_busy;
  assign o_error = error_r || i_wb_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      mark_r   <= '0;
      active_r <= 1'b0;
      error_r  <= 1'b0;
      wait_r   <= '0;
    end else begin
      if (i_start) begin
        mark_r   <= i_valid & i_dirty;
        active_r <= 1'b1;
        error_r  <= 1'b0;
      end else begin
        if (i_mark_clear) mark_r[i_mark_clear_row] <= 1'b0;
        if (o_done) active_r <= 1'b0;
        if (active_r && i_wb_error) error_r <= 1'b1;
      end
      if (o_op_valid && i_op_grant) wait_r <= 2'd3;
      else if (wait_r != '0) wait_r <= wait_r - 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("FLUSH started while one runs");
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("two FLUSH done pulses");
`endif

endmodule
