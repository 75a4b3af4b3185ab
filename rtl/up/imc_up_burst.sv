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
  input logic i_beat_take
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned LOW_W = 12;

  logic active_r;
  logic [ID_W-1:0] id_r;
  logic [ADDR_W-1:0] addr_r;
  logic [7:0] remain_r;
  logic [2:0] size_r;
  logic [1:0] burst_r;
  logic [LOW_W-1:0] wrap_mask_r;

  logic load;
  logic [ID_W-1:0] load_id;
  logic [ADDR_W-1:0] load_addr;
  logic [7:0] load_remain;
  logic [2:0] load_size;
  logic [1:0] load_burst;
  logic [LOW_W-1:0] load_wrap_mask;
  logic load_active;

  // Mask the wrap boundary, valid for the power-of-two lengths of a wrapping burst
  function automatic logic [LOW_W-1:0] wrap_mask(logic [3:0] len, logic [2:0] size);
    logic [LOW_W-1:0] lane_mask;
    lane_mask = (LOW_W'(1) << size) - LOW_W'(1);
    wrap_mask = (LOW_W'(len) << size) | lane_mask;
  endfunction

  // Step to the next beat address; bursts never cross 4 KiB
  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr, logic [2:0] size,
                                                  logic [1:0] burst, logic [LOW_W-1:0] mask);
    logic [LOW_W-1:0] aligned;
    logic [LOW_W-1:0] stepped;
    aligned   = addr[LOW_W-1:0] & ~((LOW_W'(1) << size) - LOW_W'(1));
    stepped   = aligned + (LOW_W'(1) << size);
    next_addr = addr;
    if (burst == BURST_WRAP) next_addr[LOW_W-1:0] = (aligned & ~mask) | (stepped & mask);
    else if (burst != BURST_FIXED) next_addr[LOW_W-1:0] = stepped;
  endfunction

  if (FIRST_FROM_INPUT) begin : g_direct

    // Present the first beat straight from the address channel
    assign o_ready = i_rst_n && !active_r && i_take_ok;
    assign o_beat_valid = active_r || i_valid;
    assign o_beat_id = active_r ? id_r : i_id;
    assign o_beat_addr = active_r ? addr_r : i_addr;
    assign o_beat_last = active_r ? (remain_r == '0) : (i_len == '0);

    // Keep the rest of a burst in the beat register
    assign load = i_valid && o_ready && (i_len != '0);
    assign load_id = i_id;
    assign load_size = i_size;
    assign load_burst = i_burst;
    assign load_wrap_mask = wrap_mask(i_len[3:0], i_size);
    assign load_addr = next_addr(i_addr, i_size, i_burst, load_wrap_mask);
    assign load_remain = i_len - 8'd1;
    assign load_active = 1'b1;

  end else begin : g_queued

    logic pend_valid_r;
    logic [ID_W-1:0] pend_id_r;
    logic [ADDR_W-1:0] pend_addr_r;
    logic [7:0] pend_len_r;
    logic [2:0] pend_size_r;
    logic [1:0] pend_burst_r;
    logic finish;
    logic unused_take_ok;

    assign unused_take_ok = i_take_ok;

    assign o_ready = i_rst_n && !pend_valid_r;
    assign o_beat_valid = active_r;
    assign o_beat_id = id_r;
    assign o_beat_addr = addr_r;
    assign o_beat_last = (remain_r == '0);

    // Move the waiting burst in when the current one ends
    assign finish = active_r && i_beat_take && (remain_r == '0);
    assign load = (!active_r || finish) && pend_valid_r;
    assign load_id = pend_id_r;
    assign load_addr = pend_addr_r;
    assign load_remain = pend_len_r;
    assign load_size = pend_size_r;
    assign load_burst = pend_burst_r;
    assign load_wrap_mask = wrap_mask(pend_len_r[3:0], pend_size_r);
    assign load_active = 1'b1;

    // Hold one accepted burst
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        pend_valid_r <= 1'b1;
      end else if (load) begin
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

  // Step the beat register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (load) begin
      active_r <= load_active;
    end else if (active_r && i_beat_take && (remain_r == '0)) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      id_r <= load_id;
      addr_r <= load_addr;
      remain_r <= load_remain;
      size_r <= load_size;
      burst_r <= load_burst;
      wrap_mask_r <= load_wrap_mask;
    end else if (active_r && i_beat_take) begin
      addr_r   <= next_addr(addr_r, size_r, burst_r, wrap_mask_r);
      remain_r <= remain_r - 8'd1;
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
