// Tag cache miss registers

module imc_mee_tag_mshr
  import imc_mee_pkg::*;
#(
  parameter  int unsigned MSHRS   = 8,
  parameter  int unsigned ENTRY_W = 9,
  localparam int unsigned MSHR_W  = (MSHRS > 1) ? $clog2(MSHRS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input line_addr_t i_tag_base,

  input logic i_lookup_load,
  input logic [TAGBLK_W-1:0] i_intake_block,
  input logic [TAGBLK_W-1:0] i_lookup_block,
  output logic o_match,
  output logic [MSHR_W-1:0] o_match_index,
  output logic o_match_filled,
  output logic o_match_error,
  output logic [TAGS_PER_BLOCK-1:0] o_match_merged,
  output data_t o_match_data,

  output logic o_free,
  output logic [MSHR_W-1:0] o_free_index,
  input logic i_prepare,
  input logic i_alloc,
  input logic [TAGBLK_W-1:0] i_alloc_block,
  input logic [ENTRY_W-1:0] i_alloc_entry,
  input logic i_alloc_copy,
  input data_t i_alloc_data,

  input logic i_write,
  input logic [MSHR_W-1:0] i_write_index,
  input logic [2:0] i_write_slot,
  input mac_t i_write_mac,

  input logic i_fill_valid,
  input logic [MSHR_W-1:0] i_fill_index,
  input data_t i_fill_data,
  input logic i_fill_error,
  output addr_t o_fill_addr,

  output logic o_rd_valid,
  output logic [MSHR_W-1:0] o_rd_index,
  output addr_t o_rd_addr,
  input logic i_rd_taken,

  output logic o_install_valid,
  output logic [MSHR_W-1:0] o_install_index,
  input logic i_install,
  input logic [MSHR_W-1:0] i_install_index,
  output logic [ENTRY_W-1:0] o_install_entry,
  output data_t o_install_data,
  output logic o_install_dirty,
  output logic o_install_error,

  output logic [MSHRS-1:0] o_busy,
  output logic [MSHRS-1:0] o_dirty,
  output logic [MSHRS-1:0][ENTRY_W-1:0] o_entry
);

  localparam int unsigned SLOT_W = MAC_W;

  logic [MSHRS-1:0] busy_r;
  logic [MSHRS-1:0] filled_r;
  logic [MSHRS-1:0] error_r;
  logic [MSHRS-1:0] copy_r;
  logic [MSHRS-1:0][TAGBLK_W-1:0] block_r;
  logic [MSHRS-1:0][ENTRY_W-1:0] entry_r;
  logic [MSHRS-1:0][TAGS_PER_BLOCK-1:0] merged_r;
  logic [MSHRS-1:0][TAGS_PER_BLOCK-1:0][SLOT_W-1:0] data_r;
  logic [MSHRS-1:0] match;
  logic [MSHRS-1:0] same_r;
  logic [MSHRS-1:0] arrive;
  addr_t [MSHRS-1:0] addr_r;
  logic alloc_late_r;
  logic [MSHR_W-1:0] alloc_late_index_r;
  logic [TAGBLK_W-1:0] alloc_late_block_r;
  addr_t alloc_late_addr;
  logic rd_full;
  logic rd_empty;
  logic [$clog2(MSHRS+1)-1:0] rd_count;

  // Find the miss register of a block, and the first free one
  always_comb begin
    o_match = 1'b0;
    o_match_index = '0;
    o_free = 1'b0;
    o_free_index = '0;
    for (int unsigned index = 0; index < MSHRS; index++) begin
      match[index]  = busy_r[index] && same_r[index];
      arrive[index] = i_fill_valid && (i_fill_index == MSHR_W'(index));
      if (match[index]) begin
        o_match = 1'b1;
        o_match_index = MSHR_W'(index);
      end
    end
    for (int index = MSHRS - 1; index >= 0; index--) begin
      if (!busy_r[index]) begin
        o_free = 1'b1;
        o_free_index = MSHR_W'(index);
      end
    end
  end

  // Compare each block with the next lookup as that is loaded, so a lookup finds its miss
  // register without a compare. Blocks change only by an allocation, which loads a lookup.
  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < MSHRS; index++) begin
      if (i_lookup_load) begin
        if (i_alloc && o_free_index == MSHR_W'(index)) begin
          same_r[index] <= (i_alloc_block == i_intake_block);
        end else begin
          same_r[index] <= (block_r[index] == i_intake_block);
        end
      end
    end
  end

  // Present the matched block with a fill of this cycle already merged
  always_comb begin
    o_match_filled = filled_r[o_match_index] || arrive[o_match_index];
    o_match_error  = error_r[o_match_index] || (arrive[o_match_index] && i_fill_error);
    o_match_merged = merged_r[o_match_index];
    for (int unsigned slot = 0; slot < TAGS_PER_BLOCK; slot++) begin
      o_match_data[SLOT_W*slot+:SLOT_W] =
          (arrive[o_match_index] && !merged_r[o_match_index][slot] && !i_fill_error)
          ? i_fill_data[SLOT_W*slot+:SLOT_W] : data_r[o_match_index][slot];
    end
  end

  // Registers: allocation, fill, merge and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      filled_r <= '0;
      error_r  <= '0;
    end else begin
      for (int unsigned index = 0; index < MSHRS; index++) begin
        if (i_install && i_install_index == MSHR_W'(index)) begin
          busy_r[index]   <= 1'b0;
          filled_r[index] <= 1'b0;
          error_r[index]  <= 1'b0;
        end
        if (arrive[index]) begin
          filled_r[index] <= 1'b1;
          error_r[index]  <= i_fill_error;
        end
        if (i_alloc && o_free_index == MSHR_W'(index)) begin
          busy_r[index]   <= 1'b1;
          filled_r[index] <= i_alloc_copy;
          error_r[index]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned index = 0; index < MSHRS; index++) begin
      if (arrive[index] && !i_fill_error) begin
        for (int unsigned slot = 0; slot < TAGS_PER_BLOCK; slot++) begin
          if (!merged_r[index][slot]) data_r[index][slot] <= i_fill_data[SLOT_W*slot+:SLOT_W];
        end
      end
      if (i_prepare && o_free_index == MSHR_W'(index)) begin
        merged_r[index] <= '0;
        data_r[index]   <= i_alloc_data;
      end
      if (i_alloc && o_free_index == MSHR_W'(index)) begin
        block_r[index] <= i_alloc_block;
        entry_r[index] <= i_alloc_entry;
        copy_r[index]  <= i_alloc_copy;
      end
      if (i_write && i_write_index == MSHR_W'(index)) begin
        merged_r[index][i_write_slot] <= 1'b1;
        data_r[index][i_write_slot]   <= i_write_mac;
      end
    end
  end

  // Form the block address in the cycle after allocation, then queue the fill read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_late_r <= 1'b0;
    end else begin
      alloc_late_r <= i_alloc && !i_alloc_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      alloc_late_index_r <= o_free_index;
      alloc_late_block_r <= i_alloc_block;
    end
    if (alloc_late_r) addr_r[alloc_late_index_r] <= alloc_late_addr;
  end

  imc_mee_tag_addr u_alloc_addr (
    .i_base (i_tag_base),
    .i_block(alloc_late_block_r),
    .o_addr (alloc_late_addr)
  );

  // Fill reads leave in allocation order
  imc_fifo #(
    .WIDTH(MSHR_W),
    .DEPTH(MSHRS)
  ) u_rd_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (alloc_late_r),
    .i_data (alloc_late_index_r),
    .o_full (rd_full),
    .i_pop  (i_rd_taken),
    .o_data (o_rd_index),
    .o_empty(rd_empty),
    .o_count(rd_count)
  );

  assign o_rd_valid  = !rd_empty;
  assign o_fill_addr = addr_r[i_fill_index];
  assign o_rd_addr   = addr_r[o_rd_index];

  // Offer the first filled register for installation
  always_comb begin
    o_install_valid = 1'b0;
    o_install_index = '0;
    for (int index = MSHRS - 1; index >= 0; index--) begin
      if (filled_r[index]) begin
        o_install_valid = 1'b1;
        o_install_index = MSHR_W'(index);
      end
    end
  end

  assign o_install_entry = entry_r[i_install_index];
  assign o_install_data  = data_r[i_install_index];
  assign o_install_dirty = copy_r[i_install_index] || (merged_r[i_install_index] != '0);
  assign o_install_error = error_r[i_install_index];

  for (genvar index = 0; index < MSHRS; index++) begin : g_state
    assign o_dirty[index] = busy_r[index] && (copy_r[index] || (merged_r[index] != '0));
  end

  assign o_busy  = busy_r;
  assign o_entry = entry_r;

  logic unused_count;
  assign unused_count = ^rd_count;

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar index = 0; index < MSHRS; index++) begin : g_same
    a_same: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r[index] && !$isunknown(i_lookup_block)
      |-> same_r[index] == (block_r[index] == i_lookup_block))
      else $error("miss register match differs from its block");
  end
  a_one_match: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(match))
    else $error("block held by two miss registers");
  a_alloc_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_free && !o_match && i_prepare)
    else $error("miss register allocated with none free, or for a block already missing");
  a_fill_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> busy_r[i_fill_index] && !filled_r[i_fill_index] && !copy_r[i_fill_index])
    else $error("fill for a miss register that does not await one");
  a_install_filled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_install |-> filled_r[i_install_index])
    else $error("install of a miss register that is not filled");
  a_prepare_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prepare |-> o_free && !busy_r[o_free_index])
    else $error("miss register prepared while busy");
  a_write_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> busy_r[i_write_index] || (i_prepare && o_free_index == i_write_index))
    else $error("merge into a free miss register");
  a_rd_fifo: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_late_r |-> !rd_full)
    else $error("fill read queue overflow");
  // verilog_format: on
`endif

endmodule
