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
  output logic o_room_two,
  input logic i_alloc,
  input logic [TAGBLK_W-1:0] i_alloc_block,
  input logic i_alloc_flush,
  input logic i_alloc_current,
  input data_t i_alloc_data,
  input logic i_flush_start,

  input logic i_lookup_load,
  input logic [TAGBLK_W-1:0] i_intake_block,
  input logic [TAGBLK_W-1:0] i_lookup_block,
  output logic o_match,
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
  addr_t alloc_addr;
  logic [INDEX_W-1:0] alloc_index;
  logic [INDEX_W-1:0] match_index;
  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] same_r;
  logic b_mine;
  logic [INDEX_W-1:0] b_index;
  logic send_full;
  logic send_empty;
  logic [INDEX_W-1:0] send_index;
  logic [$clog2(DEPTH+1)-1:0] send_count;
  logic b_fail_r;
  addr_t b_fail_addr_r;
  err_rpt_t err_r;

  // First free entry, room for two, and the current copy of a block
  always_comb begin
    int unsigned free;
    free = 0;
    alloc_index = '0;
    for (int index = DEPTH - 1; index >= 0; index--) begin
      if (!busy_r[index]) alloc_index = INDEX_W'(index);
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      free += int'(!busy_r[index]);
    end
    o_room = (free >= 1);
    o_room_two = (free >= 2);
    o_match = 1'b0;
    match_index = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      match[index] = busy_r[index] && current_r[index] && same_r[index];
      if (match[index]) begin
        o_match = 1'b1;
        match_index = INDEX_W'(index);
      end
    end
  end

  assign o_match_data = data_r[match_index];

  // Compare each block with the next lookup as that is loaded, and a new entry with the
  // lookup it meets, so a lookup finds its copy without a compare
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (i_lookup_load) begin
        if (i_alloc && alloc_index == INDEX_W'(index)) begin
          same_r[index] <= (i_alloc_block == i_intake_block);
        end else begin
          same_r[index] <= (block_r[index] == i_intake_block);
        end
      end else if (i_alloc && alloc_index == INDEX_W'(index)) begin
        same_r[index] <= (i_alloc_block == i_lookup_block);
      end
    end
  end

  assign b_mine  = i_b_valid && (i_b.src == DN_SRC_TAG);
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
        if (i_take && match_index == INDEX_W'(index)) current_r[index] <= 1'b0;
        if (i_alloc && block_r[index] == i_alloc_block) current_r[index] <= 1'b0;
        if (i_alloc && alloc_index == INDEX_W'(index)) begin
          busy_r[index] <= 1'b1;
          current_r[index] <= i_alloc_current;
          flush_r[index] <= i_alloc_flush || i_flush_start;
        end
      end
    end
  end

  imc_mee_tag_addr u_alloc_addr (
    .i_base (i_tag_base),
    .i_block(i_alloc_block),
    .o_addr (alloc_addr)
  );

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (i_alloc && alloc_index == INDEX_W'(index)) begin
        block_r[index] <= i_alloc_block;
        data_r[index]  <= i_alloc_data;
        addr_r[index]  <= alloc_addr;
      end
    end
  end

  // Send in allocation order
  imc_fifo #(
    .WIDTH(INDEX_W),
    .DEPTH(DEPTH)
  ) u_send (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_alloc),
    .i_data (alloc_index),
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

  // Write errors report a cycle after their B. A write-back held back by lockdown fails a
  // FLUSH but is not reported.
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

  assign o_flush_busy = (flush_r != '0);
  assign o_flush_fail = b_mine && (i_b.error || i_b.unsent) && flush_r[b_index];
  assign o_err = err_r;
  assign o_empty = (busy_r == '0);

  logic unused_count;
  assign unused_count = ^{send_count, i_b.tag};

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_room && !send_full)
    else $error("write-back queued with the queue full");
  for (genvar index = 0; index < DEPTH; index++) begin : g_same
    a_same: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r[index] && !$isunknown(i_lookup_block)
      |-> same_r[index] == (block_r[index] == i_lookup_block))
      else $error("write-back entry match differs from its block");
  end
  a_one_current: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(match))
    else $error("two current copies of one tag block");
  a_b_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_mine |-> busy_r[b_index] && i_b.tag < req_tag_t'(DEPTH))
    else $error("write response for a free write-back entry");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_wr_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(o_wr))
    else $error("write-back request changed while waiting");
  // verilog_format: on
`endif

endmodule
