// Counter cache node fetches

module imc_mee_ctr_mshr
  import imc_mee_pkg::*;
  import imc_mee_ctr_pkg::*;
#(
  parameter  int unsigned MSHRS   = 16,
  localparam int unsigned MSHR_W  = $clog2(MSHRS),
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,

  // Allocation in the decision stage
  output logic [COUNT_W-1:0] o_free_count,
  output logic [MSHR_W-1:0] o_free_idx,
  input logic i_alloc,
  input node_id_t i_alloc_node,
  input logic [JOB_W-1:0] i_alloc_job,

  // Fetches on a walk's path, for the walk about to start
  input  page_t i_path_page,
  output logic  o_path_busy,

  // Node reads, held while the node's write-back is unanswered
  output node_id_t o_wb_cam_node,
  input logic i_wb_cam_hit,
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,

  // Fetched body for the parent counter of the walk's next node down
  output logic o_arrive,
  output logic [JOB_W-1:0] o_arrive_job,
  output level_t o_arrive_level,
  output node_body_t o_arrive_body,

  // Tag masks, requested once the node and its parent's counter are known
  output logic [JOBS-1:0][PATH_NODES-1:0] o_pc_pick,
  input node_ctr_t i_pc,
  input logic i_pc_valid,
  output logic o_aes_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_grant,
  input logic i_aes_rsp_valid,
  input aes_src_e i_aes_rsp_src,
  input req_tag_t i_aes_rsp_tag,
  input mac_t i_aes_rsp_mask,

  // Verdicts
  output logic [MSHRS-1:0] o_resolved,
  output logic [MSHRS-1:0] o_read_error,
  output logic [MSHRS-1:0] o_match,

  // Install reads the body and frees the MSHR; a failed walk releases its MSHRs
  input logic i_install,
  input logic [MSHR_W-1:0] i_install_idx,
  output node_body_t o_install_body,
  input logic [MSHRS-1:0] i_release,
  input logic [JOB_W-1:0] i_release_job,

  output logic o_busy
);

  logic [MSHRS-1:0] valid_r;
  logic [MSHRS-1:0] released_r;
  logic [MSHRS-1:0] sent_r;
  logic [MSHRS-1:0] done_r;
  logic [MSHRS-1:0] error_r;
  logic [MSHRS-1:0] mask_sent_r;
  logic [MSHRS-1:0] checked_r;
  logic [MSHRS-1:0] match_r;
  node_id_t [MSHRS-1:0] node_r;
  logic [MSHRS-1:0][JOB_W-1:0] job_r;
  mac_t [MSHRS-1:0] hash_r;
  logic [MSHR_W-1:0] read_next_r;
  logic [MSHR_W-1:0] mask_next_r;
  logic read_hold_r;
  logic [MSHR_W-1:0] read_hold_idx_r;
  logic mask_hold_r;
  logic [MSHR_W-1:0] mask_hold_idx_r;

  logic read_found;
  logic [MSHR_W-1:0] read_idx;
  logic mask_found;
  logic [MSHR_W-1:0] mask_idx;
  logic rsp_hit;
  logic [MSHR_W-1:0] rsp_idx;
  logic rsp_error;
  node_body_t rsp_body;
  mac_t rsp_hash;
  logic aes_hit;
  logic [MSHR_W-1:0] aes_idx;
  logic [MSHRS-1:0] drained;
  logic [MSHRS-1:0] mask_ready;
  logic [MSHRS-1:0] read_ready;
  logic [MSHRS-1:0] mask_pick;
  addr_t [MSHRS-1:0] addr_r;

  assign o_resolved = done_r & (error_r | checked_r);
  assign o_read_error = error_r;
  assign o_match = match_r;
  assign o_busy = |valid_r;

  assign mask_ready = valid_r & ~released_r & done_r & ~error_r & ~mask_sent_r;
  assign read_ready = valid_r & ~sent_r & ~released_r;

  // Lowest request, by a tree of pairs; the top bit tells whether there is one
  function automatic logic [MSHR_W:0] lowest(logic [MSHRS-1:0] request);
    logic [MSHRS-1:0] found;
    logic [MSHRS-1:0][MSHR_W-1:0] index;
    found = request;
    index = '0;
    for (int level = 0; level < MSHR_W; level++) begin
      for (int node = 0; node < (MSHRS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | MSHR_W'(1 << level);
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Lowest request as a one-hot vector, from a tree of prefix ORs
  function automatic logic [MSHRS-1:0] lowest_onehot(logic [MSHRS-1:0] request);
    logic [MSHRS-1:0] seen;
    seen = request;
    for (int span = 1; span < MSHRS; span = 2 * span) begin
      for (int idx = MSHRS - 1; idx >= span; idx--) seen[idx] = seen[idx] || seen[idx-span];
    end
    return request & ~{seen[MSHRS-2:0], 1'b0};
  endfunction

  // First request in turn from a start: the lowest one at or above the start, else the lowest
  function automatic logic [MSHR_W:0] in_turn(logic [MSHRS-1:0] request, logic [MSHR_W-1:0] start);
    logic [MSHRS-1:0] upper;
    logic [ MSHR_W:0] upper_pick;
    for (int idx = 0; idx < MSHRS; idx++) upper[idx] = request[idx] && MSHR_W'(idx) >= start;
    upper_pick = lowest(upper);
    return upper_pick[MSHR_W] ? upper_pick : lowest(request);
  endfunction

  // Free MSHRs, counted by a tree of adders
  always_comb begin
    o_free_count = COUNT_W'($countones(~valid_r));
    o_free_idx   = '0;
    for (int idx = MSHRS - 1; idx >= 0; idx--) begin
      if (!valid_r[idx]) o_free_idx = MSHR_W'(idx);
    end
  end

  // Fetches on the path of a page
  always_comb begin
    o_path_busy = 1'b0;
    for (int idx = 0; idx < MSHRS; idx++) begin
      if (valid_r[idx] && node_r[idx].level <= i_cfg.tree_levels && node_r[idx].index == path_index(
              i_path_page, node_r[idx].level
          )) begin
        o_path_busy = 1'b1;
      end
    end
  end

  // Next read in turn; a stalled request keeps its MSHR
  always_comb begin
    {read_found, read_idx} = in_turn(read_ready, read_next_r);
    if (read_hold_r) begin
      read_found = 1'b1;
      read_idx   = read_hold_idx_r;
    end
  end

  assign o_wb_cam_node = node_r[read_idx];
  assign o_dn_rd_valid = read_found && !i_wb_cam_hit;
  assign o_dn_rd.tag   = REQ_TAG_W'(read_idx);
  assign o_dn_rd.kind  = DN_NODE;
  assign o_dn_rd.addr  = addr_r[read_idx];

  // Next mask request in turn; a stalled request keeps its MSHR
  always_comb begin
    {mask_found, mask_idx} = in_turn(mask_ready, mask_next_r);
    if (mask_hold_r) begin
      mask_found = 1'b1;
      mask_idx   = mask_hold_idx_r;
    end
  end

  // One-hot copy of the mask pick, which selects the parent counter in the walks without a
  // decoder after the pick
  always_comb begin
    logic [MSHRS-1:0] upper;
    for (int idx = 0; idx < MSHRS; idx++) begin
      upper[idx] = mask_ready[idx] && MSHR_W'(idx) >= mask_next_r;
    end
    mask_pick = (|upper) ? lowest_onehot(upper) : lowest_onehot(mask_ready);
    if (mask_hold_r) mask_pick = MSHRS'(1) << mask_hold_idx_r;
  end

  always_comb begin
    o_pc_pick = '0;
    for (int idx = 0; idx < MSHRS; idx++) begin
      for (int job = 0; job < JOBS; job++) begin
        for (int level = 0; level < PATH_NODES; level++) begin
          if (mask_pick[idx] && job_r[idx] == JOB_W'(job)
              && node_r[idx].level == level_t'(level)) begin
            o_pc_pick[job][level] = 1'b1;
          end
        end
      end
    end
  end

  assign o_aes_valid = mask_found && i_pc_valid;

  always_comb begin
    o_aes_req = '0;
    o_aes_req.tag = REQ_TAG_W'(mask_idx);
    o_aes_req.kind = AES_NODE;
    o_aes_req.level = node_r[mask_idx].level;
    o_aes_req.where = LINE_ADDR_W'(node_r[mask_idx].index);
    o_aes_req.nonce = NONCE_W'(i_pc);
  end

  // Responses, registered on the way in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_hit <= 1'b0;
    end else begin
      rsp_hit <= i_dn_rsp_valid && i_dn_rsp.src == DN_SRC_CTR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dn_rsp_valid) begin
      rsp_idx   <= i_dn_rsp.tag[MSHR_W-1:0];
      rsp_error <= i_dn_rsp.error;
      rsp_body  <= i_dn_rsp.data[BODY_W-1:0];
      rsp_hash  <= i_dn_rsp.hash ^ i_dn_rsp.data[DATA_W-1:BODY_W];
    end
  end

  assign aes_hit = i_aes_rsp_valid && i_aes_rsp_src == AES_SRC_CTR
                   && !i_aes_rsp_tag[AES_TAG_WB_BIT];
  assign aes_idx = i_aes_rsp_tag[MSHR_W-1:0];

  assign o_arrive = rsp_hit && !released_r[rsp_idx] && !rsp_error;
  assign o_arrive_job = job_r[rsp_idx];
  assign o_arrive_level = node_r[rsp_idx].level;
  assign o_arrive_body = rsp_body;

  // A released MSHR waits for its read and its mask before it is reused, and for a
  // request that is still being offered
  always_comb begin
    drained = released_r & (~sent_r | done_r) & (~mask_sent_r | checked_r);
    if (read_found) drained[read_idx] = 1'b0;
    if (mask_hold_r) drained[mask_hold_idx_r] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      read_next_r <= '0;
      mask_next_r <= '0;
      read_hold_r <= 1'b0;
      mask_hold_r <= 1'b0;
    end else begin
      read_hold_r <= o_dn_rd_valid && !i_dn_rd_ready;
      mask_hold_r <= o_aes_valid && !i_aes_grant;
      // Hold a request until it is taken, skip one that cannot go yet
      if ((o_dn_rd_valid && i_dn_rd_ready) || (read_found && i_wb_cam_hit)) begin
        read_next_r <= read_idx + 1'b1;
      end
      if ((o_aes_valid && i_aes_grant) || (mask_found && !i_pc_valid)) begin
        mask_next_r <= mask_idx + 1'b1;
      end
      for (int idx = 0; idx < MSHRS; idx++) begin
        if ((i_install && i_install_idx == MSHR_W'(idx)) || (drained[idx] && valid_r[idx])) begin
          valid_r[idx] <= 1'b0;
        end
      end
      if (i_alloc) valid_r[o_free_idx] <= 1'b1;
    end
  end

  // Fetch progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
      sent_r <= '0;
      done_r <= '0;
      error_r <= '0;
      mask_sent_r <= '0;
      checked_r <= '0;
      match_r <= '0;
    end else begin
      released_r <= (released_r | i_release) & valid_r;
      if (o_dn_rd_valid && i_dn_rd_ready) sent_r[read_idx] <= 1'b1;
      if (rsp_hit) begin
        done_r[rsp_idx]  <= 1'b1;
        error_r[rsp_idx] <= rsp_error;
      end
      if (o_aes_valid && i_aes_grant) mask_sent_r[mask_idx] <= 1'b1;
      if (aes_hit) begin
        checked_r[aes_idx] <= 1'b1;
        match_r[aes_idx]   <= (hash_r[aes_idx] == i_aes_rsp_mask);
      end
      if (i_alloc) begin
        released_r[o_free_idx] <= 1'b0;
        sent_r[o_free_idx] <= 1'b0;
        done_r[o_free_idx] <= 1'b0;
        error_r[o_free_idx] <= 1'b0;
        mask_sent_r[o_free_idx] <= 1'b0;
        checked_r[o_free_idx] <= 1'b0;
        match_r[o_free_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_hold_idx_r <= read_idx;
    mask_hold_idx_r <= mask_idx;
    // Work out the address when the node is taken. The region registers change only while the
    // engine is idle, so it holds for as long as the MSHR does.
    if (i_alloc) begin
      node_r[o_free_idx] <= i_alloc_node;
      job_r[o_free_idx]  <= i_alloc_job;
      addr_r[o_free_idx] <= node_addr(i_cfg, i_alloc_node);
    end
    if (rsp_hit) hash_r[rsp_idx] <= rsp_hash;
  end

  // Fetched bodies
  imc_ram_1r1w #(
    .WIDTH(BODY_W),
    .DEPTH(MSHRS)
  ) u_body_ram (
    .i_clk(i_clk),
    .i_re(i_install),
    .i_raddr(i_install_idx),
    .o_rdata(o_install_body),
    .i_we(rsp_hit),
    .i_waddr(rsp_idx),
    .i_wdata(rsp_body)
  );

`ifndef SYNTHESIS
  logic [MSHRS-1:0] owned_by_release;

  always_comb begin
    for (int idx = 0; idx < MSHRS; idx++) owned_by_release[idx] = (job_r[idx] == i_release_job);
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_count != '0)
  else $error("MSHR allocated while none is free");
  a_rsp_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_hit |-> valid_r[rsp_idx] && sent_r[rsp_idx] && !done_r[rsp_idx])
  else $error("node read answered without a request");
  a_mask_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aes_hit |-> valid_r[aes_idx] && mask_sent_r[aes_idx] && !checked_r[aes_idx])
  else $error("node mask answered without a request");
  a_install_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_install |-> valid_r[i_install_idx] && o_resolved[i_install_idx]
                  && match_r[i_install_idx] && !error_r[i_install_idx])
  else $error("node installed before it verified");
  a_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_release & ~(valid_r & owned_by_release)) == '0)
  else $error("MSHR released by a walk that does not own it");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_rd_valid && !i_dn_rd_ready |=> o_dn_rd_valid)
  else $error("node read dropped while stalled");
  logic alloc_twin;

  always_comb begin
    alloc_twin = 1'b0;
    for (int idx = 0; idx < MSHRS; idx++) begin
      if (valid_r[idx] && node_r[idx] == i_alloc_node) alloc_twin = 1'b1;
    end
  end

  a_no_twin_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !alloc_twin)
  else $error("node fetched twice");

  // Addresses taken at allocation, against the configuration of every cycle
  logic [MSHRS-1:0] addr_stale;

  always_comb begin
    for (int idx = 0; idx < MSHRS; idx++) begin
      addr_stale[idx] = valid_r[idx] && addr_r[idx] != node_addr(i_cfg, node_r[idx]);
    end
  end

  a_addr_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_stale == '0)
  else $error("node address of an MSHR differs from its node under the configuration");
  a_mask_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_pick == (mask_found ? MSHRS'(1) << mask_idx : '0))
  else $error("one-hot mask pick differs from the pick");
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_valid && !i_aes_grant |=> o_aes_valid)
  else $error("node mask request dropped while stalled");
`endif

endmodule
