// Re-encryption, INIT and FLUSH engine

module imc_mee_rekey_engine
  import imc_mee_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,

  // INIT and FLUSH commands
  input  logic i_init_start,
  output logic o_init_busy,
  output logic o_init_done,
  output logic o_init_error,
  output logic o_init_clear,
  input  logic i_flush_start,
  output logic o_flush_busy,
  output logic o_flush_done,
  output logic o_flush_error,
  output logic o_ctr_flush_start,
  input  logic i_ctr_flush_done,
  input  logic i_ctr_flush_error,
  output logic o_tag_flush_start,
  input  logic i_tag_flush_done,
  input  logic i_tag_flush_error,

  // Re-encryption handshakes with the upstream unit
  input logic i_rekey_req_valid,
  // Page re-encryption does not run yet, so the waiting operation, the drained bits,
  // the leaf and tag answers, the read data and the data tags have no reader
  // verilator lint_off UNUSEDSIGNAL
  input rekey_req_t i_rekey_req,
  // verilator lint_on UNUSEDSIGNAL
  output logic o_rekey_req_ready,
  output rekey_lock_t [REKEY_SLOTS-1:0] o_rekey_lock,
  // verilator lint_off UNUSEDSIGNAL
  input logic [REKEY_SLOTS-1:0] i_rekey_drained,
  // verilator lint_on UNUSEDSIGNAL
  output logic o_rekey_done_valid,
  output rekey_done_t o_rekey_done,

  // Leaf requests to the counter cache
  output logic o_leaf_req_valid,
  output ctr_leaf_req_t o_leaf_req,
  // verilator lint_off UNUSEDSIGNAL
  input logic i_leaf_req_ready,
  input logic i_leaf_rsp_valid,
  input ctr_leaf_rsp_t i_leaf_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // Tag requests to the tag cache
  output logic o_tag_req_valid,
  output tag_req_t o_tag_req,
  // verilator lint_off UNUSEDSIGNAL
  input logic i_tag_req_ready,
  input logic i_tag_rsp_valid,
  input tag_rsp_t i_tag_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // AES engine
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  input aes_rsp_t i_aes_rsp,

  // Downstream master
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  // verilator lint_off UNUSEDSIGNAL
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,
  // verilator lint_on UNUSEDSIGNAL
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  // verilator lint_off UNUSEDSIGNAL
  input logic i_dn_sig_valid,
  input dn_sig_t i_dn_sig,
  // verilator lint_on UNUSEDSIGNAL
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,

  output err_rpt_t o_err_rd,
  output err_rpt_t o_err_wr,
  output logic o_evt_rekey,
  output logic o_idle
);

  logic  init_busy;

  // FLUSH state
  logic  flush_busy_r;
  logic  flush_start_r;
  logic  ctr_seen_r;
  logic  tag_seen_r;
  logic  ctr_failed_r;
  logic  tag_failed_r;
  logic  flush_done_r;
  logic  flush_error_r;
  logic  ctr_seen;
  logic  tag_seen;
  logic  flush_finish;

  // Re-encryption answers
  logic  rekey_done_r;
  page_t rekey_page_r;

  // INIT writes every leaf block and node
  imc_mee_rekey_init u_init (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_start(i_init_start),
    .o_busy(init_busy),
    .o_done(o_init_done),
    .o_error(o_init_error),
    .o_clear(o_init_clear),
    .o_aes_req_valid(o_aes_req_valid),
    .o_aes_req(o_aes_req),
    .i_aes_req_ready(i_aes_req_ready),
    .i_aes_rsp_valid(i_aes_rsp_valid),
    .i_aes_rsp(i_aes_rsp),
    .o_dn_wr_valid(o_dn_wr_valid),
    .o_dn_wr(o_dn_wr),
    .i_dn_wr_ready(i_dn_wr_ready),
    .i_dn_b_valid(i_dn_b_valid),
    .i_dn_b(i_dn_b),
    .o_err_wr(o_err_wr)
  );

  assign o_init_busy = init_busy;

  // FLUSH starts both caches and ends when both are done
  assign ctr_seen = ctr_seen_r || i_ctr_flush_done;
  assign tag_seen = tag_seen_r || i_tag_flush_done;
  assign flush_finish = flush_busy_r && ctr_seen && tag_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_busy_r <= 1'b0;
      flush_start_r <= 1'b0;
      ctr_seen_r <= 1'b0;
      tag_seen_r <= 1'b0;
      ctr_failed_r <= 1'b0;
      tag_failed_r <= 1'b0;
      flush_done_r <= 1'b0;
      flush_error_r <= 1'b0;
    end else begin
      flush_start_r <= i_flush_start;
      flush_done_r <= flush_finish;
      flush_error_r <= flush_finish && (ctr_failed_r || tag_failed_r
                                        || (i_ctr_flush_done && i_ctr_flush_error)
                                        || (i_tag_flush_done && i_tag_flush_error));
      if (i_flush_start) begin
        flush_busy_r <= 1'b1;
        ctr_seen_r   <= 1'b0;
        tag_seen_r   <= 1'b0;
        ctr_failed_r <= 1'b0;
        tag_failed_r <= 1'b0;
      end else if (flush_finish) begin
        flush_busy_r <= 1'b0;
      end else if (flush_busy_r) begin
        ctr_seen_r <= ctr_seen;
        tag_seen_r <= tag_seen;
        if (i_ctr_flush_done && i_ctr_flush_error) ctr_failed_r <= 1'b1;
        if (i_tag_flush_done && i_tag_flush_error) tag_failed_r <= 1'b1;
      end
    end
  end

  assign o_flush_busy = flush_busy_r;
  assign o_flush_done = flush_done_r;
  assign o_flush_error = flush_error_r;
  assign o_ctr_flush_start = flush_start_r;
  assign o_tag_flush_start = flush_start_r;

  // Page re-encryption is not built yet: every request is answered at once as failed,
  // with no lock and no access of its own
  assign o_rekey_req_ready = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rekey_done_r <= 1'b0;
    end else begin
      rekey_done_r <= i_rekey_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rekey_req_valid) rekey_page_r <= i_rekey_req.page;
  end

  assign o_rekey_done_valid = rekey_done_r;

  always_comb begin
    o_rekey_done.slot = 1'b0;
    o_rekey_done.ok   = 1'b0;
    o_rekey_done.page = rekey_page_r;
  end

  assign o_rekey_lock = '0;

  // Idle ports of the page re-encryption
  assign o_leaf_req_valid = 1'b0;
  assign o_leaf_req = '0;
  assign o_tag_req_valid = 1'b0;
  assign o_tag_req = '0;
  assign o_dn_rd_valid = 1'b0;
  assign o_dn_rd = '0;
  assign o_err_rd = '0;
  assign o_evt_rekey = 1'b0;

  assign o_idle = !init_busy && !flush_busy_r && !rekey_done_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_flush_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush_start |-> !flush_busy_r && !init_busy)
    else $error("FLUSH started while a command is busy");
  a_init_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_start |-> !flush_busy_r && !init_busy && !i_cfg.enable)
    else $error("INIT started while busy or enabled");
  a_cache_done_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctr_flush_done || i_tag_flush_done |-> flush_busy_r)
    else $error("cache flush done without a FLUSH");
  a_cache_done_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_busy_r |-> !(ctr_seen_r && i_ctr_flush_done) && !(tag_seen_r && i_tag_flush_done))
    else $error("cache flush done twice");
  a_rekey_answered: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rekey_req_valid |=> o_rekey_done_valid && o_rekey_done.page == $past(i_rekey_req.page))
    else $error("re-encryption request not answered");
`endif
  // verilog_format: on

endmodule
