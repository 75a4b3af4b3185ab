// Tag reads waiting on a fill

module imc_mee_tag_wait
  import imc_mee_pkg::*;
#(
  parameter  int unsigned WAITS  = 16,
  parameter  int unsigned MSHR_W = 3,
  localparam int unsigned PORTS  = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  output logic o_room,
  input logic i_add,
  input logic i_add_port,
  input logic [MSHR_W-1:0] i_add_mshr,
  input logic [2:0] i_add_slot,
  input req_tag_t i_add_tag,

  input logic i_fill_valid,
  input logic [MSHR_W-1:0] i_fill_index,
  input data_t i_fill_data,
  input logic i_fill_error,

  output logic [PORTS-1:0] o_answer_valid,
  output tag_rsp_t [PORTS-1:0] o_answer,
  input logic [PORTS-1:0] i_answer_take,

  output logic o_empty
);

  localparam int unsigned WAIT_W = (WAITS > 1) ? $clog2(WAITS) : 1;

  logic [WAITS-1:0] busy_r;
  logic [WAITS-1:0] ready_r;
  logic [WAITS-1:0] port_r;
  logic [WAITS-1:0][MSHR_W-1:0] mshr_r;
  logic [WAITS-1:0][2:0] slot_r;
  tag_rsp_t [WAITS-1:0] answer_r;
  logic [WAIT_W-1:0] free_index;
  logic [PORTS-1:0][WAIT_W-1:0] answer_index;

  // First free entry, and the first ready entry of each port
  always_comb begin
    o_room = 1'b0;
    free_index = '0;
    for (int index = WAITS - 1; index >= 0; index--) begin
      if (!busy_r[index]) begin
        o_room = 1'b1;
        free_index = WAIT_W'(index);
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always_comb begin
      o_answer_valid[port] = 1'b0;
      answer_index[port]   = '0;
      for (int index = WAITS - 1; index >= 0; index--) begin
        if (busy_r[index] && ready_r[index] && port_r[index] == 1'(port)) begin
          o_answer_valid[port] = 1'b1;
          answer_index[port]   = WAIT_W'(index);
        end
      end
    end

    assign o_answer[port] = answer_r[answer_index[port]];
  end

  // Add, answer from the fill, and release once taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      ready_r <= '0;
    end else begin
      for (int unsigned index = 0; index < WAITS; index++) begin
        if (busy_r[index] && !ready_r[index] && i_fill_valid && mshr_r[index] == i_fill_index) begin
          ready_r[index] <= 1'b1;
        end
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (i_answer_take[port] && answer_index[port] == WAIT_W'(index)) busy_r[index] <= 1'b0;
        end
        if (i_add && free_index == WAIT_W'(index)) begin
          busy_r[index]  <= 1'b1;
          ready_r[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < WAITS; index++) begin
      if (busy_r[index] && !ready_r[index] && i_fill_valid && mshr_r[index] == i_fill_index) begin
        answer_r[index].status <= i_fill_error ? TAG_FAIL_READ : TAG_OK;
        answer_r[index].mac <= i_fill_error ? '0 : i_fill_data[MAC_W*slot_r[index]+:MAC_W];
      end
      if (i_add && free_index == WAIT_W'(index)) begin
        port_r[index] <= i_add_port;
        mshr_r[index] <= i_add_mshr;
        slot_r[index] <= i_add_slot;
        answer_r[index].tag <= i_add_tag;
      end
    end
  end

  assign o_empty = (busy_r == '0);

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_add |-> o_room)
    else $error("waiting read added with the table full");
  a_add_not_arriving: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_add && i_fill_valid |-> i_add_mshr != i_fill_index)
    else $error("read set waiting on a fill that arrives in the same cycle");
  a_take_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_answer_take & ~o_answer_valid) == '0)
    else $error("answer taken from a port with none ready");
  // verilog_format: on
`endif

endmodule
