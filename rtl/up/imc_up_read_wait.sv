// Older reads each write waits for

module imc_up_read_wait #(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_settle_valid,
  input logic [WIDX_W-1:0] i_settle_tag,
  input logic [READ_TRACKERS-1:0] i_match_r,
  input logic [READ_TRACKERS-1:0] i_r_pending,
  output logic [WRITE_TRACKERS-1:0] o_blocked
);

  // One row per read tracker, one column per write
  logic [WRITE_TRACKERS-1:0] wait_r  [READ_TRACKERS];
  logic [WRITE_TRACKERS-1:0] wait_nxt[READ_TRACKERS];

  // Collect the reads each write still waits for
  always_comb begin
    o_blocked = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (i_r_pending[r]) o_blocked = o_blocked | wait_r[r];
    end
  end

  // Clear a row when its read has data, and fill a column as a write settles
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      wait_nxt[r] = i_r_pending[r] ? wait_r[r] : '0;
      if (i_settle_valid) wait_nxt[r][i_settle_tag] = i_match_r[r] && i_r_pending[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < READ_TRACKERS; r++) wait_r[r] <= '0;
    end else begin
      for (int r = 0; r < READ_TRACKERS; r++) wait_r[r] <= wait_nxt[r];
    end
  end

endmodule
