// Counter cache write-back queue

module imc_mee_ctr_wbq
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,
  input logic i_flush_start,

  // Slot taken in the decision stage, filled a cycle later
  output logic o_space,
  output logic [WB_W-1:0] o_alloc_slot,
  input logic i_alloc,
  input node_id_t i_alloc_node,
  input logic i_alloc_flush,
  input logic i_push,
  input logic [WB_W-1:0] i_push_slot,
  input node_body_t i_push_body,
  input node_ctr_t i_push_nonce,

  // Queued or unanswered copy of a node
  input node_id_t i_cam_node,
  output logic o_cam_hit,

  // Tag masks under each node's own nonce
  output logic o_aes_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_grant,
  input logic i_aes_rsp_valid,
  input aes_src_e i_aes_rsp_src,
  input req_tag_t i_aes_rsp_tag,
  input mac_t i_aes_rsp_mask,

  // Node writes and their responses
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,

  output err_rpt_t o_err_wr,
  output logic o_flush_busy,
  output logic o_flush_error,
  output logic o_empty
);

  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_DATA  = 3'd1,
    SLOT_MASK  = 3'd2,
    SLOT_AES   = 3'd3,
    SLOT_WRITE = 3'd4,
    SLOT_B     = 3'd5
  } slot_state_e;

  slot_state_e [WB_SLOTS-1:0] state_r;
  node_id_t [WB_SLOTS-1:0] node_r;
  logic [WB_SLOTS-1:0] flush_r;
  node_ctr_t [WB_SLOTS-1:0] nonce_r;
  mac_t [WB_SLOTS-1:0] mask_r;
  logic [WB_W-1:0] tail_r;
  logic [WB_W-1:0] aes_ptr_r;
  logic [WB_W-1:0] wr_ptr_r;
  logic read_r;
  logic [WB_W-1:0] read_slot_r;
  logic out_valid_r;
  logic [WB_W-1:0] out_slot_r;
  node_body_t body_rdata;
  node_body_t out_body_r;
  logic start_read;
  logic mask_hit;
  logic [WB_W-1:0] mask_slot;
  logic b_hit;
  logic [WB_W-1:0] b_slot;
  logic addr_due_r;
  logic [WB_W-1:0] addr_slot_r;
  addr_t [WB_SLOTS-1:0] addr_r;

  assign o_space = (state_r[tail_r] == SLOT_FREE);
  assign o_alloc_slot = tail_r;

  // Bodies
  imc_ram_1r1w #(
    .WIDTH(BODY_W),
    .DEPTH(WB_SLOTS)
  ) u_body_ram (
    .i_clk(i_clk),
    .i_re(start_read),
    .i_raddr(wr_ptr_r),
    .o_rdata(body_rdata),
    .i_we(i_push),
    .i_waddr(i_push_slot),
    .i_wdata(i_push_body)
  );

  // Match a node against every held slot
  always_comb begin
    o_cam_hit = 1'b0;
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      if (state_r[slot] != SLOT_FREE && node_r[slot] == i_cam_node) o_cam_hit = 1'b1;
    end
  end

  // Mask requests in queue order
  always_comb begin
    o_aes_valid = (state_r[aes_ptr_r] == SLOT_MASK);
    o_aes_req = '0;
    o_aes_req.tag = REQ_TAG_W'({1'b1, {(AES_TAG_WB_BIT - WB_W) {1'b0}}, aes_ptr_r});
    o_aes_req.kind = AES_NODE;
    o_aes_req.level = node_r[aes_ptr_r].level;
    o_aes_req.where = LINE_ADDR_W'(node_r[aes_ptr_r].index);
    o_aes_req.nonce = NONCE_W'(nonce_r[aes_ptr_r]);
  end

  assign mask_hit = i_aes_rsp_valid && i_aes_rsp_src == AES_SRC_CTR
                    && i_aes_rsp_tag[AES_TAG_WB_BIT];
  assign mask_slot = i_aes_rsp_tag[WB_W-1:0];
  assign b_hit = i_dn_b_valid && i_dn_b.src == DN_SRC_CTR;
  assign b_slot = i_dn_b.tag[WB_W-1:0];

  // Writes in queue order, the body read a cycle ahead
  assign start_read = !out_valid_r && !read_r && state_r[wr_ptr_r] == SLOT_WRITE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: SLOT_FREE};
      tail_r <= '0;
      aes_ptr_r <= '0;
      wr_ptr_r <= '0;
      read_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (i_alloc) begin
        state_r[tail_r] <= SLOT_DATA;
        tail_r <= tail_r + 1'b1;
      end
      if (i_push) state_r[i_push_slot] <= SLOT_MASK;
      if (o_aes_valid && i_aes_grant) begin
        state_r[aes_ptr_r] <= SLOT_AES;
        aes_ptr_r <= aes_ptr_r + 1'b1;
      end
      if (mask_hit) state_r[mask_slot] <= SLOT_WRITE;
      read_r <= start_read;
      if (start_read) begin
        state_r[wr_ptr_r] <= SLOT_B;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_r) out_valid_r <= 1'b1;
      else if (o_dn_wr_valid && i_dn_wr_ready) out_valid_r <= 1'b0;
      if (b_hit) state_r[b_slot] <= SLOT_FREE;
    end
  end

  // Work out a node's address in the cycle after it is queued, long before its write goes. The
  // region registers change only while the engine is idle, so it holds while the node is queued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_due_r <= 1'b0;
    end else begin
      addr_due_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) addr_slot_r <= tail_r;
  end

  // Slot contents. A FLUSH also waits for every write-back queued when it starts.
  always_ff @(posedge i_clk) begin
    if (i_flush_start) begin
      for (int slot = 0; slot < WB_SLOTS; slot++) begin
        if (state_r[slot] != SLOT_FREE) flush_r[slot] <= 1'b1;
      end
    end
    if (i_alloc) begin
      node_r[tail_r]  <= i_alloc_node;
      flush_r[tail_r] <= i_alloc_flush || i_flush_start;
    end
    if (addr_due_r) addr_r[addr_slot_r] <= node_addr(i_cfg, node_r[addr_slot_r]);
    if (i_push) nonce_r[i_push_slot] <= i_push_nonce;
    if (mask_hit) mask_r[mask_slot] <= i_aes_rsp_mask;
    if (start_read) read_slot_r <= wr_ptr_r;
    if (read_r) begin
      out_slot_r <= read_slot_r;
      out_body_r <= body_rdata;
    end
  end

  // Write request
  assign o_dn_wr_valid = out_valid_r;
  assign o_dn_wr.tag   = REQ_TAG_W'(out_slot_r);
  assign o_dn_wr.kind  = DN_NODE;
  assign o_dn_wr.data  = DATA_W'(out_body_r);
  assign o_dn_wr.addr  = addr_r[out_slot_r];
  assign o_dn_wr.strb  = '1;
  assign o_dn_wr.mask  = mask_r[out_slot_r];

  // Write-back errors. A write-back held back by lockdown fails a FLUSH but is not reported.
  always_comb begin
    o_err_wr = '0;
    o_err_wr.valid = b_hit && i_dn_b.error;
    o_err_wr.kind = ERR_WRITE;
    o_err_wr.addr = addr_r[b_slot];
  end

  assign o_flush_error = b_hit && (i_dn_b.error || i_dn_b.unsent) && flush_r[b_slot];

  always_comb begin
    o_flush_busy = 1'b0;
    o_empty = 1'b1;
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      if (state_r[slot] != SLOT_FREE) begin
        o_empty = 1'b0;
        if (flush_r[slot]) o_flush_busy = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_alloc_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_space)
  else $error("write-back slot taken while busy");
  a_push_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> state_r[i_push_slot] == SLOT_DATA)
  else $error("write-back body without its slot");
  a_mask_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_hit |-> state_r[mask_slot] == SLOT_AES)
  else $error("write-back mask without a request");
  a_b_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_hit |-> state_r[b_slot] == SLOT_B && !(out_valid_r && out_slot_r == b_slot))
  else $error("write-back response without its write");
  logic [WB_SLOTS-1:0] addr_stale;

  always_comb begin
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      addr_stale[slot] = state_r[slot] != SLOT_FREE && !(addr_due_r && addr_slot_r == WB_W'(slot))
                         && addr_r[slot] != node_addr(i_cfg, node_r[slot]);
    end
  end

  a_addr_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_stale == '0)
  else $error("address of a queued write-back differs from its node under the configuration");
  a_addr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    addr_due_r |-> !(o_dn_wr_valid && out_slot_r == addr_slot_r)
                   && !(b_hit && b_slot == addr_slot_r))
  else $error("write-back address used before it was worked out");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_wr_valid && !i_dn_wr_ready |=> o_dn_wr_valid && $stable(
      o_dn_wr
  ))
  else $error("write-back request dropped while stalled");
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_valid && !i_aes_grant |=> o_aes_valid)
  else $error("write-back mask request dropped while stalled");
`endif

endmodule
