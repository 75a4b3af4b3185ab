// Burst to line operation splitter

module imc_mee_up_burst
  import imc_mee_pkg::*;
(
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
  output logic o_op_valid,
  output logic [ID_W-1:0] o_op_id,
  output line_addr_t o_op_line,
  output logic [7:0] o_op_beats,
  output logic o_op_last,
  input logic i_op_ready,
  output logic o_busy
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned WRAP_LINES_W = 4;
  localparam logic [2:0] SIZE_MAX = 3'd6;

  // Burst in progress after its first line
  logic active_r;
  logic [ID_W-1:0] id_r;
  line_addr_t line_r;
  logic [OFFSET_W-1:0] offset_r;
  logic [7:0] remain_r;
  logic [2:0] size_r;
  logic stepping_r;
  logic [WRAP_LINES_W-1:0] wrap_mask_r;
  logic wrap_r;

  // Current line of the burst, from the register or the channel
  line_addr_t line;
  logic [OFFSET_W-1:0] offset;
  logic [7:0] remain;
  logic [2:0] size;
  logic stepping;
  logic [WRAP_LINES_W-1:0] wrap_mask;
  logic wrap;
  logic [OFFSET_W:0] room;
  logic [OFFSET_W:0] line_beats;
  logic [OFFSET_W-1:0] used_beats;
  logic [7:0] beats;
  logic last;
  logic take;
  line_addr_t line_next;
  logic [2:0] in_size;
  logic [10:0] wrap_bytes;
  logic in_stepping;
  logic [WRAP_LINES_W-1:0] in_wrap_mask;

  // Clamp sizes wider than the bus
  assign in_size = (i_size > SIZE_MAX) ? SIZE_MAX : i_size;

  // Find whether a new burst leaves its first line: INCR, and WRAP over more than a line
  assign wrap_bytes = 11'(({3'b0, i_len} + 11'd1) << in_size);
  assign in_stepping = (i_burst == BURST_WRAP) ? (wrap_bytes > 11'(LINE_BYTES))
                                                : (i_burst != BURST_FIXED);
  assign in_wrap_mask = (i_burst == BURST_WRAP) ? WRAP_LINES_W'((wrap_bytes >> 6) - 11'd1) : '1;

  assign line = active_r ? line_r : i_addr[ADDR_W-1:OFFSET_W];
  assign offset = active_r ? offset_r : i_addr[OFFSET_W-1:0];
  assign remain = active_r ? remain_r : i_len;
  assign size = active_r ? size_r : in_size;
  assign stepping = active_r ? stepping_r : in_stepping;
  assign wrap_mask = active_r ? wrap_mask_r : in_wrap_mask;
  assign wrap = active_r ? wrap_r : (i_burst == BURST_WRAP);

  // Count the beats that stay in the current line
  // Beats of the line, less those before the offset, by a case on the size for depth
  always_comb begin
    unique case (size)
      3'd0: begin
        line_beats = 7'd64;
        used_beats = offset;
      end
      3'd1: begin
        line_beats = 7'd32;
        used_beats = {1'b0, offset[5:1]};
      end
      3'd2: begin
        line_beats = 7'd16;
        used_beats = {2'b0, offset[5:2]};
      end
      3'd3: begin
        line_beats = 7'd8;
        used_beats = {3'b0, offset[5:3]};
      end
      3'd4: begin
        line_beats = 7'd4;
        used_beats = {4'b0, offset[5:4]};
      end
      3'd5: begin
        line_beats = 7'd2;
        used_beats = {5'b0, offset[5]};
      end
      default: begin
        line_beats = 7'd1;
        used_beats = '0;
      end
    endcase
  end

  assign room  = line_beats - {1'b0, used_beats};
  assign last  = !stepping || ({1'b0, remain} < 9'(room));
  assign beats = last ? remain : 8'(room - 1'b1);

  // Step to the next line, wrapping inside the container of a WRAP burst
  always_comb begin
    line_next = line + 1'b1;
    if (wrap) begin
      line_next[LINE_ADDR_W-1:WRAP_LINES_W] = line[LINE_ADDR_W-1:WRAP_LINES_W];
      line_next[WRAP_LINES_W-1:0] = (line[WRAP_LINES_W-1:0] & ~wrap_mask)
                                    | (line_next[WRAP_LINES_W-1:0] & wrap_mask);
    end
  end

  assign o_op_valid = active_r || i_valid;
  assign o_op_id = active_r ? id_r : i_id;
  assign o_op_line = line;
  assign o_op_beats = beats;
  assign o_op_last = last;
  assign o_ready = i_rst_n && !active_r && i_op_ready && i_take_ok;
  assign o_busy = active_r;
  assign take = (active_r && i_op_ready) || (i_valid && o_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (take) begin
      active_r <= !last;
    end
  end

  always_ff @(posedge i_clk) begin
    // Load the next line on every take; the register is unused once the last line is out
    if (take) begin
      line_r   <= line_next;
      offset_r <= '0;
      remain_r <= remain - 8'(room);
      if (!active_r) begin
        id_r <= i_id;
        size_r <= in_size;
        stepping_r <= in_stepping;
        wrap_mask_r <= in_wrap_mask;
        wrap_r <= (i_burst == BURST_WRAP);
      end
    end
  end

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_addr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !o_ready |=> i_valid && $stable(
      i_addr
  ) && $stable(
      i_len
  ))
  else $error("address channel changed while stalled");
  a_size_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_size <= SIZE_MAX)
  else $error("beat wider than the data bus");
  a_beats_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid |-> beats <= remain)
  else $error("line takes more beats than the burst has left");
`endif

endmodule
