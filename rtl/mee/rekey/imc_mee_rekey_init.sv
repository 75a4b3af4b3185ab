// Tree initialisation writer

module imc_mee_rekey_init
  import imc_mee_pkg::*;
#(
  parameter int unsigned MASK_DEPTH = 32,
  parameter int unsigned WRITE_TAGS = 256
) (
  input logic i_clk,
  input logic i_rst_n,
  // INIT reads only the tree geometry, and of an AES answer only the node mask
  // verilator lint_off UNUSEDSIGNAL
  input mee_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  input  logic i_start,
  output logic o_busy,
  output logic o_done,
  output logic o_error,
  output logic o_clear,

  // Node tag masks from the AES engine
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  // verilator lint_off UNUSEDSIGNAL
  input aes_rsp_t i_aes_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // Node writes and their responses
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,

  output err_rpt_t o_err_wr
);

  localparam int unsigned RESERVE_W = $clog2(MASK_DEPTH + 1);
  localparam int unsigned TAG_W = $clog2(WRITE_TAGS);
  localparam int unsigned MASK_COUNT_W = $clog2(MASK_DEPTH + 1);

  // Walk state
  logic busy_r;
  logic clear_r;
  logic done_r;
  logic error_r;
  logic failed_r;
  logic issue_left_r;
  level_t issue_level_r;
  logic [PAGES_W-1:0] issue_index_r;
  logic write_left_r;
  level_t write_level_r;
  logic [PAGES_W-1:0] write_index_r;
  line_addr_t write_line_r;
  logic [RESERVE_W-1:0] reserved_r;
  logic [TAG_W-1:0] write_tag_r;
  logic [WRITE_TAGS-1:0] tag_busy_r;

  // Handshakes and responses
  logic aes_take;
  logic mask_arrive;
  logic write_take;
  logic b_arrive;
  logic mask_empty;
  logic mask_full;
  logic [MASK_COUNT_W-1:0] mask_count;
  mac_t mask_head;
  logic issue_last_in_level;
  logic write_last_in_level;
  logic finish;
  line_addr_t next_level_base;

  // Reported write errors
  logic err_pending_r;
  line_addr_t err_line;

  assign aes_take = o_aes_req_valid && i_aes_req_ready;
  assign mask_arrive = i_aes_rsp_valid && i_aes_rsp.src == AES_SRC_REKEY;
  assign write_take = o_dn_wr_valid && i_dn_wr_ready;
  assign b_arrive = i_dn_b_valid && i_dn_b.src == DN_SRC_REKEY;

  // Node tag mask requests, one per node, with room kept for every answer
  assign o_aes_req_valid = busy_r && issue_left_r && reserved_r < RESERVE_W'(MASK_DEPTH);

  always_comb begin
    o_aes_req = '0;
    o_aes_req.tag = '0;
    o_aes_req.kind = AES_NODE;
    o_aes_req.level = issue_level_r;
    o_aes_req.where = LINE_ADDR_W'(issue_index_r);
    o_aes_req.nonce = '0;
  end

  // Masks wait here for their write
  imc_fifo #(
    .WIDTH(MAC_W),
    .DEPTH(MASK_DEPTH)
  ) u_masks (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (mask_arrive),
    .i_data (i_aes_rsp.mask),
    .o_full (mask_full),
    .i_pop  (write_take),
    .o_data (mask_head),
    .o_empty(mask_empty),
    .o_count(mask_count)
  );

  // Node writes: zero body, so the written tag is the mask itself
  assign o_dn_wr_valid = busy_r && !mask_empty && !tag_busy_r[write_tag_r];

  always_comb begin
    o_dn_wr = '0;
    o_dn_wr.tag = REQ_TAG_W'(write_tag_r);
    o_dn_wr.kind = DN_NODE;
    o_dn_wr.addr = {write_line_r, 6'd0};
    o_dn_wr.data = '0;
    o_dn_wr.strb = '1;
    o_dn_wr.mask = mask_head;
  end

  // Levels end at their node count, and the walk ends after level T
  assign issue_last_in_level = (issue_index_r + 1'b1) == i_cfg.level_nodes[issue_level_r];
  assign write_last_in_level = (write_index_r + 1'b1) == i_cfg.level_nodes[write_level_r];

  // First line of the level above the write cursor
  always_comb begin
    next_level_base = '0;
    for (int level = 1; level <= MAX_LEVELS; level++) begin
      if (int'(write_level_r) + 1 == level) next_level_base = i_cfg.level_base[level];
    end
  end

  // Issue and write cursors walk the same node order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_left_r  <= 1'b0;
      issue_level_r <= '0;
      issue_index_r <= '0;
      write_left_r  <= 1'b0;
      write_level_r <= '0;
      write_index_r <= '0;
      write_line_r  <= '0;
    end else if (i_start) begin
      issue_left_r  <= i_cfg.level_nodes[0] != '0;
      issue_level_r <= '0;
      issue_index_r <= '0;
      write_left_r  <= i_cfg.level_nodes[0] != '0;
      write_level_r <= '0;
      write_index_r <= '0;
      write_line_r  <= i_cfg.ctr_base;
    end else begin
      if (aes_take) begin
        if (!issue_last_in_level) begin
          issue_index_r <= issue_index_r + 1'b1;
        end else if (issue_level_r == i_cfg.tree_levels) begin
          issue_left_r <= 1'b0;
        end else begin
          issue_level_r <= issue_level_r + 1'b1;
          issue_index_r <= '0;
        end
      end
      if (write_take) begin
        if (!write_last_in_level) begin
          write_index_r <= write_index_r + 1'b1;
          write_line_r  <= write_line_r + 1'b1;
        end else if (write_level_r == i_cfg.tree_levels) begin
          write_left_r <= 1'b0;
        end else begin
          write_level_r <= write_level_r + 1'b1;
          write_index_r <= '0;
          write_line_r  <= next_level_base;
        end
      end
    end
  end

  // Masks requested and not yet written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else if (aes_take && !write_take) begin
      reserved_r <= reserved_r + 1'b1;
    end else if (write_take && !aes_take) begin
      reserved_r <= reserved_r - 1'b1;
    end
  end

  // Write tags in order, each held until its B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_tag_r <= '0;
      tag_busy_r  <= '0;
    end else begin
      if (write_take) write_tag_r <= write_tag_r + 1'b1;
      for (int tag = 0; tag < WRITE_TAGS; tag++) begin
        if (write_take && write_tag_r == TAG_W'(tag)) begin
          tag_busy_r[tag] <= 1'b1;
        end else if (b_arrive && i_dn_b.tag == REQ_TAG_W'(tag)) begin
          tag_busy_r[tag] <= 1'b0;
        end
      end
    end
  end

  // Addresses of the writes in flight, by tag, for the error report. A write held back by
  // lockdown fails INIT but is not reported.
  imc_ram_1r1w #(
    .WIDTH(LINE_ADDR_W),
    .DEPTH(WRITE_TAGS)
  ) u_lines (
    .i_clk(i_clk),
    .i_re(b_arrive && i_dn_b.error),
    .i_raddr(TAG_W'(i_dn_b.tag)),
    .o_rdata(err_line),
    .i_we(write_take),
    .i_waddr(write_tag_r),
    .i_wdata(write_line_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_pending_r <= 1'b0;
    end else begin
      err_pending_r <= b_arrive && i_dn_b.error;
    end
  end

  always_comb begin
    o_err_wr.valid = err_pending_r;
    o_err_wr.kind  = ERR_WRITE;
    o_err_wr.addr  = {err_line, 6'd0};
  end

  // Done once every node is written and every B has returned, and the last report is out
  assign finish = busy_r && !issue_left_r && !write_left_r && reserved_r == '0
                  && tag_busy_r == '0 && !err_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      clear_r  <= 1'b0;
      done_r   <= 1'b0;
      error_r  <= 1'b0;
      failed_r <= 1'b0;
    end else begin
      clear_r <= i_start;
      done_r  <= finish;
      error_r <= finish && failed_r;
      if (i_start) begin
        busy_r   <= 1'b1;
        failed_r <= 1'b0;
      end else if (finish) begin
        busy_r <= 1'b0;
      end
      if (b_arrive && (i_dn_b.error || i_dn_b.unsent)) failed_r <= 1'b1;
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_error = error_r;
  assign o_clear = clear_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !busy_r)
    else $error("INIT started while busy");
  a_mask_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_arrive |-> !mask_full)
    else $error("node mask arrived with no room");
  a_mask_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_arrive |-> busy_r && reserved_r > RESERVE_W'(mask_count))
    else $error("node mask arrived that was not requested");
  a_reserved_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= RESERVE_W'(MASK_DEPTH))
    else $error("more masks requested than room");
  a_b_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_arrive |-> tag_busy_r[TAG_W'(i_dn_b.tag)])
    else $error("B for write tag %0d that is not in flight", i_dn_b.tag);
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_aes_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(o_aes_req))
    else $error("AES request changed while stalled");
  a_wr_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_wr_valid && !i_dn_wr_ready |=> o_dn_wr_valid && $stable(o_dn_wr))
    else $error("node write changed while stalled");
  a_write_after_issue: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_take |-> write_left_r)
    else $error("node written past the end of the walk");
`endif
  // verilog_format: on

endmodule
