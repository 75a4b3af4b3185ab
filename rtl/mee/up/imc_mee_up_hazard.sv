// Same-line compare and line order chains

module imc_mee_up_hazard
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_rd_new,
  input logic [SLOT_W-1:0] i_rd_slot,
  input line_addr_t i_rd_line,
  input logic i_wr_new,
  input logic [SLOT_W-1:0] i_wr_slot,
  input line_addr_t i_wr_line,
  input logic [OPS-1:0] i_live,
  input logic [OPS-1:0] i_free,
  input logic [1:0] i_wr_settle_class,
  output line_addr_t o_line[OPS],
  output logic o_rd_settle,
  output logic [SLOT_W-1:0] o_rd_slot,
  output logic o_rd_pred_valid,
  output logic [SLOT_W-1:0] o_rd_pred,
  output logic o_rd_src_valid,
  output logic [SLOT_W-1:0] o_rd_src,
  output logic o_wr_settle,
  output logic [SLOT_W-1:0] o_wr_slot,
  output logic o_wr_pred_valid,
  output logic [SLOT_W-1:0] o_wr_pred,
  output logic o_wr_src_valid,
  output logic [SLOT_W-1:0] o_wr_src
);

  // Region classes that refuse a line
  localparam logic [1:0] CLASS_SLVERR = 2'd2;
  localparam logic [1:0] CLASS_DECERR = 2'd3;

  // Line table and the youngest operation, and youngest write, of each line
  line_addr_t line_r[OPS];
  logic [OPS-1:0] tail_r;
  logic [OPS-1:0] write_tail_r;
  logic [OPS-1:0] is_write;

  // Compare results of the operations created last cycle
  logic rd_new_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic wr_new_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic pair_r;
  logic [OPS-1:0] rd_match_r;
  logic [OPS-1:0] wr_match_r;
  logic [OPS-1:0] rd_match;
  logic [OPS-1:0] wr_match;

  // Settle vectors
  logic wr_refused;
  logic pair;
  logic [OPS-1:0] settle_mask;
  logic [OPS-1:0] rd_pred_vec;
  logic [OPS-1:0] rd_src_vec;
  logic [OPS-1:0] wr_pred_vec;
  logic [OPS-1:0] wr_src_vec;

  // Encode a one-hot vector
  function automatic logic [SLOT_W-1:0] encode(logic [OPS-1:0] bits);
    encode = '0;
    for (int i = 0; i < OPS; i++) begin
      if (bits[i]) encode = encode | SLOT_W'(i);
    end
  endfunction

  always_comb begin
    for (int i = 0; i < OPS; i++) begin
      is_write[i] = (i >= READ_TRACKERS);
    end
  end

  assign o_line = line_r;

  // Write the table on creation
  always_ff @(posedge i_clk) begin
    if (i_rd_new) line_r[i_rd_slot] <= i_rd_line;
    if (i_wr_new) line_r[i_wr_slot] <= i_wr_line;
  end

  // Compare the new lines against the table, registered for the clock
  always_comb begin
    for (int i = 0; i < OPS; i++) begin
      rd_match[i] = (line_r[i] == i_rd_line);
      wr_match[i] = (line_r[i] == i_wr_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_new_r <= 1'b0;
      wr_new_r <= 1'b0;
    end else begin
      rd_new_r <= i_rd_new;
      wr_new_r <= i_wr_new;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_slot_r <= i_rd_slot;
    wr_slot_r <= i_wr_slot;
    pair_r <= i_rd_new && i_wr_new && (i_rd_line == i_wr_line);
    rd_match_r <= rd_match;
    wr_match_r <= wr_match;
  end

  // Settle: the predecessor is the line's tail, the source its youngest write. An AW and
  // an AR of one line created together count the AW first.
  // Keep a write refused at split (SLVERR or DECERR) out of its line's order, because it
  // writes nothing. It takes no predecessor and becomes neither tail, so its W data is
  // never forwarded.
  assign wr_refused = (i_wr_settle_class == CLASS_SLVERR) || (i_wr_settle_class == CLASS_DECERR);
  assign pair = pair_r && !wr_refused;
  assign settle_mask = i_live & ~i_free;
  assign wr_pred_vec = wr_refused ? '0 : (wr_match_r & tail_r & settle_mask);
  assign wr_src_vec = wr_refused ? '0 : (wr_match_r & write_tail_r & settle_mask);
  assign rd_pred_vec = pair ? '0 : (rd_match_r & tail_r & settle_mask);
  assign rd_src_vec = pair ? '0 : (rd_match_r & write_tail_r & settle_mask);

  assign o_rd_settle = rd_new_r;
  assign o_rd_slot = rd_slot_r;
  assign o_rd_pred_valid = pair || (|rd_pred_vec);
  assign o_rd_pred = pair ? wr_slot_r : encode(rd_pred_vec);
  assign o_rd_src_valid = pair || (|rd_src_vec);
  assign o_rd_src = pair ? wr_slot_r : encode(rd_src_vec);
  assign o_wr_settle = wr_new_r;
  assign o_wr_slot = wr_slot_r;
  assign o_wr_pred_valid = |wr_pred_vec;
  assign o_wr_pred = encode(wr_pred_vec);
  assign o_wr_src_valid = |wr_src_vec;
  assign o_wr_src = encode(wr_src_vec);

  // Move the tails to the settled operations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      write_tail_r <= '0;
    end else begin
      for (int i = 0; i < OPS; i++) begin
        logic tail_nxt;
        logic write_tail_nxt;
        tail_nxt = tail_r[i];
        write_tail_nxt = write_tail_r[i];
        if ((wr_new_r && wr_pred_vec[i]) || (rd_new_r && rd_pred_vec[i])) tail_nxt = 1'b0;
        if (wr_new_r && wr_src_vec[i]) write_tail_nxt = 1'b0;
        if (rd_new_r && rd_slot_r == SLOT_W'(i)) tail_nxt = 1'b1;
        if (wr_new_r && !wr_refused && wr_slot_r == SLOT_W'(i)) begin
          tail_nxt = !(rd_new_r && pair);
          write_tail_nxt = 1'b1;
        end
        if (i_free[i] || (i_rd_new && i_rd_slot == SLOT_W'(i))
            || (i_wr_new && i_wr_slot == SLOT_W'(i))) begin
          tail_nxt = 1'b0;
          write_tail_nxt = 1'b0;
        end
        tail_r[i] <= tail_nxt;
        write_tail_r[i] <= write_tail_nxt && is_write[i];
      end
    end
  end

`ifndef SYNTHESIS
  // Mark the trackers that hold a write refused at split
  logic [OPS-1:0] refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else begin
      if (i_wr_new) refused_r[i_wr_slot] <= 1'b0;
      if (wr_new_r && wr_refused) refused_r[wr_slot_r] <= 1'b1;
    end
  end

  a_one_pred_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_new_r |-> $onehot0(
      rd_pred_vec
  ) && $onehot0(
      rd_src_vec
  ))
  else $error("read settles behind more than one tail");
  a_one_pred_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_new_r |-> $onehot0(
      wr_pred_vec
  ) && $onehot0(
      wr_src_vec
  ))
  else $error("write settles behind more than one tail");
  a_tail_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail_r & ~i_live) == '0)
  else $error("tail flag on a free tracker");
  a_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_new |-> !i_live[i_rd_slot]) and (i_wr_new |-> !i_live[i_wr_slot]))
  else $error("operation created in a live tracker");
  a_new_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_new |-> !is_write[i_rd_slot]) and (i_wr_new |-> is_write[i_wr_slot]))
  else $error("operation created in a tracker of the other kind");
  a_refused_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((tail_r | write_tail_r) & refused_r) == '0)
  else $error("write refused at split took a place in its line's order");
`endif

endmodule
