// Same-line compare of new operations

module imc_up_hazard
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_rd_new,
  input logic [LINE_ADDR_W-1:0] i_rd_line_addr,
  input logic i_wr_new,
  input logic [LINE_ADDR_W-1:0] i_wr_line_addr,
  input logic [READ_TRACKERS-1:0] i_rd_live,
  input logic [LINE_ADDR_W-1:0] i_rd_table[READ_TRACKERS],
  input logic [WRITE_TRACKERS-1:0] i_wr_live,
  input logic [LINE_ADDR_W-1:0] i_wr_table[WRITE_TRACKERS],
  output logic [WRITE_TRACKERS-1:0] o_rd_match_w,
  output logic o_rd_match_new,
  output logic [WRITE_TRACKERS-1:0] o_wr_match_w,
  output logic [READ_TRACKERS-1:0] o_wr_match_r
);

  logic [WRITE_TRACKERS-1:0] rd_match_w;
  logic [WRITE_TRACKERS-1:0] wr_match_w;
  logic [ READ_TRACKERS-1:0] wr_match_r;

  // Compare against the registered table; the trackers settle the result next cycle. The
  // vectors leave out whether an operation was created, which arrives late from the address
  // decode, because a tracker reads them only in its settle cycle.
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      rd_match_w[w] = i_wr_live[w] && (i_wr_table[w] == i_rd_line_addr);
      wr_match_w[w] = i_wr_live[w] && (i_wr_table[w] == i_wr_line_addr);
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      wr_match_r[r] = i_rd_live[r] && (i_rd_table[r] == i_wr_line_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_match_w   <= '0;
      o_rd_match_new <= 1'b0;
      o_wr_match_w   <= '0;
      o_wr_match_r   <= '0;
    end else begin
      o_rd_match_w   <= rd_match_w;
      o_rd_match_new <= i_rd_new && i_wr_new && (i_rd_line_addr == i_wr_line_addr);
      o_wr_match_w   <= wr_match_w;
      o_wr_match_r   <= wr_match_r;
    end
  end

endmodule
