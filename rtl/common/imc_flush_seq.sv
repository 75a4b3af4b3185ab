// Flush command sequencer

module imc_flush_seq (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_start,
  input  logic i_meta_done,
  input  logic i_alloc_done,
  output logic o_busy,
  output logic o_done
);

  logic busy_r;
  logic meta_seen_r;
  logic alloc_seen_r;
  logic done_r;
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
    end else begin
      done_r <= 1'b0;
      if (active && meta_seen && alloc_seen) begin
        busy_r <= 1'b0;
        meta_seen_r <= 1'b0;
        alloc_seen_r <= 1'b0;
        done_r <= 1'b1;
      end else if (active) begin
        busy_r <= 1'b1;
        meta_seen_r <= meta_seen;
        alloc_seen_r <= alloc_seen;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !busy_r)
    else $error("flush started while busy");
  a_done_when_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !busy_r)
    else $error("flush done while still busy");
`endif
  // verilog_format: on

endmodule
