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
  // The waiting operation is the upstream unit's own
  // verilator lint_off UNUSEDSIGNAL
  input rekey_req_t i_rekey_req,
  // verilator lint_on UNUSEDSIGNAL
  output logic o_rekey_req_ready,
  output rekey_lock_t [REKEY_SLOTS-1:0] o_rekey_lock,
  input logic [REKEY_SLOTS-1:0] i_rekey_drained,
  output logic o_rekey_done_valid,
  output rekey_done_t o_rekey_done,

  // Leaf requests to the counter cache
  output logic o_leaf_req_valid,
  output ctr_leaf_req_t o_leaf_req,
  input logic i_leaf_req_ready,
  input logic i_leaf_rsp_valid,
  input ctr_leaf_rsp_t i_leaf_rsp,

  // Tag requests to the tag cache
  output logic o_tag_req_valid,
  output tag_req_t o_tag_req,
  input logic i_tag_req_ready,
  input logic i_tag_rsp_valid,
  input tag_rsp_t i_tag_rsp,

  // AES engine
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  input aes_rsp_t i_aes_rsp,

  // Downstream master
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_sig_valid,
  input dn_sig_t i_dn_sig,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,

  output err_rpt_t o_err_rd,
  output err_rpt_t o_err_wr,
  output logic o_evt_rekey,
  output logic o_idle
);

  localparam int unsigned REQUESTERS = REKEY_SLOTS + 1;
  localparam int unsigned INIT_PORT = REKEY_SLOTS;

  logic init_busy;
  logic init_aes_valid;
  aes_req_t init_aes;
  logic init_wr_valid;
  dn_wr_req_t init_wr;
  err_rpt_t init_err_wr;

  // FLUSH state
  logic flush_busy_r;
  logic flush_start_r;
  logic ctr_seen_r;
  logic tag_seen_r;
  logic ctr_failed_r;
  logic tag_failed_r;
  logic flush_done_r;
  logic flush_error_r;
  logic ctr_seen;
  logic tag_seen;
  logic flush_finish;

  // Answers by owner. INIT runs only while the slots are idle, so it owns every answer of the
  // source while busy; slot tags set bit 7 and carry the slot in bit 6.
  logic init_aes_rsp;
  logic init_b;
  logic [REKEY_SLOTS-1:0] slot_aes_rsp;
  logic [REKEY_SLOTS-1:0] slot_rd_rsp;
  logic [REKEY_SLOTS-1:0] slot_tag_rsp;
  logic [REKEY_SLOTS-1:0] slot_leaf_rsp;
  logic [REKEY_SLOTS-1:0] slot_sig;
  logic [REKEY_SLOTS-1:0] slot_b;

  // Slot ports
  logic [REKEY_SLOTS-1:0] take;
  logic [REKEY_SLOTS-1:0] busy;
  page_t [REKEY_SLOTS-1:0] page;
  logic [REKEY_SLOTS-1:0] holds;
  logic [REKEY_SLOTS-1:0] done_valid;
  logic [REKEY_SLOTS-1:0] done_ok;
  logic [REKEY_SLOTS-1:0] done_grant;
  logic [REKEY_SLOTS-1:0] slot_idle;
  logic [REKEY_SLOTS-1:0] leaf_valid;
  ctr_leaf_req_t [REKEY_SLOTS-1:0] leaf_req;
  logic [REKEY_SLOTS-1:0] leaf_ready;
  logic [REKEY_SLOTS-1:0] tag_valid;
  tag_req_t [REKEY_SLOTS-1:0] tag_req;
  logic [REKEY_SLOTS-1:0] tag_ready;
  logic [REQUESTERS-1:0] aes_valid;
  aes_req_t [REQUESTERS-1:0] aes_req;
  logic [REQUESTERS-1:0] aes_ready;
  logic [REKEY_SLOTS-1:0] rd_valid;
  dn_rd_req_t [REKEY_SLOTS-1:0] rd_req;
  logic [REKEY_SLOTS-1:0] rd_ready;
  logic [REQUESTERS-1:0] wr_valid;
  dn_wr_req_t [REQUESTERS-1:0] wr_req;
  logic [REQUESTERS-1:0] wr_ready;
  logic [REKEY_SLOTS-1:0] err_rd_valid;
  err_rpt_t [REKEY_SLOTS-1:0] err_rd;
  logic [REKEY_SLOTS-1:0] err_rd_grant;
  logic [REKEY_SLOTS-1:0] err_wr_valid;
  err_rpt_t [REKEY_SLOTS-1:0] err_wr;
  logic [REKEY_SLOTS-1:0] err_wr_grant;

  // Answers to the upstream unit and reports
  logic done_r;
  rekey_done_t done_info_r;
  rekey_lock_t [REKEY_SLOTS-1:0] lock_r;
  err_rpt_t err_rd_r;
  err_rpt_t err_wr_r;
  logic evt_rekey_r;
  logic joins;
  logic [REKEY_SLOTS-1:0] free;

  assign init_aes_rsp = i_aes_rsp_valid && i_aes_rsp.src == AES_SRC_REKEY && init_busy;
  assign init_b = i_dn_b_valid && i_dn_b.src == DN_SRC_REKEY && init_busy;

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
    .o_aes_req_valid(init_aes_valid),
    .o_aes_req(init_aes),
    .i_aes_req_ready(aes_ready[INIT_PORT]),
    .i_aes_rsp_valid(init_aes_rsp),
    .i_aes_rsp(i_aes_rsp),
    .o_dn_wr_valid(init_wr_valid),
    .o_dn_wr(init_wr),
    .i_dn_wr_ready(wr_ready[INIT_PORT]),
    .i_dn_b_valid(init_b),
    .i_dn_b(i_dn_b),
    .o_err_wr(init_err_wr)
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

  // Take a page: joins the slot that holds it, or the first free slot
  for (genvar slot = 0; slot < REKEY_SLOTS; slot++) begin : g_match
    assign holds[slot] = busy[slot] && page[slot] == i_rekey_req.page;
    assign free[slot]  = !busy[slot];
  end

  assign joins = |holds;
  assign o_rekey_req_ready = (joins || |free) && !init_busy;

  always_comb begin
    take = '0;
    if (i_rekey_req_valid && !joins && !init_busy) begin
      if (free[0]) take[0] = 1'b1;
      else if (free[1]) take[1] = 1'b1;
    end
  end

  // Slots
  for (genvar slot = 0; slot < REKEY_SLOTS; slot++) begin : g_slot
    assign slot_aes_rsp[slot] = i_aes_rsp_valid && i_aes_rsp.src == AES_SRC_REKEY && !init_busy
                                && i_aes_rsp.tag[7] && i_aes_rsp.tag[6] == 1'(slot);
    assign slot_rd_rsp[slot] = i_dn_rsp_valid && i_dn_rsp.src == DN_SRC_REKEY
                               && i_dn_rsp.tag[7] && i_dn_rsp.tag[6] == 1'(slot);
    assign slot_tag_rsp[slot] = i_tag_rsp_valid && i_tag_rsp.tag[7] && i_tag_rsp.tag[6] == 1'(slot);
    assign slot_leaf_rsp[slot] = i_leaf_rsp_valid && i_leaf_rsp.slot == 1'(slot);
    assign slot_sig[slot] = i_dn_sig_valid && i_dn_sig.src == DN_SRC_REKEY
                            && i_dn_sig.tag[7] && i_dn_sig.tag[6] == 1'(slot);
    assign slot_b[slot] = i_dn_b_valid && i_dn_b.src == DN_SRC_REKEY && !init_busy
                          && i_dn_b.tag[7] && i_dn_b.tag[6] == 1'(slot);

    imc_mee_rekey_slot #(
      .SLOT(1'(slot))
    ) u_slot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(i_cfg),
      .i_take(take[slot]),
      .i_page(i_rekey_req.page),
      .o_busy(busy[slot]),
      .o_page(page[slot]),
      .i_drained(i_rekey_drained[slot]),
      .o_done_valid(done_valid[slot]),
      .o_done_ok(done_ok[slot]),
      .i_done_grant(done_grant[slot]),
      .o_leaf_req_valid(leaf_valid[slot]),
      .o_leaf_req(leaf_req[slot]),
      .i_leaf_req_ready(leaf_ready[slot]),
      .i_leaf_rsp_valid(slot_leaf_rsp[slot]),
      .i_leaf_rsp(i_leaf_rsp),
      .o_tag_req_valid(tag_valid[slot]),
      .o_tag_req(tag_req[slot]),
      .i_tag_req_ready(tag_ready[slot]),
      .i_tag_rsp_valid(slot_tag_rsp[slot]),
      .i_tag_rsp(i_tag_rsp),
      .o_aes_req_valid(aes_valid[slot]),
      .o_aes_req(aes_req[slot]),
      .i_aes_req_ready(aes_ready[slot]),
      .i_aes_rsp_valid(slot_aes_rsp[slot]),
      .i_aes_rsp(i_aes_rsp),
      .o_dn_rd_valid(rd_valid[slot]),
      .o_dn_rd(rd_req[slot]),
      .i_dn_rd_ready(rd_ready[slot]),
      .i_dn_rsp_valid(slot_rd_rsp[slot]),
      .i_dn_rsp(i_dn_rsp),
      .o_dn_wr_valid(wr_valid[slot]),
      .o_dn_wr(wr_req[slot]),
      .i_dn_wr_ready(wr_ready[slot]),
      .i_dn_sig_valid(slot_sig[slot]),
      .i_dn_sig(i_dn_sig),
      .i_dn_b_valid(slot_b[slot]),
      .i_dn_b(i_dn_b),
      .o_err_rd_valid(err_rd_valid[slot]),
      .o_err_rd(err_rd[slot]),
      .i_err_rd_ready(err_rd_grant[slot]),
      .o_err_wr_valid(err_wr_valid[slot]),
      .o_err_wr(err_wr[slot]),
      .i_err_wr_ready(err_wr_grant[slot]),
      .o_idle(slot_idle[slot])
    );
  end

  assign aes_valid[INIT_PORT] = init_aes_valid;
  assign aes_req[INIT_PORT] = init_aes;
  assign wr_valid[INIT_PORT] = init_wr_valid;
  assign wr_req[INIT_PORT] = init_wr;

  // Shared request ports
  imc_mee_rekey_pick #(
    .SOURCES(REKEY_SLOTS),
    .WIDTH  ($bits(ctr_leaf_req_t))
  ) u_leaf_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(leaf_valid),
    .i_data (leaf_req),
    .o_ready(leaf_ready),
    .o_valid(o_leaf_req_valid),
    .o_data (o_leaf_req),
    .i_ready(i_leaf_req_ready)
  );

  imc_mee_rekey_pick #(
    .SOURCES(REKEY_SLOTS),
    .WIDTH  ($bits(tag_req_t))
  ) u_tag_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(tag_valid),
    .i_data (tag_req),
    .o_ready(tag_ready),
    .o_valid(o_tag_req_valid),
    .o_data (o_tag_req),
    .i_ready(i_tag_req_ready)
  );

  imc_mee_rekey_pick #(
    .SOURCES(REQUESTERS),
    .WIDTH  ($bits(aes_req_t))
  ) u_aes_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(aes_valid),
    .i_data (aes_req),
    .o_ready(aes_ready),
    .o_valid(o_aes_req_valid),
    .o_data (o_aes_req),
    .i_ready(i_aes_req_ready)
  );

  imc_mee_rekey_pick #(
    .SOURCES(REKEY_SLOTS),
    .WIDTH  ($bits(dn_rd_req_t))
  ) u_rd_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rd_valid),
    .i_data (rd_req),
    .o_ready(rd_ready),
    .o_valid(o_dn_rd_valid),
    .o_data (o_dn_rd),
    .i_ready(i_dn_rd_ready)
  );

  imc_mee_rekey_pick #(
    .SOURCES(REQUESTERS),
    .WIDTH  ($bits(dn_wr_req_t))
  ) u_wr_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(wr_valid),
    .i_data (wr_req),
    .o_ready(wr_ready),
    .o_valid(o_dn_wr_valid),
    .o_data (o_dn_wr),
    .i_ready(i_dn_wr_ready)
  );

  // Answer one slot a cycle, and report a read-side cause and a write-side report a cycle
  always_comb begin
    done_grant   = '0;
    err_rd_grant = '0;
    err_wr_grant = '0;
    if (done_valid[0]) done_grant[0] = 1'b1;
    else if (done_valid[1]) done_grant[1] = 1'b1;
    if (err_rd_valid[0]) err_rd_grant[0] = 1'b1;
    else if (err_rd_valid[1]) err_rd_grant[1] = 1'b1;
    if (!init_err_wr.valid) begin
      if (err_wr_valid[0]) err_wr_grant[0] = 1'b1;
      else if (err_wr_valid[1]) err_wr_grant[1] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      done_info_r <= '0;
      lock_r      <= '0;
      err_rd_r    <= '0;
      err_wr_r    <= '0;
      evt_rekey_r <= 1'b0;
    end else begin
      done_r <= |done_grant;
      evt_rekey_r <= |(done_grant & done_ok);
      if (done_grant[0]) done_info_r <= '{slot: 1'b0, ok: done_ok[0], page: page[0]};
      else if (done_grant[1]) done_info_r <= '{slot: 1'b1, ok: done_ok[1], page: page[1]};
      for (int slot = 0; slot < REKEY_SLOTS; slot++) begin
        if (take[slot]) lock_r[slot] <= '{valid: 1'b1, page: i_rekey_req.page};
        else if (done_grant[slot]) lock_r[slot].valid <= 1'b0;
      end
      err_rd_r <= '0;
      if (err_rd_grant[0]) err_rd_r <= err_rd[0];
      else if (err_rd_grant[1]) err_rd_r <= err_rd[1];
      if (init_err_wr.valid) err_wr_r <= init_err_wr;
      else if (err_wr_grant[0]) err_wr_r <= err_wr[0];
      else if (err_wr_grant[1]) err_wr_r <= err_wr[1];
      else err_wr_r <= '0;
    end
  end

  assign o_rekey_done_valid = done_r;
  assign o_rekey_done = done_info_r;
  assign o_rekey_lock = lock_r;
  assign o_err_rd = err_rd_r;
  assign o_err_wr = err_wr_r;
  assign o_evt_rekey = evt_rekey_r;

  assign o_idle = !init_busy && !flush_busy_r && &slot_idle && !done_r && !err_rd_r.valid
                  && !err_wr_r.valid;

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
  a_pages_apart: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy[0] && busy[1] |-> page[0] != page[1])
    else $error("both slots hold page %h", page[0]);
  a_lock_matches: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_r[0].valid && lock_r[1].valid |-> lock_r[0].page != lock_r[1].page)
    else $error("both locks on page %h", lock_r[0].page);
  a_lock_is_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_r[0].valid == busy[0] && lock_r[1].valid == busy[1])
    else $error("lock out of step with its slot");
  a_take_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(take) && (take == '0 || (i_rekey_req_valid && !joins)))
    else $error("page taken by more than one slot");
  a_init_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_busy |-> &slot_idle)
    else $error("INIT runs beside a re-encryption");
  a_init_report_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_err_wr.valid |-> err_wr_grant == '0)
    else $error("write-side report granted over INIT");
  a_answer_for_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_leaf_rsp_valid |-> busy[i_leaf_rsp.slot])
    else $error("leaf answer for an idle slot");
`endif
  // verilog_format: on

endmodule
