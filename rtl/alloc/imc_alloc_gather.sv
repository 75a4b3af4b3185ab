// Gather line and ring writes

module imc_alloc_gather
  import imc_pkg::*;
#(
  parameter  int unsigned WRITE_DEPTH  = 4,
  localparam int unsigned LINE_ENTRIES = LINE_BYTES / 4,
  localparam int unsigned ENTRY_IDX_W  = $clog2(LINE_ENTRIES),
  localparam int unsigned ENTRY_CNT_W  = ENTRY_IDX_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input addr_t i_ring_base,
  input logic [31:0] i_tail,

  // Chunks to gather: freed ones, or for FLUSH the staged line, then the prefetch buffer
  input logic i_free_valid,
  input logic i_free_to_pf,
  input chunk_t i_free_chunk,
  output logic o_free_accept,
  input logic i_flush_move,
  input logic [ENTRY_CNT_W-1:0] i_stage_left,
  input chunk_t i_stage_chunk,
  input logic i_pf_empty,
  input chunk_t i_pf_chunk,

  // Refill of the prefetch buffer from the newest entry
  input  logic   i_pop,
  output chunk_t o_last_chunk,

  output logic o_full,
  output logic [ENTRY_CNT_W-1:0] o_count,
  output logic o_flush,
  output logic o_write,
  output logic o_w_pending,

  // Ring write in DRAM
  output logic  o_w_valid,
  output dn_w_t o_w,
  input  logic  i_w_ready,
  input  logic  i_b_valid,

  // Oldest write waiting for its response
  output logic o_ack,
  output logic [31:0] o_acked_start,
  output logic [ENTRY_CNT_W-1:0] o_acked_count,
  output logic o_queue_empty
);

  localparam int unsigned QUEUE_W = 32 + ENTRY_CNT_W;

  chunk_t gather_r[LINE_ENTRIES];
  logic [ENTRY_CNT_W-1:0] gather_count_r;
  logic [ENTRY_IDX_W-1:0] gather_start;
  logic [ENTRY_IDX_W-1:0] gather_slot;
  logic [ENTRY_IDX_W-1:0] gather_last;
  logic gather_full;
  logic [ENTRY_CNT_W-1:0] gather_room_r;
  logic [ENTRY_IDX_W-1:0] next_start;
  logic free_to_gather;
  logic gather_push;
  chunk_t gather_chunk;
  logic gather_flush;
  logic gather_write;
  logic w_valid_r;
  dn_w_t w_r;
  logic [LINE_ENTRIES-1:0][31:0] w_data;
  logic [LINE_ENTRIES-1:0][3:0] w_strb;
  logic write_queue_full;
  logic write_queue_empty;

  // Gather line fills upward from the tail
  assign gather_start = i_tail[ENTRY_IDX_W-1:0];
  assign gather_slot = gather_start + gather_count_r[ENTRY_IDX_W-1:0];
  assign gather_last = gather_start + gather_count_r[ENTRY_IDX_W-1:0] - 1'b1;
  assign gather_full = (gather_count_r == gather_room_r);

  // Take a freed chunk that the prefetch buffer has no room for
  assign free_to_gather = i_free_valid && !i_free_to_pf && !gather_full;

  always_comb begin
    gather_push  = free_to_gather;
    gather_chunk = i_free_chunk;
    if (i_flush_move && !gather_full) begin
      if (i_stage_left != '0) begin
        gather_push  = 1'b1;
        gather_chunk = i_stage_chunk;
      end else if (!i_pf_empty) begin
        gather_push  = 1'b1;
        gather_chunk = i_pf_chunk;
      end
    end
  end

  // Write the gather line when it reaches the end of its ring line, or for FLUSH
  assign gather_flush = i_flush_move && (i_stage_left == '0) && i_pf_empty;
  assign gather_write = (gather_count_r != '0) && (gather_full || gather_flush) && !w_valid_r
                        && !write_queue_full;

  always_comb begin
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      w_data[entry] = {{(32 - CHUNK_W) {1'b0}}, gather_r[entry]};
      w_strb[entry] = ((ENTRY_CNT_W'(entry) >= {1'b0, gather_start})
                       && (ENTRY_CNT_W'(entry) < {1'b0, gather_start} + gather_count_r))
                      ? 4'hF : 4'h0;
    end
  end

  // Keep the room up to the end of the tail line, which moves only with a write
  assign next_start = gather_start + gather_count_r[ENTRY_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_room_r <= ENTRY_CNT_W'(LINE_ENTRIES);
    end else if (gather_write) begin
      gather_room_r <= ENTRY_CNT_W'(LINE_ENTRIES) - {1'b0, next_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_count_r <= '0;
    end else if (gather_write) begin
      gather_count_r <= '0;
    end else if (gather_push) begin
      gather_count_r <= gather_count_r + 1'b1;
    end else if (i_pop) begin
      gather_count_r <= gather_count_r - 1'b1;
    end
  end

  // Gather entries need no reset
  always_ff @(posedge i_clk) begin
    if (gather_push && !gather_write) gather_r[gather_slot] <= gather_chunk;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_r <= '0;
    end else begin
      if (gather_write) begin
        w_valid_r <= 1'b1;
        w_r.addr <= i_ring_base + ADDR_W'({i_tail[31:ENTRY_IDX_W], 6'b0});
        w_r.id <= DNID_RING;
        w_r.len <= '0;
        w_r.data <= w_data;
        w_r.strb <= w_strb;
        w_r.last <= 1'b1;
      end else if (w_valid_r && i_w_ready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  // Entries and line of every ring write wait here for their B
  imc_fifo #(
    .WIDTH(QUEUE_W),
    .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (gather_write),
    .i_data ({i_tail, gather_count_r}),
    .o_full (write_queue_full),
    .i_pop  (i_b_valid && !write_queue_empty),
    .o_data ({o_acked_start, o_acked_count}),
    .o_empty(write_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_last_chunk = gather_r[gather_last];
  assign o_free_accept = free_to_gather;
  assign o_full = gather_full;
  assign o_count = gather_count_r;
  assign o_flush = gather_flush;
  assign o_write = gather_write;
  assign o_w_pending = w_valid_r;
  assign o_w_valid = w_valid_r;
  assign o_w = w_r;
  assign o_ack = i_b_valid && !write_queue_empty;
  assign o_queue_empty = write_queue_empty;

`ifndef SYNTHESIS
  a_gather_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(gather_room_r) + 32'(gather_start) == LINE_ENTRIES)
  else $error("gather line room differs from the tail");
  a_gather_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_push |-> !gather_full)
  else $error("push into a full gather line");
  a_gather_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> gather_count_r != '0 && !gather_push && !gather_write)
  else $error("gather line refill without an entry");
  a_write_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !write_queue_empty)
  else $error("ring write response without a write");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("ring write changed while stalled");

  // Newest queued write, which the W beat carries while it waits
  localparam int unsigned QUEUE_PTR_W = (WRITE_DEPTH > 1) ? $clog2(WRITE_DEPTH) : 1;

  logic [31:0] newest_start;
  logic [ENTRY_CNT_W-1:0] newest_count;
  logic [LINE_ENTRIES-1:0][3:0] newest_strb;
  logic queue_in_lines;

  always_comb begin
    logic [QUEUE_PTR_W-1:0] slot;
    logic [ENTRY_IDX_W-1:0] start;
    logic [ENTRY_CNT_W-1:0] count;
    slot = QUEUE_PTR_W'((int'(u_write_queue.rd_ptr_r) + int'(u_write_queue.count_r) + WRITE_DEPTH - 1)
                        % WRITE_DEPTH);
    {newest_start, newest_count} = u_write_queue.mem_r[slot];
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      newest_strb[entry] = ((ENTRY_CNT_W'(entry) >= {1'b0, newest_start[ENTRY_IDX_W-1:0]})
                            && (ENTRY_CNT_W'(entry) < {1'b0, newest_start[ENTRY_IDX_W-1:0]}
                                + newest_count)) ? 4'hF : 4'h0;
    end
    queue_in_lines = 1'b1;
    for (int index = 0; index < WRITE_DEPTH; index++) begin
      slot  = QUEUE_PTR_W'((int'(u_write_queue.rd_ptr_r) + index) % WRITE_DEPTH);
      start = u_write_queue.mem_r[slot][ENTRY_CNT_W+:ENTRY_IDX_W];
      count = u_write_queue.mem_r[slot][ENTRY_CNT_W-1:0];
      if (index < int'(u_write_queue.count_r)
          && (count == '0 || 32'(start) + 32'(count) > LINE_ENTRIES)) begin
        queue_in_lines = 1'b0;
      end
    end
  end

  a_gather_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_count_r <= gather_room_r)
  else $error("gather line past the end of its ring line");
  a_write_queue_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(u_write_queue.count_r) <= WRITE_DEPTH
    && (32'(u_write_queue.rd_ptr_r) + 32'(u_write_queue.count_r)) % WRITE_DEPTH
       == 32'(u_write_queue.wr_ptr_r))
  else $error("ring write queue pointers differ from the count");
  a_write_queue_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_in_lines)
  else $error("queued ring write empty or past the end of its line");
  a_w_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_valid_r |-> !write_queue_empty && w_r.strb == newest_strb
                  && w_r.addr == i_ring_base + ADDR_W'({newest_start[31:ENTRY_IDX_W], 6'b0}))
  else $error("ring write differs from the newest queued write");
`endif

endmodule
