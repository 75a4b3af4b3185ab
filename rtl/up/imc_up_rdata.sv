// Read data buffer and R output stage

module imc_up_rdata
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Returned lines
  input logic [1:0] i_rd_valid,
  input logic [1:0][RTAG_W-1:0] i_rd_tag,
  input data_t [1:0] i_rd_data,
  input logic [1:0] i_rd_error,

  // Forwarded lines
  input logic i_fwd_valid,
  input logic [RIDX_W-1:0] i_fwd_rtag,
  input logic [DATA_W-1:0] i_fwd_data,

  // Bypass straight into the output stage
  input logic [1:0] i_bypass,
  input logic [ID_W-1:0] i_bypass_id,
  input logic i_bypass_last,

  // Buffered line chosen for output
  input logic i_sel,
  input logic [RIDX_W-1:0] i_sel_tag,
  input logic [ID_W-1:0] i_sel_id,
  input logic i_sel_last,
  input logic [1:0] i_sel_resp,
  input logic i_sel_zero,
  input logic i_sel_bank,
  input logic i_sel_count,
  output logic [2:0] o_count,
  output logic o_inflight,

  // Upstream R channel
  output logic [ID_W-1:0] o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast,
  output logic o_rvalid,
  input logic i_rready,
  output logic o_rd_line
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = ID_W + 2 + 1 + DATA_W;

  logic [DATA_W-1:0] bank0_row;
  logic [DATA_W-1:0] bank1_row;
  logic bank1_port;
  logic inflight_r;
  logic [ID_W-1:0] inflight_id_r;
  logic inflight_last_r;
  logic [1:0] inflight_resp_r;
  logic inflight_zero_r;
  logic inflight_bank_r;
  logic inflight_count_r;
  logic push;
  logic [OUT_W-1:0] push_data;
  logic [ID_W-1:0] push_id;
  logic [1:0] push_resp;
  logic push_last;
  logic [DATA_W-1:0] push_line;
  logic out_full;
  logic pop;
  logic [OUT_W-1:0] out_mem_r[OUT_DEPTH];
  logic [1:0] out_wr_r;
  logic [1:0] out_rd_r;
  logic [2:0] out_count_r;
  logic bypass_port;
  logic bank_read;
  logic rd_line_r;

  // Write port 0 to bank 0, and port 1 or a forwarded line to bank 1. Reset is kept on the
  // bank reads alone.
  assign bank1_port = i_rd_valid[1] && !i_bypass[1];
  assign bank_read  = i_rst_n && i_sel;

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(READ_TRACKERS)
  ) u_bank0 (
    .i_clk(i_clk),
    .i_re(bank_read),
    .i_raddr(i_sel_tag),
    .o_rdata(bank0_row),
    .i_we(i_rd_valid[0] && !i_bypass[0]),
    .i_waddr(i_rd_tag[0][RIDX_W-1:0]),
    .i_wdata(i_rd_data[0])
  );

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(READ_TRACKERS)
  ) u_bank1 (
    .i_clk(i_clk),
    .i_re(bank_read),
    .i_raddr(i_sel_tag),
    .o_rdata(bank1_row),
    .i_we(bank1_port || i_fwd_valid),
    .i_waddr(bank1_port ? i_rd_tag[1][RIDX_W-1:0] : i_fwd_rtag),
    .i_wdata(bank1_port ? i_rd_data[1] : i_fwd_data)
  );

  // Track the buffered line in flight from the bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
    end else begin
      inflight_r <= i_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sel) begin
      inflight_id_r <= i_sel_id;
      inflight_last_r <= i_sel_last;
      inflight_resp_r <= i_sel_resp;
      inflight_zero_r <= i_sel_zero;
      inflight_bank_r <= i_sel_bank;
      inflight_count_r <= i_sel_count;
    end
  end

  assign o_inflight  = inflight_r;

  // Push the bank read or the bypassed line; errors return zero data
  assign bypass_port = !i_rd_valid[0];

  always_comb begin
    if (inflight_r) begin
      push_id   = inflight_id_r;
      push_last = inflight_last_r;
      push_resp = inflight_resp_r;
      push_line = inflight_zero_r ? '0 : (inflight_bank_r ? bank1_row : bank0_row);
    end else begin
      push_id   = i_bypass_id;
      push_last = i_bypass_last;
      push_resp = i_rd_error[bypass_port] ? RESP_SLVERR : RESP_OKAY;
      push_line = i_rd_error[bypass_port] ? '0 : i_rd_data[bypass_port];
    end
  end

  assign push = inflight_r || (|i_bypass);
  assign pop = o_rvalid && i_rready;
  assign push_data = {push_id, push_resp, push_last, push_line};

  // Register the line count pulse, which the counters take a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_line_r <= 1'b0;
    else rd_line_r <= push && (inflight_r ? inflight_count_r : 1'b1);
  end

  assign o_rd_line = rd_line_r;

  // Step the output queue pointers
  assign out_full  = (out_count_r == 3'(OUT_DEPTH));
  assign o_count   = out_count_r;
  assign o_rvalid  = i_rst_n && (out_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wr_r <= '0;
      out_rd_r <= '0;
      out_count_r <= '0;
    end else begin
      if (push) out_wr_r <= out_wr_r + 1'b1;
      if (pop) out_rd_r <= out_rd_r + 1'b1;
      if (push && !pop) out_count_r <= out_count_r + 1'b1;
      else if (pop && !push) out_count_r <= out_count_r - 1'b1;
    end
  end

  // Write the free slot every cycle, so the push decision stays off the data enables
  always_ff @(posedge i_clk) begin
    if (!out_full) out_mem_r[out_wr_r] <= push_data;
  end

  assign {o_rid, o_rresp, o_rlast, o_rdata} = out_mem_r[out_rd_r];

`ifndef SYNTHESIS
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(inflight_r && (|i_bypass)))
  else $error("bypass collided with a buffered line");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !out_full)
  else $error("R output stage overflow");
  a_fwd_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank1_port && i_fwd_valid))
  else $error("forwarded line collided with port 1");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rresp, o_rlast, o_rdata}
  ))
  else $error("R changed while stalled");
`endif

endmodule
