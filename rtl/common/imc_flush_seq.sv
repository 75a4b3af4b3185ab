// Flush command sequencer

module imc_flush_seq (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_start,
  input  logic i_meta_done,
  input  logic i_meta_error,
  input  logic i_alloc_done,
  output logic o_busy,
  output logic o_done,
  output logic o_error
);

  logic busy_r;
  logic meta_seen_r;
  logic alloc_seen_r;
  logic done_r;
  logic error_r;
  logic meta_error_r;
  logic active;
  logic meta_seen;
  logic alloc_seen;

  // Done pulses count from the start cycle onwards
  assign active = busy_r || i_start;
  assign meta_seen = meta_seen_r || i_meta_done;
  assign alloc_seen = alloc_seen_r || i_alloc_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      meta_seen_r <= 1'b0;
      alloc_seen_r <= 1'b0;
      done_r <= 1'b0;
      error_r <= 1'b0;
      meta_error_r <= 1'b0;
    end else begin
      done_r  <= 1'b0;
      error_r <= 1'b0;
      if (i_meta_done) meta_error_r <= i_meta_error;
      if (active && meta_seen && alloc_seen) begin
        busy_r <= 1'b0;
        meta_seen_r <= 1'b0;
        alloc_seen_r <= 1'b0;

        // End with the error bit when a metadata write-back failed
        if (i_meta_done ? i_meta_error : meta_error_r) error_r <= 1'b1;
        else done_r <= 1'b1;
      end else if (active) begin
        busy_r <= 1'b1;
        meta_seen_r <= meta_seen;
        alloc_seen_r <= alloc_seen;
      end
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_error = error_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !busy_r)
    else $error("flush started while busy");
  a_done_when_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !busy_r)
    else $error("flush done while still busy");
  a_one_ending: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_done && o_error))
    else $error("flush ended with both bits");
`endif
  // verilog_format: on

endmodule
