// Tag cache write-back queue

module imc_mee_tag_wbq
  import imc_mee_pkg::*;
#(
  parameter  int unsigned DEPTH   = 8,
  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input line_addr_t i_tag_base,

  output logic o_room,
  input logic i_alloc,
  input logic [TAGBLK_W-1:0] i_alloc_block,
  input logic i_alloc_flush,
  input logic i_flush_start,
  output logic [INDEX_W-1:0] o_alloc_index,

  input logic i_data_valid,
  input logic [INDEX_W-1:0] i_data_index,
  input data_t i_data,

  input logic [TAGBLK_W-1:0] i_lookup_block,
  output logic o_match,
  output logic [INDEX_W-1:0] o_match_index,
  output data_t o_match_data,
  input logic i_take,

  output logic o_wr_valid,
  output dn_wr_req_t o_wr,
  input logic i_wr_ready,

  input logic  i_b_valid,
  input dn_b_t i_b,

  output logic o_flush_busy,
  output logic o_flush_fail,
  output err_rpt_t o_err,
  output logic o_empty
);

  logic [DEPTH-1:0] busy_r;
  logic [DEPTH-1:0] current_r;
  logic [DEPTH-1:0] flush_r;
  logic [DEPTH-1:0][TAGBLK_W-1:0] block_r;
  data_t data_r[DEPTH];
  addr_t [DEPTH-1:0] addr_r;
  logic [TAGBLK_W-1:0] alloc_block_r;
  addr_t data_addr;
  logic [DEPTH-1:0] match;
  logic b_mine;
  logic [INDEX_W-1:0] b_index;
  logic send_full;
  logic send_empty;
  logic [INDEX_W-1:0] send_index;
  logic [$clog2(DEPTH+1)-1:0] send_count;
  logic b_fail_r;
  addr_t b_fail_addr_r;
  err_rpt_t err_r;

  // First free entry, and the current copy of a block
  always_comb begin
    o_room = 1'b0;
    o_alloc_index = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (!busy_r[index]) begin
        o_room = 1'b1;
        o_alloc_index = INDEX_W'(index);
      end
    end
    o_match = 1'b0;
    o_match_index = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      match[index] = busy_r[index] && current_r[index] && (block_r[index] == i_lookup_block);
      if (match[index]) begin
        o_match = 1'b1;
        o_match_index = INDEX_W'(index);
      end
    end
  end

  // A copy whose data is written in this cycle is taken from the write
  assign o_match_data = (i_data_valid && i_data_index == o_match_index) ? i_data
                        : data_r[o_match_index];

  assign b_mine = i_b_valid && (i_b.src == DN_SRC_TAG);
  assign b_index = INDEX_W'(i_b.tag);

  // Entries live from allocation to their B; only the newest copy of a block is current.
  // FLUSH also waits for the write-backs already queued when it starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      current_r <= '0;
      flush_r <= '0;
    end else begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (i_flush_start && busy_r[index]) flush_r[index] <= 1'b1;
        if (b_mine && b_index == INDEX_W'(index)) begin
          busy_r[index] <= 1'b0;
          current_r[index] <= 1'b0;
          flush_r[index] <= 1'b0;
        end
        if (i_take && o_match_index == INDEX_W'(index)) current_r[index] <= 1'b0;
        if (i_alloc && block_r[index] == i_alloc_block) current_r[index] <= 1'b0;
        if (i_alloc && o_alloc_index == INDEX_W'(index)) begin
          busy_r[index] <= 1'b1;
          current_r[index] <= 1'b1;
          flush_r[index] <= i_alloc_flush;
        end
      end
    end
  end

  // Data follows its allocation by one cycle, so the address is formed from the block held
  // since then
  always_ff @(posedge i_clk) begin
    if (i_alloc) alloc_block_r <= i_alloc_block;
  end

  assign data_addr = {i_tag_base + LINE_ADDR_W'(alloc_block_r), 6'h0};

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (i_alloc && o_alloc_index == INDEX_W'(index)) block_r[index] <= i_alloc_block;
      if (i_data_valid && i_data_index == INDEX_W'(index)) begin
        data_r[index] <= i_data;
        addr_r[index] <= data_addr;
      end
    end
  end

  // Send in the order the data came in
  imc_fifo #(
    .WIDTH(INDEX_W),
    .DEPTH(DEPTH)
  ) u_send (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_data_valid),
    .i_data (i_data_index),
    .o_full (send_full),
    .i_pop  (o_wr_valid && i_wr_ready),
    .o_data (send_index),
    .o_empty(send_empty),
    .o_count(send_count)
  );

  assign o_wr_valid = !send_empty;

  always_comb begin
    o_wr = '0;
    o_wr.tag = req_tag_t'(send_index);
    o_wr.kind = DN_TAGBLK;
    o_wr.addr = addr_r[send_index];
    o_wr.data = data_r[send_index];
    o_wr.strb = '1;
  end

  // Write errors report a cycle after their B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_fail_r <= 1'b0;
      err_r <= '0;
    end else begin
      b_fail_r <= b_mine && i_b.error;
      err_r.valid <= b_fail_r;
      err_r.kind <= ERR_WRITE;
      err_r.addr <= b_fail_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_mine) b_fail_addr_r <= addr_r[b_index];
  end

  // Flush writes still owed

  assign o_flush_busy = (flush_r != '0);
  assign o_flush_fail = b_mine && i_b.error && flush_r[b_index];
  assign o_err = err_r;
  assign o_empty = (busy_r == '0);

  logic unused_count;
  assign unused_count = ^{send_count, i_b.tag};

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_room)
    else $error("write-back queued with the queue full");
  a_one_current: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(match))
    else $error("two current copies of one tag block");
  a_b_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_mine |-> busy_r[b_index] && i_b.tag < req_tag_t'(DEPTH))
    else $error("write response for a free write-back entry");
  logic alloc_late;
  logic [INDEX_W-1:0] alloc_late_index;
  always_ff @(posedge i_clk) begin
    alloc_late <= i_rst_n && i_alloc;
    alloc_late_index <= o_alloc_index;
  end
  a_data_follows_alloc: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_data_valid == alloc_late && (!i_data_valid || i_data_index == alloc_late_index))
    else $error("write-back data not in the cycle after its allocation");
  a_send_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_data_valid |-> !send_full && busy_r[i_data_index])
    else $error("write-back data for a free entry, or send queue overflow");
  a_wr_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(o_wr))
    else $error("write-back request changed while waiting");
  // verilog_format: on
`endif

endmodule
