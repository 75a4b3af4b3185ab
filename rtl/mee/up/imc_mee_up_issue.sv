// Request pickers for the counter cache, tag cache, AES engine, DRAM reads and re-encryption

module imc_mee_up_issue
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS),
  localparam int unsigned TW_DEPTH = 16,
  localparam int unsigned TW_COUNT_W = $clog2(TW_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Tracker state
  input line_addr_t i_line[OPS],
  input rline_t i_rline[OPS],
  input logic [OPS-1:0] i_bypass,
  input logic [OPS-1:0] i_need_ctr,
  input logic [OPS-1:0] i_ctr_start,
  input logic [OPS-1:0] i_ctr_start_onehot,
  input logic [OPS-1:0] i_ctr_start_below,
  input logic i_ctr_start_ok,
  input logic [OPS-1:0] i_ctr_inc,
  input logic [OPS-1:0] i_need_tag,
  input logic [OPS-1:0] i_need_dnr,
  input logic [OPS-1:0] i_need_aes,
  input logic [OPS-1:0] i_need_rk,

  // Grants
  output logic [OPS-1:0] o_ctr_take,
  output logic o_tag_take,
  output logic [SLOT_W-1:0] o_tag_slot,
  output logic o_dnr_take,
  output logic [SLOT_W-1:0] o_dnr_slot,
  output logic o_aes_take,
  output logic [SLOT_W-1:0] o_aes_slot,
  output logic o_rk_take,
  output logic [SLOT_W-1:0] o_rk_slot,
  output logic o_tw_take,
  output logic [SLOT_W-1:0] o_tw_slot,
  output logic [TW_COUNT_W-1:0] o_tw_count,

  // Counter request accepted from the output register
  output logic o_ctr_acc,
  output logic [SLOT_W-1:0] o_ctr_acc_slot,

  // Requests offered and not taken this cycle, at the grant slots
  output logic o_dnr_wait,
  output logic o_rk_wait,

  // Counter answers, kept for the keystream request
  input logic i_ctr_rsp_valid,
  input logic [SLOT_W-1:0] i_ctr_rsp_slot,
  input ctr_status_e i_ctr_rsp_status,
  input line_ctr_t i_ctr_rsp_ctr,

  // Data tags to store
  input logic i_sig_valid,
  input logic [SLOT_W-1:0] i_sig_slot,
  input mac_t i_sig_mac,

  // Channels
  output logic o_ctr_req_valid,
  output ctr_req_t o_ctr_req,
  input logic i_ctr_req_ready,
  output logic o_tag_req_valid,
  output tag_req_t o_tag_req,
  input logic i_tag_req_ready,
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  output logic o_rekey_req_valid,
  output rekey_req_t o_rekey_req,
  input logic i_rekey_req_ready,
  output logic o_busy
);

  localparam int unsigned AES_DEPTH = 4;
  localparam int unsigned AES_COUNT_W = $clog2(AES_DEPTH + 1);
  localparam int unsigned CTR_W = MAJOR_W + MINOR_W;
  localparam int unsigned TW_W = SLOT_W + RLINE_W + MAC_W;

  // Tracker slot to operation identifier
  function automatic op_t slot_op(logic [SLOT_W-1:0] slot);
    slot_op.write = (slot >= SLOT_W'(READ_TRACKERS));
    slot_op.index = slot_op.write ? OP_IDX_W'(slot - SLOT_W'(READ_TRACKERS)) : OP_IDX_W'(slot);
  endfunction

  // Tracker state padded to a power of two for indexing by slot
  localparam int unsigned SLOTS = 1 << SLOT_W;
  line_addr_t line_pad[SLOTS];
  rline_t rline_pad[SLOTS];

  for (genvar i = 0; i < SLOTS; i++) begin : g_pad
    if (i < OPS) begin : g_used
      assign line_pad[i]  = i_line[i];
      assign rline_pad[i] = i_rline[i];
    end else begin : g_spare
      assign line_pad[i]  = '0;
      assign rline_pad[i] = '0;
    end
  end

  // Counter requests. A read that starts in its settle cycle learns late whether an older
  // operation of its line is live, so it is offered apart and that test is applied last.
  localparam int unsigned CTR_SEL_W = SLOT_W + $bits(ctr_req_t);

  logic ctr_valid;
  logic ctr_load;
  logic ctr_take;
  logic [OPS-1:0] ctr_grant;
  logic [CTR_SEL_W-1:0] ctr_candidate[OPS];
  logic [CTR_SEL_W-1:0] ctr_pick;
  logic [SLOT_W-1:0] ctr_slot;
  ctr_req_t ctr_new;

  for (genvar i = 0; i < OPS; i++) begin : g_ctr_candidate
    ctr_req_t candidate;

    assign candidate.op = slot_op(SLOT_W'(i));
    assign candidate.kind = i_ctr_inc[i] ? CTR_INC : CTR_LOOKUP;
    assign candidate.page = i_rline[i][RLINE_W-1:LINE_W];
    assign candidate.line = i_rline[i][LINE_W-1:0];
    assign ctr_candidate[i] = {SLOT_W'(i), candidate};
  end

  imc_mee_up_grant #(
    .WIDTH (OPS),
    .DATA_W(CTR_SEL_W)
  ) u_ctr_grant (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_req        (i_need_ctr),
    .i_data       (ctr_candidate),
    .i_late_valid (|i_ctr_start),
    .i_late_onehot(i_ctr_start_onehot),
    .i_late_below (i_ctr_start_below),
    .i_late_ok    (i_ctr_start_ok),
    .i_take       (ctr_take),
    .o_valid      (ctr_valid),
    .o_grant      (ctr_grant),
    .o_data       (ctr_pick)
  );

  assign {ctr_slot, ctr_new} = ctr_pick;

  // Register the counter request, off the path into the counter cache's set lookup
  logic ctr_out_valid_r;
  ctr_req_t ctr_out_r;
  logic [SLOT_W-1:0] ctr_out_slot_r;

  assign ctr_load   = !ctr_out_valid_r || i_ctr_req_ready;
  assign ctr_take   = ctr_valid && ctr_load;
  assign o_ctr_take = ctr_grant & {OPS{ctr_load}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctr_out_valid_r <= 1'b0;
    end else if (ctr_load) begin
      ctr_out_valid_r <= ctr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctr_take) begin
      ctr_out_r <= ctr_new;
      ctr_out_slot_r <= ctr_slot;
    end
  end

  assign o_ctr_req_valid = ctr_out_valid_r;
  assign o_ctr_req = ctr_out_r;
  assign o_ctr_acc = ctr_out_valid_r && i_ctr_req_ready;
  assign o_ctr_acc_slot = ctr_out_slot_r;

  // Tag writes wait in arrival order and go ahead of tag reads
  logic tw_empty;
  logic tw_full;
  logic [TW_W-1:0] tw_head;
  logic [SLOT_W-1:0] tw_head_slot;
  rline_t tw_head_rline;
  mac_t tw_head_mac;
  logic tag_valid;
  logic [SLOT_W-1:0] tag_slot;
  logic tag_read_take;
  logic send_write;
  logic tw_pop;

  imc_fifo #(
    .WIDTH(TW_W),
    .DEPTH(TW_DEPTH)
  ) u_tw_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_sig_valid),
    .i_data ({i_sig_slot, rline_pad[i_sig_slot], i_sig_mac}),
    .o_full (tw_full),
    .i_pop  (tw_pop),
    .o_data (tw_head),
    .o_empty(tw_empty),
    .o_count(o_tw_count)
  );

  assign {tw_head_slot, tw_head_rline, tw_head_mac} = tw_head;

  imc_mee_up_pick #(
    .WIDTH(OPS)
  ) u_tag_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_need_tag),
    .i_take (tag_read_take),
    .o_valid(tag_valid),
    .o_index(tag_slot)
  );

  // Register the tag request; a tag write counts as sent once the register is taken
  logic tag_out_valid_r;
  tag_req_t tag_out_r;
  logic tag_out_write_r;
  logic [SLOT_W-1:0] tag_out_slot_r;
  logic tag_load;

  assign tag_load = !tag_out_valid_r || i_tag_req_ready;
  assign send_write = !tw_empty;
  assign tw_pop = tag_load && send_write;
  assign tag_read_take = tag_load && !send_write && tag_valid;
  assign o_tag_take = tag_read_take;
  assign o_tag_slot = tag_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_out_valid_r <= 1'b0;
    end else if (tag_load) begin
      tag_out_valid_r <= send_write || tag_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tw_pop) begin
      tag_out_r.tag   <= req_tag_t'(slot_op(tw_head_slot));
      tag_out_r.kind  <= TAG_WRITE;
      tag_out_r.line  <= tw_head_rline;
      tag_out_r.mac   <= tw_head_mac;
      tag_out_write_r <= 1'b1;
      tag_out_slot_r  <= tw_head_slot;
    end else if (tag_read_take) begin
      tag_out_r.tag   <= req_tag_t'(slot_op(tag_slot));
      tag_out_r.kind  <= TAG_READ;
      tag_out_r.line  <= rline_pad[tag_slot];
      tag_out_r.mac   <= '0;
      tag_out_write_r <= 1'b0;
      tag_out_slot_r  <= tag_slot;
    end
  end

  assign o_tag_req_valid = tag_out_valid_r;
  assign o_tag_req = tag_out_r;
  assign o_tw_take = tag_out_valid_r && tag_out_write_r && i_tag_req_ready;
  assign o_tw_slot = tag_out_slot_r;

  // Downstream reads, picked one-hot because the request leaves without a register
  localparam int unsigned DNR_SEL_W = SLOT_W + $bits(dn_rd_req_t);

  logic dnr_valid;
  logic [SLOT_W-1:0] dnr_slot;
  logic [OPS-1:0] dnr_grant;
  logic [DNR_SEL_W-1:0] dnr_candidate[OPS];
  logic [DNR_SEL_W-1:0] dnr_pick;

  for (genvar i = 0; i < OPS; i++) begin : g_dnr_candidate
    dn_rd_req_t candidate;

    assign candidate.tag = req_tag_t'(slot_op(SLOT_W'(i)));
    assign candidate.kind = i_bypass[i] ? DN_PLAIN : DN_DATA;
    assign candidate.addr = {i_line[i], 6'b0};
    assign dnr_candidate[i] = {SLOT_W'(i), candidate};
  end

  imc_mee_up_grant #(
    .WIDTH (OPS),
    .DATA_W(DNR_SEL_W)
  ) u_dnr_grant (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_need_dnr),
    .i_data(dnr_candidate),
    .i_late_valid(1'b0),
    .i_late_onehot('0),
    .i_late_below('0),
    .i_late_ok(1'b0),
    .i_take(o_dnr_take),
    .o_valid(dnr_valid),
    .o_grant(dnr_grant),
    .o_data(dnr_pick)
  );

  assign {dnr_slot, o_dn_rd} = dnr_pick;
  assign o_dn_rd_valid = dnr_valid;
  assign o_dnr_take = dnr_valid && i_dn_rd_ready;
  assign o_dnr_slot = dnr_slot;
  assign o_dnr_wait = dnr_valid && !i_dn_rd_ready;

  // Keystream requests read their counter a cycle after the grant
  logic aes_valid;
  logic [SLOT_W-1:0] aes_slot;
  logic [CTR_W-1:0] ctr_rdata;
  logic aes_read_r;
  logic [SLOT_W-1:0] aes_read_slot_r;
  logic aes_fifo_empty;
  logic aes_fifo_full;
  logic [AES_COUNT_W-1:0] aes_fifo_count;
  aes_req_t aes_new;
  logic aes_room;

  imc_ram_1r1w #(
    .WIDTH(CTR_W),
    .DEPTH(OPS)
  ) u_ctr_ram (
    .i_clk(i_clk),
    .i_re(o_aes_take),
    .i_raddr(aes_slot),
    .o_rdata(ctr_rdata),
    .i_we(i_ctr_rsp_valid && (i_ctr_rsp_status == CTR_OK)),
    .i_waddr(i_ctr_rsp_slot),
    .i_wdata(i_ctr_rsp_ctr)
  );

  imc_mee_up_pick #(
    .WIDTH(OPS)
  ) u_aes_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_need_aes),
    .i_take (o_aes_take),
    .o_valid(aes_valid),
    .o_index(aes_slot)
  );

  assign aes_room   = (32'(aes_fifo_count) + 32'(aes_read_r)) < AES_DEPTH;
  assign o_aes_take = aes_valid && aes_room;
  assign o_aes_slot = aes_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aes_read_r <= 1'b0;
    else aes_read_r <= o_aes_take;
  end

  always_ff @(posedge i_clk) begin
    if (o_aes_take) begin
      aes_read_slot_r <= aes_slot;
    end
  end

  assign aes_new.tag   = req_tag_t'(slot_op(aes_read_slot_r));
  assign aes_new.kind  = AES_DATA;
  assign aes_new.level = '0;
  // The tracker keeps its line while its request is out, so the line is read after the grant
  assign aes_new.where = line_pad[aes_read_slot_r];
  assign aes_new.nonce = {2'b0, ctr_rdata};

  imc_fifo #(
    .WIDTH($bits(aes_req_t)),
    .DEPTH(AES_DEPTH)
  ) u_aes_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (aes_read_r),
    .i_data (aes_new),
    .o_full (aes_fifo_full),
    .i_pop  (o_aes_req_valid && i_aes_req_ready),
    .o_data (o_aes_req),
    .o_empty(aes_fifo_empty),
    .o_count(aes_fifo_count)
  );

  assign o_aes_req_valid = !aes_fifo_empty;

  // Re-encryption requests, picked one-hot because the request leaves without a register
  localparam int unsigned RK_SEL_W = SLOT_W + $bits(rekey_req_t);

  logic rk_valid;
  logic [SLOT_W-1:0] rk_slot;
  logic [OPS-1:0] rk_grant;
  logic [RK_SEL_W-1:0] rk_candidate[OPS];
  logic [RK_SEL_W-1:0] rk_pick;

  for (genvar i = 0; i < OPS; i++) begin : g_rk_candidate
    rekey_req_t candidate;

    assign candidate.op = slot_op(SLOT_W'(i));
    assign candidate.page = i_rline[i][RLINE_W-1:LINE_W];
    assign rk_candidate[i] = {SLOT_W'(i), candidate};
  end

  imc_mee_up_grant #(
    .WIDTH (OPS),
    .DATA_W(RK_SEL_W)
  ) u_rk_grant (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_need_rk),
    .i_data(rk_candidate),
    .i_late_valid(1'b0),
    .i_late_onehot('0),
    .i_late_below('0),
    .i_late_ok(1'b0),
    .i_take(o_rk_take),
    .o_valid(rk_valid),
    .o_grant(rk_grant),
    .o_data(rk_pick)
  );

  assign {rk_slot, o_rekey_req} = rk_pick;
  assign o_rekey_req_valid = rk_valid;
  assign o_rk_take = rk_valid && i_rekey_req_ready;
  assign o_rk_slot = rk_slot;
  assign o_rk_wait = rk_valid && !i_rekey_req_ready;

  // Only the counter grant goes to the trackers as a vector
  logic unused_grants;
  assign unused_grants = ^{dnr_grant, rk_grant};

  assign o_busy = !tw_empty || !aes_fifo_empty || aes_read_r || ctr_out_valid_r || tag_out_valid_r;

`ifndef SYNTHESIS
  a_start_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctr_start & ~i_ctr_start_onehot) == '0)
  else $error("settling read offered away from its decoded slot");
  a_tw_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sig_valid |-> !tw_full)
  else $error("tag write queue overflow");
  a_aes_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aes_read_r |-> !aes_fifo_full)
  else $error("keystream request queue overflow");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_aes_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(
      o_aes_req
  ))
  else $error("keystream request changed while stalled");
  // A stalled request leaves the channel only when its operation drops it, after a
  // lockdown or a failure
  a_dnr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_rd_valid && !i_dn_rd_ready |=> o_dn_rd_valid && $stable(
      o_dn_rd
  ))
  else $error("downstream read withdrawn while stalled");
  a_ctr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_ctr_req_valid && !i_ctr_req_ready |=> o_ctr_req_valid && $stable(
      o_ctr_req
  ))
  else $error("counter request withdrawn while stalled");
  a_tag_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tag_req_valid && !i_tag_req_ready |=> o_tag_req_valid && $stable(
      o_tag_req
  ))
  else $error("tag request withdrawn while stalled");
  a_rk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rekey_req_valid && !i_rekey_req_ready |=> o_rekey_req_valid && $stable(
      o_rekey_req
  ))
  else $error("re-encryption request withdrawn while stalled");
`endif

endmodule
