// Free ring reader

module imc_alloc_reader
  import imc_pkg::*;
#(
  parameter  int unsigned RING_COUNT_W = CHUNK_W + 1,
  localparam int unsigned LINE_ENTRIES = LINE_BYTES / 4,
  localparam int unsigned ENTRY_IDX_W  = $clog2(LINE_ENTRIES),
  localparam int unsigned ENTRY_CNT_W  = ENTRY_IDX_W + 1
) (
  input logic  i_clk,
  input logic  i_rst_n,
  input addr_t i_ring_base,

  // Ring state and the room to take a line
  input logic [31:0] i_head,
  input logic [RING_COUNT_W-1:0] i_readable,
  input logic i_hole_valid,
  input logic [31:0] i_hole_start,
  input logic i_hole_skip,
  input logic i_hold,
  input logic i_room,

  // Ring read in DRAM
  output logic   o_ar_valid,
  output dn_ar_t o_ar,
  input  logic   i_ar_ready,
  input  logic   i_r_valid,
  input  data_t  i_r_data,
  input  logic   i_r_error,

  output logic o_busy,
  output logic o_done,
  output logic o_error,
  output logic [ENTRY_CNT_W-1:0] o_count,
  output addr_t o_addr,

  // Staged line, one entry a cycle
  input logic i_advance,
  output chunk_t o_stage_chunk,
  output logic [ENTRY_CNT_W-1:0] o_stage_left
);

  logic ar_valid_r;
  dn_ar_t ar_r;
  logic read_busy_r;
  logic [ENTRY_CNT_W-1:0] read_count_r;
  logic [ENTRY_CNT_W-1:0] line_room;
  logic [ENTRY_CNT_W-1:0] line_limit;
  logic [ENTRY_CNT_W-1:0] read_count;
  logic hole_ahead;
  logic read_issue;
  logic read_done;
  logic read_error;
  logic [LINE_ENTRIES-1:0][31:0] stage_r;
  logic [ENTRY_IDX_W-1:0] stage_pos_r;
  logic [ENTRY_CNT_W-1:0] stage_left_r;

  // Read the rest of the head line, stopping short of a lost span in it
  assign line_room = ENTRY_CNT_W'(LINE_ENTRIES) - {1'b0, i_head[ENTRY_IDX_W-1:0]};
  assign hole_ahead = i_hole_valid && (i_hole_start[31:ENTRY_IDX_W] == i_head[31:ENTRY_IDX_W])
                      && (i_hole_start[ENTRY_IDX_W-1:0] > i_head[ENTRY_IDX_W-1:0]);
  assign line_limit = hole_ahead ? ({1'b0, i_hole_start[ENTRY_IDX_W-1:0]}
                                    - {1'b0, i_head[ENTRY_IDX_W-1:0]}) : line_room;
  assign read_count = (i_readable < RING_COUNT_W'(line_limit)) ? i_readable[ENTRY_CNT_W-1:0]
                      : line_limit;

  assign read_issue = !read_busy_r && (stage_left_r == '0) && (i_readable != '0) && !i_hole_skip
                      && !i_hold && i_room;
  assign read_done = i_r_valid && read_busy_r && !ar_valid_r;
  assign read_error = read_done && i_r_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r <= '0;
      read_busy_r <= 1'b0;
      read_count_r <= '0;
      stage_pos_r <= '0;
      stage_left_r <= '0;
    end else begin
      if (read_issue) begin
        ar_valid_r <= 1'b1;
        read_busy_r <= 1'b1;
        read_count_r <= read_count;
        ar_r <= '0;
        ar_r.addr <= i_ring_base + ADDR_W'({i_head[31:ENTRY_IDX_W], 6'b0});
        ar_r.id <= DNID_RING;
        ar_r.ctx.code <= CODE_RAW;
      end else if (ar_valid_r && i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end

      if (read_done) begin
        read_busy_r <= 1'b0;
        if (!read_error) begin
          stage_pos_r  <= i_head[ENTRY_IDX_W-1:0];
          stage_left_r <= read_count_r;
        end
      end else if (i_advance) begin
        stage_pos_r  <= stage_pos_r + 1'b1;
        stage_left_r <= stage_left_r - 1'b1;
      end
    end
  end

  // Staged line needs no reset
  always_ff @(posedge i_clk) begin
    if (read_done) stage_r <= i_r_data;
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;
  assign o_busy = read_busy_r;
  assign o_done = read_done;
  assign o_error = read_error;
  assign o_count = read_count_r;
  assign o_addr = ar_r.addr;
  assign o_stage_chunk = stage_r[stage_pos_r][CHUNK_W-1:0];
  assign o_stage_left = stage_left_r;

`ifndef SYNTHESIS
  a_stage_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_done && !read_error |-> stage_left_r == '0)
  else $error("ring line arrived over a staged line");
  a_stage_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> stage_left_r != '0)
  else $error("staged line advanced with no entry left");
  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_issue |-> read_count != '0 && 32'(i_head[ENTRY_IDX_W-1:0]) + 32'(read_count)
                   <= LINE_ENTRIES)
  else $error("ring read past its line");
  a_hole_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_issue && i_hole_valid |-> i_head != i_hole_start)
  else $error("ring read of a lost span");
  a_read_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> read_busy_r && !ar_valid_r)
  else $error("ring read data without a read");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("ring read request changed while stalled");
  a_ar_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid_r |-> read_busy_r)
  else $error("ring read request without a read");
  a_read_in_head_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_busy_r |-> read_count_r != '0 && stage_left_r == '0
                    && 32'(i_head[ENTRY_IDX_W-1:0]) + 32'(read_count_r) <= LINE_ENTRIES
                    && ar_r.addr == i_ring_base + ADDR_W'({i_head[31:ENTRY_IDX_W], 6'b0}))
  else $error("ring read left the head line");
  a_stage_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(stage_pos_r) + 32'(stage_left_r) <= LINE_ENTRIES)
  else $error("staged entries past the end of their line");
`endif

endmodule
