// Page buffer of one re-encryption slot

module imc_mee_rekey_buffer
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Line data with its read hash
  input  logic  i_line_we,
  input  line_t i_line_waddr,
  input  data_t i_line_wdata,
  input  mac_t  i_line_whash,
  input  logic  i_line_re,
  input  line_t i_line_raddr,
  output data_t o_line_rdata,
  output mac_t  o_line_rhash,

  // Tag masks
  input  logic  i_mask_we,
  input  line_t i_mask_waddr,
  input  mac_t  i_mask_wdata,
  input  logic  i_mask_re,
  input  line_t i_mask_raddr,
  output mac_t  o_mask_rdata,

  // Stored tags
  input  logic  i_tag_we,
  input  line_t i_tag_waddr,
  input  mac_t  i_tag_wdata,
  input  logic  i_tag_re,
  input  line_t i_tag_raddr,
  output mac_t  o_tag_rdata
);

  localparam int unsigned ROW_W = DATA_W + MAC_W;

  logic [ROW_W-1:0] line_rdata;

  // Lines of the page, 4 KiB and their hashes, in macros
  imc_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(PAGE_LINES)
  ) u_lines (
    .i_clk(i_clk),
    .i_re(i_line_re),
    .i_raddr(i_line_raddr),
    .o_rdata(line_rdata),
    .i_we(i_line_we),
    .i_waddr(i_line_waddr),
    .i_wdata({i_line_whash, i_line_wdata})
  );

  assign o_line_rdata = line_rdata[DATA_W-1:0];
  assign o_line_rhash = line_rdata[ROW_W-1:DATA_W];

  // Tag masks of the page
  imc_ram_1r1w #(
    .WIDTH(MAC_W),
    .DEPTH(PAGE_LINES)
  ) u_masks (
    .i_clk(i_clk),
    .i_re(i_mask_re),
    .i_raddr(i_mask_raddr),
    .o_rdata(o_mask_rdata),
    .i_we(i_mask_we),
    .i_waddr(i_mask_waddr),
    .i_wdata(i_mask_wdata)
  );

  // Tags of the page
  imc_ram_1r1w #(
    .WIDTH(MAC_W),
    .DEPTH(PAGE_LINES)
  ) u_tags (
    .i_clk(i_clk),
    .i_re(i_tag_re),
    .i_raddr(i_tag_raddr),
    .o_rdata(o_tag_rdata),
    .i_we(i_tag_we),
    .i_waddr(i_tag_waddr),
    .i_wdata(i_tag_wdata)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  // A read of a row written in the same cycle would return the old row
  a_line_no_collision: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_re && i_line_we |-> i_line_raddr != i_line_waddr)
    else $error("page buffer row %0d read while written", i_line_raddr);
  a_mask_no_collision: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mask_re && i_mask_we |-> i_mask_raddr != i_mask_waddr)
    else $error("mask row %0d read while written", i_mask_raddr);
  a_tag_no_collision: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_re && i_tag_we |-> i_tag_raddr != i_tag_waddr)
    else $error("tag row %0d read while written", i_tag_raddr);
`endif
  // verilog_format: on

endmodule
