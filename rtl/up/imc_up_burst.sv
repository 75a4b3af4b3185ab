// Burst splitter

module imc_up_burst
  import imc_pkg::*;
#(
  parameter bit FIRST_FROM_INPUT = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [ID_W-1:0] i_id,
  input logic [ADDR_W-1:0] i_addr,
  input logic [7:0] i_len,
  input logic [2:0] i_size,
  input logic [1:0] i_burst,
  input logic i_valid,
  output logic o_ready,
  input logic i_take_ok,
  output logic o_beat_valid,
  output logic [ID_W-1:0] o_beat_id,
  output logic [ADDR_W-1:0] o_beat_addr,
  output logic o_beat_last,
  output logic o_beat_over,
  input logic i_beat_take
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned WRAP_W = 12;
  localparam int unsigned LINE_STEP_W = 6;

  // Beat register for the rest of a burst
  logic active_r;
  logic [ID_W-1:0] id_r;
  logic [ADDR_W-1:0] addr_r;
  logic [7:0] remain_r;
  logic [2:0] size_r;
  logic [1:0] burst_r;
  logic [WRAP_W-1:0] wrap_mask_r;
  logic over_r;

  // Burst whose first beat is offered while the beat register is idle
  logic head_valid;
  logic [ID_W-1:0] head_id;
  logic [ADDR_W-1:0] head_addr;
  logic [7:0] head_len;
  logic [2:0] head_size;
  logic [1:0] head_burst;
  logic head_take;
  logic [WRAP_W-1:0] head_wrap_mask;
  logic step;

  // Mask the wrap boundary, valid for the power-of-two lengths of a wrapping burst
  function automatic logic [WRAP_W-1:0] wrap_mask(logic [3:0] len, logic [2:0] size);
    logic [WRAP_W-1:0] lane_mask;
    lane_mask = (WRAP_W'(1) << size) - WRAP_W'(1);
    wrap_mask = (WRAP_W'(len) << size) | lane_mask;
  endfunction

  // Add one with a log-depth carry, since the line number is wide
  function automatic logic [ADDR_W-LINE_STEP_W-1:0] increment(logic [ADDR_W-LINE_STEP_W-1:0] value);
    logic [ADDR_W-LINE_STEP_W-1:0] all_ones;
    all_ones = value;
    for (int span = 1; span < ADDR_W - LINE_STEP_W; span = span * 2) begin
      all_ones = all_ones & ((all_ones << span) | (((ADDR_W - LINE_STEP_W)'(1) << span) - 1'b1));
    end
    increment = value ^ {all_ones[ADDR_W-LINE_STEP_W-2:0], 1'b1};
  endfunction

  // Step to the next beat address; a wrapping burst stays inside 1 KiB, and the line
  // number is incremented beside the in-line add so the carry does not ripple from the bytes.
  // An INCR burst that passes the top of the address space wraps here and is flagged.
  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr, logic [2:0] size,
                                                  logic [1:0] burst, logic [WRAP_W-1:0] mask);
    logic [WRAP_W-1:0] aligned;
    logic [WRAP_W-1:0] stepped;
    logic [LINE_STEP_W:0] in_line;
    logic [ADDR_W-LINE_STEP_W-1:0] line_up;
    aligned   = addr[WRAP_W-1:0] & ~((WRAP_W'(1) << size) - WRAP_W'(1));
    stepped   = aligned + (WRAP_W'(1) << size);
    in_line   = {1'b0, aligned[LINE_STEP_W-1:0]} + ((LINE_STEP_W + 1)'(1) << size);
    line_up   = increment(addr[ADDR_W-1:LINE_STEP_W]);
    next_addr = addr;
    if (burst == BURST_WRAP) begin
      next_addr[WRAP_W-1:0] = (aligned & ~mask) | (stepped & mask);
    end else if (burst != BURST_FIXED) begin
      next_addr = {
        in_line[LINE_STEP_W] ? line_up : addr[ADDR_W-1:LINE_STEP_W], in_line[LINE_STEP_W-1:0]
      };
    end
  endfunction

  // Flag a step of an INCR burst past the top of the address space
  function automatic logic steps_over(logic [ADDR_W-1:0] addr, logic [2:0] size, logic [1:0] burst);
    logic [LINE_STEP_W-1:0] aligned;
    logic [  LINE_STEP_W:0] in_line;
    aligned = addr[LINE_STEP_W-1:0] & ~((LINE_STEP_W'(1) << size) - LINE_STEP_W'(1));
    in_line = {1'b0, aligned} + ((LINE_STEP_W + 1)'(1) << size);
    steps_over = (burst != BURST_FIXED) && (burst != BURST_WRAP) && in_line[LINE_STEP_W]
                 && (&addr[ADDR_W-1:LINE_STEP_W]);
  endfunction

  if (FIRST_FROM_INPUT) begin : g_direct

    logic unused_take;

    // Take the address channel only together with its first beat
    assign o_ready = i_rst_n && !active_r && i_take_ok;
    assign head_valid = i_valid;
    assign head_id = i_id;
    assign head_addr = i_addr;
    assign head_len = i_len;
    assign head_size = i_size;
    assign head_burst = i_burst;
    assign unused_take = i_beat_take;

`ifndef SYNTHESIS
    a_direct_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !active_r |-> (i_beat_take == (i_valid && o_ready)))
    else $error("first beat and address handshake out of step");
`endif

  end else begin : g_queued

    logic pend_valid_r;
    logic [ID_W-1:0] pend_id_r;
    logic [ADDR_W-1:0] pend_addr_r;
    logic [7:0] pend_len_r;
    logic [2:0] pend_size_r;
    logic [1:0] pend_burst_r;
    logic unused_take_ok;

    // Offer a held burst first, else the address channel itself
    assign o_ready = i_rst_n && !pend_valid_r;
    assign head_valid = pend_valid_r || i_valid;
    assign head_id = pend_valid_r ? pend_id_r : i_id;
    assign head_addr = pend_valid_r ? pend_addr_r : i_addr;
    assign head_len = pend_valid_r ? pend_len_r : i_len;
    assign head_size = pend_valid_r ? pend_size_r : i_size;
    assign head_burst = pend_valid_r ? pend_burst_r : i_burst;
    assign unused_take_ok = i_take_ok;

    // Hold an accepted burst whose first beat was not taken at once
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_valid_r <= 1'b0;
      end else if (i_valid && o_ready && !head_take) begin
        pend_valid_r <= 1'b1;
      end else if (head_take) begin
        pend_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid && o_ready) begin
        pend_id_r <= i_id;
        pend_addr_r <= i_addr;
        pend_len_r <= i_len;
        pend_size_r <= i_size;
        pend_burst_r <= i_burst;
      end
    end

  end

  // Offer the registered beat, else the first beat of the head burst
  assign o_beat_valid = active_r || head_valid;
  assign o_beat_id = active_r ? id_r : head_id;
  assign o_beat_addr = active_r ? addr_r : head_addr;
  assign o_beat_last = active_r ? (remain_r == '0) : (head_len == '0);
  assign o_beat_over = active_r && over_r;
  assign head_take = !active_r && (FIRST_FROM_INPUT ? (i_valid && o_ready) : i_beat_take);
  assign head_wrap_mask = wrap_mask(head_len[3:0], head_size);
  assign step = active_r && i_beat_take;

  // Start the beat register after a first beat, and step it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (head_take) begin
      active_r <= (head_len != '0);
    end else if (step && (remain_r == '0)) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      id_r <= head_id;
      addr_r <= next_addr(head_addr, head_size, head_burst, head_wrap_mask);
      remain_r <= head_len - 8'd1;
      size_r <= head_size;
      burst_r <= head_burst;
      wrap_mask_r <= head_wrap_mask;
      over_r <= steps_over(head_addr, head_size, head_burst);
    end else if (step) begin
      addr_r   <= next_addr(addr_r, size_r, burst_r, wrap_mask_r);
      remain_r <= remain_r - 8'd1;
      over_r   <= over_r || steps_over(addr_r, size_r, burst_r);
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> o_beat_valid)
  else $error("beat taken while none is offered");


  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |=> $stable(
      i_addr
  ) || !i_valid)
  else $error("burst address changed while stalled");
`endif

endmodule
