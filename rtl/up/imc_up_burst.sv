// Burst splitter

module imc_up_burst
  import imc_pkg::*;
#(
  parameter bit FIRST_FROM_INPUT = 1'b0,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [31:0] i_page_count,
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
  output logic [LINE_ADDR_W-1:0] o_beat_line_addr,
  output logic o_beat_last,
  output logic o_beat_outside,
  input logic i_beat_take
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned WRAP_W = 12;
  localparam int unsigned LINE_STEP_W = 6;
  localparam int unsigned SPACE_BITS = 12 + PAGE_BITS;
  localparam int unsigned COMPARE_GROUPS = 8;

  // Beat register
  logic active_r;
  logic [ID_W-1:0] id_r;
  logic [ADDR_W-1:0] addr_r;
  logic [7:0] remain_r;
  logic [2:0] size_r;
  logic [1:0] burst_r;
  logic [WRAP_W-1:0] wrap_mask_r;
  logic over_r;
  logic outside_r;
  logic [31:0] page_last_r;

  // Next contents of the beat register
  logic step;
  logic take_first;
  logic [WRAP_W-1:0] first_wrap_mask;
  logic [ADDR_W-1:0] second_addr;
  logic second_over;
  logic first_outside;
  logic second_leaves;
  logic step_leaves;
  logic second_outside;
  logic load_first;
  logic [ID_W-1:0] load_id;
  logic [ADDR_W-1:0] load_addr;
  logic [7:0] load_remain;
  logic [2:0] load_size;
  logic [1:0] load_burst;
  logic [WRAP_W-1:0] load_wrap_mask;
  logic load_outside;
  logic [ADDR_W-1:0] step_addr;
  logic step_over;
  logic step_outside;
  logic hold_outside;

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

  // Compare a page number with a count by nibbles, each greater or equal, and combine the
  // nibbles as sums of products. Synthesis keeps this flat, where a plain compare ripples
  // through every bit, and the address comes late from the channel.
  function automatic logic page_at_least(logic [31:0] page, logic [31:0] count);
    logic [COMPARE_GROUPS-1:0] greater;
    logic [COMPARE_GROUPS-1:0] equal;
    logic above;
    for (int group = 0; group < COMPARE_GROUPS; group++) begin
      greater[group] = page[group*4+:4] > count[group*4+:4];
      equal[group]   = page[group*4+:4] == count[group*4+:4];
    end
    page_at_least = &equal;
    for (int group = 0; group < COMPARE_GROUPS; group++) begin
      above = greater[group];
      for (int higher = group + 1; higher < COMPARE_GROUPS; higher++) begin
        above = above & equal[higher];
      end
      page_at_least = page_at_least | above;
    end
  endfunction

  // Flag an address above the pages in use
  function automatic logic outside(logic [ADDR_W-1:0] addr, logic [31:0] page_count);
    outside = ((addr >> SPACE_BITS) != '0) || page_at_least(32'(addr[12+:PAGE_W]), page_count);
  endfunction

  // Flag a step that leaves the last page in use; with the flag of the current address this
  // gives the flag of the next one from an equality compare, without waiting for the add
  function automatic logic leaves_last_page(logic [ADDR_W-1:0] addr, logic [2:0] size,
                                            logic [1:0] burst, logic [31:0] page_last);
    logic [LINE_STEP_W-1:0] aligned;
    logic [LINE_STEP_W:0] in_line;
    logic crosses;
    aligned = addr[LINE_STEP_W-1:0] & ~((LINE_STEP_W'(1) << size) - LINE_STEP_W'(1));
    in_line = {1'b0, aligned} + ((LINE_STEP_W + 1)'(1) << size);
    crosses = (burst != BURST_FIXED) && (burst != BURST_WRAP) && in_line[LINE_STEP_W]
              && (&addr[11:LINE_STEP_W]);
    leaves_last_page = crosses && ((32'(addr[12+:PAGE_W]) == page_last) || (&addr[12+:PAGE_BITS]));
  endfunction

  // Keep the number of the last page in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) page_last_r <= '1;
    else page_last_r <= i_page_count - 32'd1;
  end

  // Step the registered beat, and keep its flag in step with PAGE_COUNT while it waits
  assign step = active_r && i_beat_take;
  assign step_addr = next_addr(addr_r, size_r, burst_r, wrap_mask_r);
  assign step_over = over_r || steps_over(addr_r, size_r, burst_r);
  assign hold_outside = over_r || outside(addr_r, i_page_count);
  assign step_leaves = leaves_last_page(addr_r, size_r, burst_r, page_last_r);
  assign step_outside = hold_outside || step_over || step_leaves;

  // Register the second beat of a burst whose first beat is taken from the channel
  assign first_wrap_mask = wrap_mask(i_len[3:0], i_size);
  assign second_addr = next_addr(i_addr, i_size, i_burst, first_wrap_mask);
  assign second_over = steps_over(i_addr, i_size, i_burst);
  assign first_outside = outside(i_addr, i_page_count);
  assign second_leaves = leaves_last_page(i_addr, i_size, i_burst, page_last_r);
  assign second_outside = second_over || first_outside || second_leaves;

  if (FIRST_FROM_INPUT) begin : g_direct

    // Offer the registered beat, else the first beat straight from the address channel
    assign o_beat_valid = active_r || i_valid;
    assign o_beat_id = active_r ? id_r : i_id;
    assign o_beat_line_addr = active_r ? addr_r[LINE_W+:LINE_ADDR_W] : i_addr[LINE_W+:LINE_ADDR_W];
    assign o_beat_last = active_r ? (remain_r == '0) : (i_len == '0);
    assign o_beat_outside = active_r ? outside_r : first_outside;
    assign take_first = !active_r && i_valid && i_beat_take;

    // Take the address channel only together with its first beat
    assign o_ready = i_rst_n && !active_r && i_take_ok;
    assign load_first = 1'b0;
    assign load_id = i_id;
    assign load_addr = i_addr;
    assign load_remain = i_len;
    assign load_size = i_size;
    assign load_burst = i_burst;
    assign load_wrap_mask = first_wrap_mask;
    assign load_outside = first_outside;

`ifndef SYNTHESIS
    // Leave out the edge of a reset of one edge, which disable iff misses and where o_ready is low
    a_direct_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !active_r |-> (i_beat_take == (i_valid && o_ready)))
    else $error("first beat and address handshake out of step");
`endif

  end else begin : g_queued

    logic pend_valid_r;
    logic [ID_W-1:0] pend_id_r;
    logic [ADDR_W-1:0] pend_addr_r;
    logic [7:0] pend_len_r;
    logic [2:0] pend_size_r;
    logic [1:0] pend_burst_r;
    logic [WRAP_W-1:0] pend_wrap_mask;
    logic pend_outside;
    logic accept;
    logic free;
    logic unused_take_ok;

    // Offer only the registered beat, so that the beat and the ready of the data channel
    // behind it never follow the address channel within a cycle
    assign o_beat_valid = active_r;
    assign o_beat_id = id_r;
    assign o_beat_line_addr = addr_r[LINE_W+:LINE_ADDR_W];
    assign o_beat_last = remain_r == '0;
    assign o_beat_outside = outside_r;
    assign take_first = 1'b0;

    // Accept a burst while nothing waits behind the beat register. A burst goes into the beat
    // register as its last beat leaves, so bursts of one beat follow at one a cycle, or
    // behind it while it is busy.
    assign o_ready = i_rst_n && !pend_valid_r;
    assign accept = i_valid && !pend_valid_r;
    assign free = !active_r || (step && (remain_r == '0));
    assign load_first = free && (pend_valid_r || accept);
    assign unused_take_ok = i_take_ok;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_valid_r <= 1'b0;
      end else if (accept && !free) begin
        pend_valid_r <= 1'b1;
      end else if (free) begin
        pend_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept) begin
        pend_id_r <= i_id;
        pend_addr_r <= i_addr;
        pend_len_r <= i_len;
        pend_size_r <= i_size;
        pend_burst_r <= i_burst;
      end
    end

    // Load the held burst first, else the address channel
    assign load_id = pend_valid_r ? pend_id_r : i_id;
    assign load_addr = pend_valid_r ? pend_addr_r : i_addr;
    assign load_remain = pend_valid_r ? pend_len_r : i_len;
    assign load_size = pend_valid_r ? pend_size_r : i_size;
    assign load_burst = pend_valid_r ? pend_burst_r : i_burst;
    assign pend_wrap_mask = wrap_mask(pend_len_r[3:0], pend_size_r);
    assign pend_outside = outside(pend_addr_r, i_page_count);
    assign load_wrap_mask = pend_valid_r ? pend_wrap_mask : first_wrap_mask;
    assign load_outside = pend_valid_r ? pend_outside : first_outside;

`ifndef SYNTHESIS
    a_pend_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r |-> active_r)
    else $error("held burst with no beat in the register");
`endif

  end

  // Start the beat register on a new burst, and step it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (load_first) begin
      active_r <= 1'b1;
    end else if (take_first) begin
      active_r <= (i_len != '0);
    end else if (step && (remain_r == '0)) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_first) begin
      id_r <= load_id;
      addr_r <= load_addr;
      remain_r <= load_remain;
      size_r <= load_size;
      burst_r <= load_burst;
      wrap_mask_r <= load_wrap_mask;
      over_r <= 1'b0;
      outside_r <= load_outside;
    end else if (take_first) begin
      id_r <= i_id;
      addr_r <= second_addr;
      remain_r <= i_len - 8'd1;
      size_r <= i_size;
      burst_r <= i_burst;
      wrap_mask_r <= first_wrap_mask;
      over_r <= second_over;
      outside_r <= second_outside;
    end else if (step) begin
      addr_r <= step_addr;
      remain_r <= remain_r - 8'd1;
      over_r <= step_over;
      outside_r <= step_outside;
    end else begin
      outside_r <= hold_outside;
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> o_beat_valid)
  else $error("beat taken while none is offered");

  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !o_ready |=> $stable(
      i_addr
  ) || !i_valid)
  else $error("burst address changed while stalled");

  a_outside_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && $stable(
      i_page_count
  ) && (page_last_r == i_page_count - 32'd1) |-> outside_r == (over_r || outside(
      addr_r, i_page_count
  )))
  else $error("beat address flag out of step with its address");
`endif

endmodule
