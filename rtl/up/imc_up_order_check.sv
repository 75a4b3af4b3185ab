// Same-line order checker

module imc_up_order_check #(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + 6,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS),
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // New line operations
  input logic i_rd_new,
  input logic [RIDX_W-1:0] i_rd_tag,
  input logic [LINE_ADDR_W-1:0] i_rd_line_addr,
  input logic i_wr_new,
  input logic [WIDX_W-1:0] i_wr_tag,
  input logic [LINE_ADDR_W-1:0] i_wr_line_addr,

  // Tracker state
  input logic [ READ_TRACKERS-1:0] i_rd_live,
  input logic [ READ_TRACKERS-1:0] i_rd_pending,
  input logic [WRITE_TRACKERS-1:0] i_wr_live,
  input logic [WRITE_TRACKERS-1:0] i_wr_done,

  // Reads taking data: a lookup, a settle onto a forward source and a forward request
  input logic i_rd_lookup,
  input logic [RIDX_W-1:0] i_rd_lookup_tag,
  input logic i_rd_attach,
  input logic [RIDX_W-1:0] i_rd_attach_tag,
  input logic [WIDX_W-1:0] i_rd_attach_wtag,
  input logic i_fwd,
  input logic [RIDX_W-1:0] i_fwd_rtag,
  input logic [WIDX_W-1:0] i_fwd_wtag,

  // Writes taking effect: the old line's lookup and the compressor request
  input logic i_wr_lookup,
  input logic [WIDX_W-1:0] i_wr_lookup_tag,
  input logic i_wr_comp,
  input logic [WIDX_W-1:0] i_wr_comp_tag
);

  // Line of each operation, and the operations that were older and unfinished at its creation
  logic [LINE_ADDR_W-1:0] rd_line_r[READ_TRACKERS];
  logic [LINE_ADDR_W-1:0] wr_line_r[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] wr_older_r[WRITE_TRACKERS];
  logic [READ_TRACKERS-1:0] wr_reads_r[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] rd_older_r[READ_TRACKERS];
  logic [READ_TRACKERS-1:0] rd_newest_valid_r;
  logic [WIDX_W-1:0] rd_newest_r[READ_TRACKERS];

  logic [WRITE_TRACKERS-1:0] wr_older[WRITE_TRACKERS];
  logic [READ_TRACKERS-1:0] wr_reads[WRITE_TRACKERS];
  logic [WRITE_TRACKERS-1:0] rd_older[READ_TRACKERS];
  logic [WRITE_TRACKERS-1:0] open_for_wr;
  logic [WRITE_TRACKERS-1:0] open_for_rd;
  logic [WRITE_TRACKERS-1:0] newest_for_rd;
  logic [READ_TRACKERS-1:0] reads_for_wr;
  logic [WRITE_TRACKERS-1:0] done_in_order;
  logic wr_comp_ok;
  logic wr_lookup_ok;
  logic rd_lookup_ok;
  logic rd_attach_ok;
  logic fwd_ok;

  // Drop older operations as they finish, so a tag that is reused starts clean
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      wr_older[w] = wr_older_r[w] & ~i_wr_done;
      wr_reads[w] = wr_reads_r[w] & i_rd_pending;
    end
    for (int r = 0; r < READ_TRACKERS; r++) rd_older[r] = rd_older_r[r] & ~i_wr_done;
  end

  // Collect the unfinished writes and reads of a new operation's line
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      open_for_wr[w] = i_wr_live[w] && !i_wr_done[w] && (wr_line_r[w] == i_wr_line_addr);
      open_for_rd[w] = i_wr_live[w] && !i_wr_done[w] && (wr_line_r[w] == i_rd_line_addr);
    end
    for (int r = 0; r < READ_TRACKERS; r++) begin
      reads_for_wr[r] = i_rd_live[r] && i_rd_pending[r] && (rd_line_r[r] == i_wr_line_addr);
    end

    // Find the youngest unfinished write, the one that no other unfinished write follows
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      newest_for_rd[w] = open_for_rd[w];
      for (int y = 0; y < WRITE_TRACKERS; y++) begin
        if (open_for_rd[y] && wr_older[y][w]) newest_for_rd[w] = 1'b0;
      end
    end
  end

  // Record each new operation; a write created in the same cycle as a read is the older
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_newest_valid_r <= '0;
      for (int w = 0; w < WRITE_TRACKERS; w++) begin
        wr_older_r[w] <= '0;
        wr_reads_r[w] <= '0;
      end
      for (int r = 0; r < READ_TRACKERS; r++) rd_older_r[r] <= '0;
    end else begin
      for (int w = 0; w < WRITE_TRACKERS; w++) begin
        wr_older_r[w] <= wr_older[w];
        wr_reads_r[w] <= wr_reads[w];
      end
      for (int r = 0; r < READ_TRACKERS; r++) rd_older_r[r] <= rd_older[r];
      if (i_wr_new) begin
        wr_older_r[i_wr_tag] <= open_for_wr;
        wr_reads_r[i_wr_tag] <= reads_for_wr;
      end
      if (i_rd_new) begin
        rd_older_r[i_rd_tag] <= open_for_rd;
        rd_newest_valid_r[i_rd_tag] <= |open_for_rd;
        for (int w = 0; w < WRITE_TRACKERS; w++) begin
          if (newest_for_rd[w]) rd_newest_r[i_rd_tag] <= WIDX_W'(w);
        end
        if (i_wr_new && (i_wr_line_addr == i_rd_line_addr)) begin
          rd_older_r[i_rd_tag][i_wr_tag] <= 1'b1;
          rd_newest_valid_r[i_rd_tag] <= 1'b1;
          rd_newest_r[i_rd_tag] <= i_wr_tag;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_new) wr_line_r[i_wr_tag] <= i_wr_line_addr;
    if (i_rd_new) rd_line_r[i_rd_tag] <= i_rd_line_addr;
  end

  // Judge each event against the operations older than it
  always_comb begin
    for (int w = 0; w < WRITE_TRACKERS; w++) begin
      done_in_order[w] = !i_wr_done[w] || (wr_older[w] == '0);
    end
    wr_comp_ok = !i_wr_comp || ((wr_older[i_wr_comp_tag] == '0) && (wr_reads[i_wr_comp_tag] == '0));
    wr_lookup_ok = !i_wr_lookup || (wr_older[i_wr_lookup_tag] == '0);
    rd_lookup_ok = !i_rd_lookup || (rd_older[i_rd_lookup_tag] == '0);
    rd_attach_ok = !i_rd_attach || (rd_newest_valid_r[i_rd_attach_tag]
                                     && (rd_newest_r[i_rd_attach_tag] == i_rd_attach_wtag));
    fwd_ok = !i_fwd || (rd_newest_valid_r[i_fwd_rtag] && (rd_newest_r[i_fwd_rtag] == i_fwd_wtag));
  end

  // Each property is one clocked expression, so the same lines serve the proof
  a_write_done_in_order :
  assert property (@(posedge i_clk) !i_rst_n || (&done_in_order))
  else $error("write finished before an older write to its line");
  a_write_after_older :
  assert property (@(posedge i_clk) !i_rst_n || wr_comp_ok)
  else $error("write took effect before an older operation on its line");
  a_old_line_after_writes :
  assert property (@(posedge i_clk) !i_rst_n || wr_lookup_ok)
  else $error("partial write read its old line before an older write finished");
  a_read_after_writes :
  assert property (@(posedge i_clk) !i_rst_n || rd_lookup_ok)
  else $error("read looked its line up before an older write finished");
  a_attach_newest :
  assert property (@(posedge i_clk) !i_rst_n || rd_attach_ok)
  else $error("read settled on a write that is not the newest older write");
  a_forward_newest :
  assert property (@(posedge i_clk) !i_rst_n || fwd_ok)
  else $error("read forwarded from a write that is not the newest older write");

endmodule
