// Upstream AXI4 slave and line trackers of the encryption engine

module imc_mee_up_axi
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS  = 96,
  parameter int unsigned WRITE_TRACKERS = 96
) (
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,

  input logic [ID_W-1:0] i_up_awid,
  input logic [ADDR_W-1:0] i_up_awaddr,
  input logic [7:0] i_up_awlen,
  input logic [2:0] i_up_awsize,
  input logic [1:0] i_up_awburst,
  input logic i_up_awvalid,
  output logic o_up_awready,
  input logic [DATA_W-1:0] i_up_wdata,
  input logic [STRB_W-1:0] i_up_wstrb,
  input logic i_up_wlast,
  input logic i_up_wvalid,
  output logic o_up_wready,
  output logic [ID_W-1:0] o_up_bid,
  output logic [1:0] o_up_bresp,
  output logic o_up_bvalid,
  input logic i_up_bready,
  input logic [ID_W-1:0] i_up_arid,
  input logic [ADDR_W-1:0] i_up_araddr,
  input logic [7:0] i_up_arlen,
  input logic [2:0] i_up_arsize,
  input logic [1:0] i_up_arburst,
  input logic i_up_arvalid,
  output logic o_up_arready,
  output logic [ID_W-1:0] o_up_rid,
  output logic [DATA_W-1:0] o_up_rdata,
  output logic [1:0] o_up_rresp,
  output logic o_up_rlast,
  output logic o_up_rvalid,
  input logic i_up_rready,

  output logic o_ctr_req_valid,
  output ctr_req_t o_ctr_req,
  input logic i_ctr_req_ready,
  input logic i_ctr_rsp_valid,
  input ctr_rsp_t i_ctr_rsp,
  output logic o_tag_req_valid,
  output tag_req_t o_tag_req,
  input logic i_tag_req_ready,
  input logic i_tag_rsp_valid,
  input tag_rsp_t i_tag_rsp,
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  input aes_rsp_t i_aes_rsp,
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_early_valid,
  input dn_early_t i_dn_early,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_sig_valid,
  input dn_sig_t i_dn_sig,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,
  output logic o_rekey_req_valid,
  output rekey_req_t o_rekey_req,
  input logic i_rekey_req_ready,
  input rekey_lock_t [REKEY_SLOTS-1:0] i_rekey_lock,
  output logic [REKEY_SLOTS-1:0] o_rekey_drained,
  input logic i_rekey_done_valid,
  input rekey_done_t i_rekey_done,
  output err_rpt_t o_err_rd,
  output err_rpt_t o_err_wr,
  output logic o_evt_read,
  output logic o_evt_write,
  output logic o_evt_bypass,
  output logic o_idle
);

  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS;
  localparam int unsigned SLOT_W = $clog2(OPS);
  localparam int unsigned RD_W = $clog2(READ_TRACKERS);
  localparam int unsigned WR_W = $clog2(WRITE_TRACKERS);
  localparam int unsigned TW_COUNT_W = 5;

  // Operation identifier to tracker slot
  function automatic logic [SLOT_W-1:0] op_slot(op_t op);
    op_slot = op.write ? (SLOT_W'(op.index) + SLOT_W'(READ_TRACKERS)) : SLOT_W'(op.index);
  endfunction

  logic lockdown;
  assign lockdown = i_cfg.lockdown;

  // Tracker state
  logic [OPS-1:0] live;
  logic [OPS-1:0] free;
  logic [OPS-1:0] bypass;
  logic [OPS-1:0] slverr;
  logic [OPS-1:0] decerr;
  rline_t rline[OPS];
  line_addr_t line[OPS];
  logic [SLOT_W-1:0] src[OPS];
  logic [OPS-1:0] need_ctr;
  logic [OPS-1:0] ctr_start;
  logic [OPS-1:0] ctr_inc;
  logic [OPS-1:0] need_tag;
  logic [OPS-1:0] need_dnr;
  logic [OPS-1:0] need_aes;
  logic [OPS-1:0] need_move;
  logic [1:0] move_kind[OPS];
  logic [OPS-1:0] move_rdata;
  logic [1:0] early_mode[OPS];
  logic [WRITE_TRACKERS-1:0] need_dnw;
  logic [OPS-1:0] need_rk;
  logic [OPS-1:0] done;
  logic [OPS-1:0] encrypting;
  logic [(1 << SLOT_W)-1:0] encrypting_pad;
  logic [WRITE_TRACKERS-1:0] retire;
  logic [6:0] bpos[WRITE_TRACKERS];
  logic [6:0] b_pos;
  logic [OPS-1:0] fail;
  logic [OPS-1:0] zero;
  logic [OPS-1:0] busy;
  logic [OPS-1:0] work;
  logic [OPS-1:0] ctr_passed;
  logic [OPS-1:0] wr_error;

  // Burst splitters
  logic ar_op_valid;
  logic [ID_W-1:0] ar_op_id;
  line_addr_t ar_op_line;
  logic [7:0] ar_op_beats;
  logic ar_op_last;
  logic ar_op_ready;
  logic ar_busy;
  logic aw_op_valid;
  logic [ID_W-1:0] aw_op_id;
  line_addr_t aw_op_line;
  logic [7:0] aw_op_beats;
  logic aw_op_last;
  logic aw_op_ready;
  logic aw_busy;

  // An AW that may span lines: the AR beside it waits a cycle. The test is kept simple,
  // single beats and FIXED bursts, since the exact one runs through the burst arithmetic.
  logic aw_multi;

  assign aw_multi = (i_up_awlen != '0) && (i_up_awburst != 2'b00);

  imc_mee_up_burst u_ar_burst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_id(i_up_arid),
    .i_addr(i_up_araddr),
    .i_len(i_up_arlen),
    .i_size(i_up_arsize),
    .i_burst(i_up_arburst),
    .i_valid(i_up_arvalid),
    .o_ready(o_up_arready),
    .i_take_ok(!(i_up_awvalid && o_up_awready && aw_multi)),
    .o_op_valid(ar_op_valid),
    .o_op_id(ar_op_id),
    .o_op_line(ar_op_line),
    .o_op_beats(ar_op_beats),
    .o_op_last(ar_op_last),
    .i_op_ready(ar_op_ready),
    .o_busy(ar_busy)
  );

  imc_mee_up_burst u_aw_burst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_id(i_up_awid),
    .i_addr(i_up_awaddr),
    .i_len(i_up_awlen),
    .i_size(i_up_awsize),
    .i_burst(i_up_awburst),
    .i_valid(i_up_awvalid),
    .o_ready(o_up_awready),
    .i_take_ok(!ar_busy),
    .o_op_valid(aw_op_valid),
    .o_op_id(aw_op_id),
    .o_op_line(aw_op_line),
    .o_op_beats(aw_op_beats),
    .o_op_last(aw_op_last),
    .i_op_ready(aw_op_ready),
    .o_busy(aw_busy)
  );

  // Region of each new line
  logic [1:0] rd_class;
  logic [1:0] wr_class;
  rline_t rd_rline;
  rline_t wr_rline;

  imc_mee_up_region u_region (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_rd_line(ar_op_line),
    .o_rd_class(rd_class),
    .o_rd_rline(rd_rline),
    .i_wr_line(aw_op_line),
    .o_wr_class(wr_class),
    .o_wr_rline(wr_rline)
  );

  // Create line operations; a line that gets an error takes a tracker only to keep its
  // answer in order. Lines of one burst are created over several cycles, so a burst on the
  // other channel waits until they are all created: neither channel accepts a burst while
  // the other splits one, and an AR is not taken beside an AW of several lines, since the
  // AW counts first.
  logic r_full;
  logic b_full;
  logic wop_full;
  logic [SLOT_W-1:0] rd_slot;
  logic [SLOT_W-1:0] wr_slot;
  logic rd_slot_any;
  logic wr_slot_any;
  logic rd_new;
  logic wr_new;
  logic rd_take;
  logic wr_take;

  logic [RD_W-1:0] rd_free_index;
  logic [WR_W-1:0] wr_free_index;

  imc_mee_up_first #(
    .WIDTH(READ_TRACKERS)
  ) u_rd_free (
    .i_bits (~live[READ_TRACKERS-1:0]),
    .o_any  (rd_slot_any),
    .o_index(rd_free_index)
  );

  imc_mee_up_first #(
    .WIDTH(WRITE_TRACKERS)
  ) u_wr_free (
    .i_bits (~live[OPS-1:READ_TRACKERS]),
    .o_any  (wr_slot_any),
    .o_index(wr_free_index)
  );

  assign rd_slot = SLOT_W'(rd_free_index);
  assign wr_slot = SLOT_W'(wr_free_index) + SLOT_W'(READ_TRACKERS);
  assign ar_op_ready = rd_slot_any && !r_full && !aw_busy;
  assign aw_op_ready = wr_slot_any && !b_full && !wop_full;
  assign rd_take = ar_op_valid && (ar_busy ? ar_op_ready : o_up_arready);
  assign wr_take = aw_op_valid && (aw_busy ? aw_op_ready : o_up_awready);
  assign rd_new = rd_take;
  assign wr_new = wr_take;

  // Keep the region class for the settle cycle, off the path that creates the operation
  logic [1:0] rd_class_r;
  logic [1:0] wr_class_r;

  always_ff @(posedge i_clk) begin
    rd_class_r <= rd_class;
    wr_class_r <= wr_class;
  end

  // Same-line compare
  logic rd_settle;
  logic [SLOT_W-1:0] rd_settle_slot;
  logic rd_pred_valid;
  logic [SLOT_W-1:0] rd_pred;
  logic rd_src_valid;
  logic [SLOT_W-1:0] rd_src;
  logic wr_settle;
  logic [SLOT_W-1:0] wr_settle_slot;
  logic wr_pred_valid;
  logic [SLOT_W-1:0] wr_pred;
  logic wr_src_valid;
  logic [SLOT_W-1:0] wr_src;

  imc_mee_up_hazard #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_hazard (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_new(rd_new),
    .i_rd_slot(rd_slot),
    .i_rd_line(ar_op_line),
    .i_wr_new(wr_new),
    .i_wr_slot(wr_slot),
    .i_wr_line(aw_op_line),
    .i_live(live),
    .i_free(free),
    .i_wr_settle_class(wr_class_r),
    .o_line(line),
    .o_rd_settle(rd_settle),
    .o_rd_slot(rd_settle_slot),
    .o_rd_pred_valid(rd_pred_valid),
    .o_rd_pred(rd_pred),
    .o_rd_src_valid(rd_src_valid),
    .o_rd_src(rd_src),
    .o_wr_settle(wr_settle),
    .o_wr_slot(wr_settle_slot),
    .o_wr_pred_valid(wr_pred_valid),
    .o_wr_pred(wr_pred),
    .o_wr_src_valid(wr_src_valid),
    .o_wr_src(wr_src)
  );

  // Answers routed to their trackers
  logic [OPS-1:0] ctr_take;
  logic tag_take;
  logic [SLOT_W-1:0] tag_slot;
  logic dnr_take;
  logic [SLOT_W-1:0] dnr_slot;
  logic aes_take;
  logic [SLOT_W-1:0] aes_slot;
  logic move_take;
  logic [SLOT_W-1:0] move_slot;
  logic dnw_take;
  logic [SLOT_W-1:0] dnw_slot;
  logic rk_take;
  logic [SLOT_W-1:0] rk_slot;
  logic tw_take;
  logic [SLOT_W-1:0] tw_slot;
  logic ctr_acc;
  logic [SLOT_W-1:0] ctr_acc_slot;
  logic dnr_wait;
  logic rk_wait;
  logic [TW_COUNT_W-1:0] tw_count;
  logic event_valid;
  logic [SLOT_W-1:0] event_slot;
  logic [2:0] event_kind;
  logic event_move;
  logic dnw_acc;
  logic [SLOT_W-1:0] dnw_acc_slot;
  logic dnw_drop;
  logic wdata_valid;
  logic [SLOT_W-1:0] wdata_slot;
  logic wdata_full;
  logic rd_answer;
  logic [SLOT_W-1:0] rd_answer_slot;
  logic wr_answer;
  logic [SLOT_W-1:0] wr_answer_slot;
  logic aes_rsp_valid;
  logic early_valid;
  logic rsp_valid;
  logic sig_valid;
  logic b_valid;

  assign aes_rsp_valid = i_aes_rsp_valid && (i_aes_rsp.src == AES_SRC_UP);
  assign early_valid = i_dn_early_valid && (i_dn_early.src == DN_SRC_UP);
  assign rsp_valid = i_dn_rsp_valid && (i_dn_rsp.src == DN_SRC_UP);
  assign sig_valid = i_dn_sig_valid && (i_dn_sig.src == DN_SRC_UP);
  assign b_valid = i_dn_b_valid && (i_dn_b.src == DN_SRC_UP);

  imc_mee_up_track #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_track (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lockdown(lockdown),
    .i_rd_new(rd_new),
    .i_rd_slot(rd_slot),
    .i_rd_rline(rd_rline),
    .i_wr_new(wr_new),
    .i_wr_slot(wr_slot),
    .i_wr_rline(wr_rline),
    .i_wr_bpos(b_pos),
    .i_rd_settle(rd_settle),
    .i_rd_settle_slot(rd_settle_slot),
    .i_rd_settle_class(rd_class_r),
    .i_rd_pred_valid(rd_pred_valid),
    .i_rd_pred(rd_pred),
    .i_rd_src_valid(rd_src_valid),
    .i_rd_src(rd_src),
    .i_wr_settle(wr_settle),
    .i_wr_settle_slot(wr_settle_slot),
    .i_wr_settle_class(wr_class_r),
    .i_wr_pred_valid(wr_pred_valid),
    .i_wr_pred(wr_pred),
    .i_wr_src_valid(wr_src_valid),
    .i_wr_src(wr_src),
    .i_wdata_valid(wdata_valid),
    .i_wdata_slot(wdata_slot),
    .i_wdata_full(wdata_full),
    .i_ctr_take(ctr_take),
    .i_tag_take(tag_take),
    .i_tag_slot(tag_slot),
    .i_dnr_take(dnr_take),
    .i_dnr_slot(dnr_slot),
    .i_aes_take(aes_take),
    .i_aes_slot(aes_slot),
    .i_move_take(move_take),
    .i_move_slot(move_slot),
    .i_dnw_take(dnw_take),
    .i_dnw_slot(dnw_slot),
    .i_rk_take(rk_take),
    .i_rk_slot(rk_slot),
    .i_ctr_acc(ctr_acc),
    .i_ctr_acc_slot(ctr_acc_slot),
    .i_dnr_wait(dnr_wait),
    .i_rk_wait(rk_wait),
    .i_ctr_rsp_valid(i_ctr_rsp_valid),
    .i_ctr_rsp_slot(op_slot(i_ctr_rsp.op)),
    .i_ctr_rsp_status(i_ctr_rsp.status),
    .i_ctr_rsp_zero(i_ctr_rsp.ctr == '0),
    .i_tag_rsp_valid(i_tag_rsp_valid),
    .i_tag_rsp_slot(op_slot(op_t'(i_tag_rsp.tag))),
    .i_tag_rsp_fail(i_tag_rsp.status != TAG_OK),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp_slot(op_slot(op_t'(i_aes_rsp.tag))),
    .i_event_valid(event_valid),
    .i_event_slot(event_slot),
    .i_event(event_kind),
    .i_event_move(event_move),
    .i_dnw_acc(dnw_acc),
    .i_dnw_acc_slot(dnw_acc_slot),
    .i_dnw_drop(dnw_drop),
    .i_sig_valid(sig_valid),
    .i_sig_slot(op_slot(op_t'(i_dn_sig.tag))),
    .i_tw_take(tw_take),
    .i_tw_slot(tw_slot),
    .i_b_valid(b_valid),
    .i_b_slot(op_slot(op_t'(i_dn_b.tag))),
    .i_b_error(i_dn_b.error || i_dn_b.unsent),
    .i_rd_answer(rd_answer),
    .i_rd_answer_slot(rd_answer_slot),
    .i_wr_answer(wr_answer),
    .i_wr_answer_slot(wr_answer_slot),
    .i_rekey_lock(i_rekey_lock),
    .i_rekey_done_valid(i_rekey_done_valid),
    .i_rekey_done(i_rekey_done),
    .o_live(live),
    .o_free(free),
    .o_bypass(bypass),
    .o_slverr(slverr),
    .o_decerr(decerr),
    .o_rline(rline),
    .o_src(src),
    .o_need_ctr(need_ctr),
    .o_ctr_start(ctr_start),
    .o_ctr_inc(ctr_inc),
    .o_need_tag(need_tag),
    .o_need_dnr(need_dnr),
    .o_need_aes(need_aes),
    .o_need_move(need_move),
    .o_move_kind(move_kind),
    .o_move_rdata(move_rdata),
    .o_early_mode(early_mode),
    .o_need_dnw(need_dnw),
    .o_need_rk(need_rk),
    .o_done(done),
    .o_encrypting(encrypting),
    .o_retire(retire),
    .o_bpos(bpos),
    .o_fail(fail),
    .o_error(wr_error),
    .o_zero(zero),
    .o_busy(busy),
    .o_work(work),
    .o_ctr_passed(ctr_passed)
  );

  // Requests to the caches, the AES engine, DRAM and re-encryption. A read settling with no
  // older operation of its line asks for its counter at once.
  logic issue_busy;
  logic ctr_start_ok;
  logic [OPS-1:0] rd_settle_onehot_r;
  logic [OPS-1:0] rd_settle_below_r;

  // Decode the slot of the read that settles next cycle, for the counter picker
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OPS; i++) begin
      rd_settle_onehot_r[i] <= (rd_slot == SLOT_W'(i));
      rd_settle_below_r[i]  <= (SLOT_W'(i) < rd_slot);
    end
  end

  assign ctr_start_ok = !rd_pred_valid && !rd_src_valid;

  imc_mee_up_issue #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_issue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_line(line),
    .i_rline(rline),
    .i_bypass(bypass),
    .i_need_ctr(need_ctr),
    .i_ctr_start(ctr_start),
    .i_ctr_start_onehot(rd_settle_onehot_r),
    .i_ctr_start_below(rd_settle_below_r),
    .i_ctr_start_ok(ctr_start_ok),
    .i_ctr_inc(ctr_inc),
    .i_need_tag(need_tag),
    .i_need_dnr(need_dnr),
    .i_need_aes(need_aes),
    .i_need_rk(need_rk),
    .o_ctr_take(ctr_take),
    .o_tag_take(tag_take),
    .o_tag_slot(tag_slot),
    .o_dnr_take(dnr_take),
    .o_dnr_slot(dnr_slot),
    .o_aes_take(aes_take),
    .o_aes_slot(aes_slot),
    .o_rk_take(rk_take),
    .o_rk_slot(rk_slot),
    .o_tw_take(tw_take),
    .o_tw_slot(tw_slot),
    .o_tw_count(tw_count),
    .o_ctr_acc(ctr_acc),
    .o_ctr_acc_slot(ctr_acc_slot),
    .o_dnr_wait(dnr_wait),
    .o_rk_wait(rk_wait),
    .i_ctr_rsp_valid(i_ctr_rsp_valid),
    .i_ctr_rsp_slot(op_slot(i_ctr_rsp.op)),
    .i_ctr_rsp_status(i_ctr_rsp.status),
    .i_ctr_rsp_ctr(i_ctr_rsp.ctr),
    .i_sig_valid(sig_valid),
    .i_sig_slot(op_slot(op_t'(i_dn_sig.tag))),
    .i_sig_mac(i_dn_sig.mac),
    .o_ctr_req_valid(o_ctr_req_valid),
    .o_ctr_req(o_ctr_req),
    .i_ctr_req_ready(i_ctr_req_ready),
    .o_tag_req_valid(o_tag_req_valid),
    .o_tag_req(o_tag_req),
    .i_tag_req_ready(i_tag_req_ready),
    .o_aes_req_valid(o_aes_req_valid),
    .o_aes_req(o_aes_req),
    .i_aes_req_ready(i_aes_req_ready),
    .o_dn_rd_valid(o_dn_rd_valid),
    .o_dn_rd(o_dn_rd),
    .i_dn_rd_ready(i_dn_rd_ready),
    .o_rekey_req_valid(o_rekey_req_valid),
    .o_rekey_req(o_rekey_req),
    .i_rekey_req_ready(i_rekey_req_ready),
    .o_busy(issue_busy)
  );

  // W beats into lines
  logic wline_valid;
  logic [WR_W-1:0] wline_index;
  logic wline_full;
  logic wline_bypass;
  data_t wline_data;
  strb_t wline_strb;
  logic wline_ready;

  imc_mee_up_wpath #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_wpath (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_op_push(wr_take),
    .i_op_index(WR_W'(wr_slot - SLOT_W'(READ_TRACKERS))),
    .i_op_beats(aw_op_beats),
    .o_op_full(wop_full),
    .i_wdata(i_up_wdata),
    .i_wstrb(i_up_wstrb),
    .i_wvalid(i_up_wvalid),
    .o_wready(o_up_wready),
    .o_line_valid(wline_valid),
    .o_line_index(wline_index),
    .o_line_full(wline_full),
    .o_line_data(wline_data),
    .o_line_strb(wline_strb),
    .i_line_ready(wline_ready),
    .o_wdata_valid(wdata_valid),
    .o_wdata_slot(wdata_slot)
  );

  assign wdata_full = wline_full;

  // Bypass flag of the finished line's write tracker
  logic [(1 << WR_W)-1:0] wr_bypass;

  assign wr_bypass = (1 << WR_W)'(bypass[OPS-1:READ_TRACKERS]);
  assign wline_bypass = wr_bypass[wline_index];

  // Line data path; a keystream for a write in its encryption step goes to its own RAM
  assign encrypting_pad = (1 << SLOT_W)'(encrypting);

  logic r_ram_read;
  logic [RD_W-1:0] r_ram_index;
  logic r_ram_hold;
  logic r_ram_busy;
  data_t r_ram_data;
  logic fast_valid;
  logic [RD_W-1:0] fast_index;
  data_t fast_data;
  logic data_busy;

  imc_mee_up_data #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_data (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lockdown(lockdown),
    .i_line(line),
    .i_bypass(bypass),
    .i_src(src),
    .i_need_move(need_move),
    .i_move_kind(move_kind),
    .i_move_rdata(move_rdata),
    .i_early_mode(early_mode),
    .i_need_dnw(need_dnw),
    .o_move_take(move_take),
    .o_move_slot(move_slot),
    .o_dnw_take(dnw_take),
    .o_dnw_slot(dnw_slot),
    .o_event_valid(event_valid),
    .o_event_slot(event_slot),
    .o_event(event_kind),
    .o_event_move(event_move),
    .i_aes_valid(aes_rsp_valid),
    .i_aes_encrypt(encrypting_pad[op_slot(op_t'(i_aes_rsp.tag))]),
    .i_aes_slot(op_slot(op_t'(i_aes_rsp.tag))),
    .i_aes_keystream(i_aes_rsp.keystream),
    .i_aes_mask(i_aes_rsp.mask),
    .i_tag_valid(i_tag_rsp_valid),
    .i_tag_slot(op_slot(op_t'(i_tag_rsp.tag))),
    .i_tag_mac(i_tag_rsp.mac),
    .i_early_valid(early_valid),
    .i_early_slot(op_slot(op_t'(i_dn_early.tag))),
    .i_rsp_valid(rsp_valid),
    .i_rsp_data(i_dn_rsp.data),
    .i_rsp_hash(i_dn_rsp.hash),
    .i_rsp_error(i_dn_rsp.error),
    .i_wline_valid(wline_valid),
    .i_wline_index(wline_index),
    .i_wline_full(wline_full),
    .i_wline_bypass(wline_bypass),
    .i_wline_data(wline_data),
    .i_wline_strb(wline_strb),
    .o_wline_ready(wline_ready),
    .i_r_read(r_ram_read),
    .i_r_index(r_ram_index),
    .i_r_hold(r_ram_hold),
    .o_r_busy(r_ram_busy),
    .o_r_data(r_ram_data),
    .o_fast_valid(fast_valid),
    .o_fast_index(fast_index),
    .o_fast_data(fast_data),
    .i_tw_count(tw_count),
    .i_sig_valid(sig_valid),
    .o_dn_wr_valid(o_dn_wr_valid),
    .o_dn_wr(o_dn_wr),
    .i_dn_wr_ready(i_dn_wr_ready),
    .o_dnw_acc(dnw_acc),
    .o_dnw_acc_slot(dnw_acc_slot),
    .o_dnw_drop(dnw_drop),
    .o_err_rd(o_err_rd),
    .o_busy(data_busy)
  );

  // R and B in order
  imc_mee_up_resp #(
    .READ_TRACKERS (READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_resp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lockdown(lockdown),
    .i_r_push(rd_take),
    .i_r_id(ar_op_id),
    .i_r_index(RD_W'(rd_slot)),
    .i_r_beats(ar_op_beats),
    .i_r_last(ar_op_last),
    .o_r_full(r_full),
    .i_b_push(wr_take),
    .i_b_id(aw_op_id),
    .i_b_last(aw_op_last),
    .o_b_full(b_full),
    .o_b_pos(b_pos),
    .i_retire(retire),
    .i_bpos(bpos),
    .i_done(done),
    .i_fail(fail),
    .i_zero(zero),
    .i_bypass(bypass),
    .i_slverr(slverr),
    .i_decerr(decerr),
    .i_wr_error(wr_error),
    .o_rd_answer(rd_answer),
    .o_rd_answer_slot(rd_answer_slot),
    .o_wr_answer(wr_answer),
    .o_wr_answer_slot(wr_answer_slot),
    .o_ram_read(r_ram_read),
    .o_ram_index(r_ram_index),
    .o_ram_hold(r_ram_hold),
    .i_ram_busy(r_ram_busy),
    .i_ram_data(r_ram_data),
    .i_fast_valid(fast_valid),
    .i_fast_index(fast_index),
    .i_fast_data(fast_data),
    .o_rid(o_up_rid),
    .o_rdata(o_up_rdata),
    .o_rresp(o_up_rresp),
    .o_rlast(o_up_rlast),
    .o_rvalid(o_up_rvalid),
    .i_rready(i_up_rready),
    .o_bid(o_up_bid),
    .o_bresp(o_up_bresp),
    .o_bvalid(o_up_bvalid),
    .i_bready(i_up_bready),
    .o_evt_read(o_evt_read),
    .o_evt_write(o_evt_write),
    .o_evt_bypass(o_evt_bypass)
  );

  // Re-encryption drain
  imc_mee_up_park #(
    .OPS(OPS)
  ) u_park (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lock(i_rekey_lock),
    .i_busy(busy),
    .i_rline(rline),
    .o_drained(o_rekey_drained)
  );

  // Write errors from DRAM, with the line taken from a table padded for the slot index. A
  // write held back by lockdown fails without a report.
  localparam int unsigned SLOTS = 1 << SLOT_W;
  line_addr_t line_pad[SLOTS];

  for (genvar i = 0; i < SLOTS; i++) begin : g_line_pad
    if (i < OPS) begin : g_used
      assign line_pad[i] = line[i];
    end else begin : g_spare
      assign line_pad[i] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_wr <= '0;
    end else begin
      o_err_wr.valid <= b_valid && i_dn_b.error;
      o_err_wr.kind  <= ERR_WRITE;
      o_err_wr.addr  <= {line_pad[op_slot(op_t'(i_dn_b.tag))], 6'b0};
    end
  end

  // Idle: no operation with work left and the issue and data stages empty. A splitter counts
  // only while its next line can be protected. The write path and the R and B queues hold
  // only lines of live trackers and finished answers, so they do not count.
  logic split_busy;

  assign split_busy = (ar_busy || aw_busy) && i_cfg.enable && !lockdown;
  assign o_idle = !(|work) && !split_busy && !issue_busy && !data_busy;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{i_up_wlast, ctr_passed};

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_up_arvalid && !o_up_arready |=> i_up_arvalid)
  else $error("AR withdrawn while stalled");
  a_rsp_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> $past(
      early_valid, RD_EARLY
  ) && (i_dn_rsp.tag == $past(
      i_dn_early.tag, RD_EARLY
  )))
  else $error("DRAM answer without its early notice");
  a_ctr_rsp_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctr_rsp_valid |-> live[op_slot(
      i_ctr_rsp.op
  )])
  else $error("counter answer for a free tracker");
  a_b_err_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && b_valid && i_dn_b.error |=> o_err_wr.valid)
  else $error("write error not reported");
  a_idle_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle && (!i_cfg.enable || lockdown) ##1 (!i_cfg.enable || lockdown) |-> o_idle)
  else $error("idle dropped while every new line gets an error");
`endif

endmodule
