// Downstream master proof harness

module imc_dn_formal
  import imc_pkg::*;
#(
  localparam int unsigned PORTS = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [3:0] i_mig_share,

  // Requesters, in port order foreground, fill or write-back, ring, migration
  input logic [PORTS-1:0] i_ar_valid,
  input id_t [PORTS-1:0] i_ar_id,
  input logic [PORTS-1:0] i_ar_len,
  input logic [PORTS-1:0] i_w_valid,
  input id_t [PORTS-1:0] i_w_id,
  input logic i_wb_last,

  // Read epochs
  input logic i_epoch_inc,
  input logic [1:0] i_epoch_dec,
  input logic [1:0] i_epoch_dec_epoch,

  // DRAM controller
  input logic i_awready,
  input logic i_wready,
  input id_t i_bid,
  input logic [1:0] i_bresp,
  input logic i_bvalid,
  input logic i_arready,
  input id_t i_rid,
  input logic [1:0] i_rresp,
  input logic i_rlast,
  input logic i_rvalid
);

  localparam int unsigned PORT_FG = 0;
  localparam int unsigned PORT_FILL = 1;
  localparam int unsigned PORT_RING = 2;
  localparam int unsigned PORT_MIG = 3;
  localparam int unsigned QUIET_CYCLES = 3;
  localparam int unsigned OPEN_W = 3;
  localparam logic [OPEN_W-1:0] OPEN_LIMIT = 3'd6;
  localparam int unsigned WINDOW = 8;

  // Requests: only the ID, length and last flag matter to routing, so the rest is constant
  dn_ar_t [PORTS-1:0] ar;
  dn_w_t [PORTS-1:0] w;
  logic [PORTS-1:0] ar_ready;
  logic [PORTS-1:0] w_ready;

  // Consumers and the controller side of the master
  logic dec_valid;
  dn_r_t dec;
  logic fill_r_valid;
  dn_r_t fill_r;
  logic ring_r_valid;
  dn_r_t ring_r;
  logic meta_b_valid;
  dn_b_t meta_b;
  logic ring_b_valid;
  dn_b_t ring_b;
  logic mig_b_valid;
  dn_b_t mig_b;
  logic epoch;
  logic [3:0] epoch_gen;
  logic quiet;
  logic [DN_ERR_REPORTS-1:0] dropped;
  err_report_t [DN_ERR_REPORTS-1:0] err;
  id_t awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic awvalid;
  id_t arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic arvalid;
  logic wvalid;
  logic wlast;
  logic bready;
  logic rready;

  for (genvar port = 0; port < PORTS; port++) begin : g_requests
    assign ar[port] = '{addr: '0, id: i_ar_id[port], len: i_ar_len[port], ctx: '0};
    assign w[port] = '{
            addr: '0,
            id: i_w_id[port],
            len: (port == PORT_FILL),
            data: '0,
            strb: '1,
            last: (port == PORT_FILL) ? i_wb_last : 1'b1
        };
  end

  imc_dn_axi #(
    .DN_QUIET_CYCLES(QUIET_CYCLES)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mig_share(i_mig_share),
    .i_fg_ar_valid(i_ar_valid[PORT_FG]),
    .i_fg_ar(ar[PORT_FG]),
    .o_fg_ar_ready(ar_ready[PORT_FG]),
    .i_fill_ar_valid(i_ar_valid[PORT_FILL]),
    .i_fill_ar(ar[PORT_FILL]),
    .o_fill_ar_ready(ar_ready[PORT_FILL]),
    .i_ring_ar_valid(i_ar_valid[PORT_RING]),
    .i_ring_ar(ar[PORT_RING]),
    .o_ring_ar_ready(ar_ready[PORT_RING]),
    .i_mig_ar_valid(i_ar_valid[PORT_MIG]),
    .i_mig_ar(ar[PORT_MIG]),
    .o_mig_ar_ready(ar_ready[PORT_MIG]),
    .i_fg_w_valid(i_w_valid[PORT_FG]),
    .i_fg_w(w[PORT_FG]),
    .o_fg_w_ready(w_ready[PORT_FG]),
    .i_wb_w_valid(i_w_valid[PORT_FILL]),
    .i_wb_w(w[PORT_FILL]),
    .o_wb_w_ready(w_ready[PORT_FILL]),
    .i_ring_w_valid(i_w_valid[PORT_RING]),
    .i_ring_w(w[PORT_RING]),
    .o_ring_w_ready(w_ready[PORT_RING]),
    .i_mig_w_valid(i_w_valid[PORT_MIG]),
    .i_mig_w(w[PORT_MIG]),
    .o_mig_w_ready(w_ready[PORT_MIG]),
    .o_dec_valid(dec_valid),
    .o_dec(dec),
    .o_fill_r_valid(fill_r_valid),
    .o_fill_r(fill_r),
    .o_ring_r_valid(ring_r_valid),
    .o_ring_r(ring_r),
    .o_meta_b_valid(meta_b_valid),
    .o_meta_b(meta_b),
    .o_ring_b_valid(ring_b_valid),
    .o_ring_b(ring_b),
    .o_mig_b_valid(mig_b_valid),
    .o_mig_b(mig_b),
    .i_epoch_inc(i_epoch_inc),
    .i_epoch_dec(i_epoch_dec),
    .i_epoch_dec_epoch(i_epoch_dec_epoch),
    .o_epoch(epoch),
    .o_epoch_gen(epoch_gen),
    .o_quiet(quiet),
    .o_dropped(dropped),
    .o_err(err),
    .o_awid(awid),
    .o_awaddr(awaddr),
    .o_awlen(awlen),
    .o_awsize(),
    .o_awburst(),
    .o_awlock(),
    .o_awcache(),
    .o_awprot(),
    .o_awqos(),
    .o_awvalid(awvalid),
    .i_awready(i_awready),
    .o_wdata(),
    .o_wstrb(),
    .o_wlast(wlast),
    .o_wvalid(wvalid),
    .i_wready(i_wready),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .i_bvalid(i_bvalid),
    .o_bready(bready),
    .o_arid(arid),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .o_arsize(),
    .o_arburst(),
    .o_arlock(),
    .o_arcache(),
    .o_arprot(),
    .o_arqos(),
    .o_arvalid(arvalid),
    .i_arready(i_arready),
    .i_rid(i_rid),
    .i_rdata('0),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
    .i_rvalid(i_rvalid),
    .o_rready(rready)
  );

  // Free constants: the watched IDs and, for the progress proof, the share
  id_t watch_rd_r;
  id_t watch_wr_r;
  logic [3:0] share_r;

  always_ff @(posedge i_clk) begin
    watch_rd_r <= watch_rd_r;
    watch_wr_r <= watch_wr_r;
    share_r <= share_r;
  end

  // Checks start with the first reset
  logic reset_seen_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  assign check = reset_seen_r && i_rst_n;

  // Quiet period, counted here from the reset
  logic [1:0] quiet_count_r;
  logic quiet_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_count_r <= '0;
    else if (quiet_expected) quiet_count_r <= quiet_count_r + 1'b1;
  end

  assign quiet_expected = (quiet_count_r < 2'(QUIET_CYCLES));

  // Grants and the handshakes on the controller side
  logic [PORTS-1:0] ar_take;
  logic [PORTS-1:0] w_take;
  logic wb_second_r;
  logic [PORTS-1:0] rd_grant_watch;
  logic [PORTS-1:0] wr_grant_watch;

  assign ar_take = i_ar_valid & ar_ready;
  assign w_take  = i_w_valid & w_ready;

  // Track the beats of a write-back burst, which must keep its ID
  id_t wb_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_second_r <= 1'b0;
    end else if (w_take[PORT_FILL]) begin
      wb_second_r <= !wb_second_r;
      wb_id_r <= i_w_id[PORT_FILL];
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_watch
    assign rd_grant_watch[port] = ar_take[port] && i_ar_id[port] == watch_rd_r;
    assign wr_grant_watch[port] = w_take[port] && i_w_id[port] == watch_wr_r
                                  && !(port == PORT_FILL && wb_second_r);
  end

  // Reference state of the watched read ID: granted, sent on AR, and its requester
  logic rd_open_r;
  logic rd_sent_r;
  logic [1:0] rd_owner_r;
  logic r_watch;
  logic r_answer;

  assign r_watch  = i_rvalid && i_rid == watch_rd_r && !quiet_expected;
  assign r_answer = r_watch && rd_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r  <= 1'b0;
      rd_sent_r  <= 1'b0;
      rd_owner_r <= '0;
    end else begin
      if (r_answer && i_rlast) begin
        rd_open_r <= 1'b0;
        rd_sent_r <= 1'b0;
      end
      if (arvalid && i_arready && arid == watch_rd_r && rd_open_r && !rd_sent_r) rd_sent_r <= 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        if (rd_grant_watch[port]) begin
          rd_open_r  <= 1'b1;
          rd_owner_r <= 2'(port);
        end
      end
    end
  end

  // Reference state of the watched write ID: requests granted, requests sent on AW
  logic [OPEN_W-1:0] wr_open_r;
  logic [OPEN_W-1:0] wr_sent_r;
  logic [1:0] wr_owner_r;
  logic b_watch;
  logic b_answer;

  assign b_watch  = i_bvalid && i_bid == watch_wr_r && !quiet_expected;
  assign b_answer = b_watch && wr_sent_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_open_r  <= '0;
      wr_sent_r  <= '0;
      wr_owner_r <= '0;
    end else begin
      wr_open_r <= wr_open_r + OPEN_W'(wr_grant_watch != '0) - OPEN_W'(b_answer);
      wr_sent_r <= wr_sent_r + OPEN_W'(awvalid && i_awready && awid == watch_wr_r
                                       && wr_sent_r < wr_open_r)
                   - OPEN_W'(b_answer);
      for (int port = 0; port < PORTS; port++) begin
        if (wr_grant_watch[port]) wr_owner_r <= 2'(port);
      end
    end
  end

  // Responses of the watched IDs one and two cycles later, when they are routed and reported
  logic r_answer_r;
  logic r_stray_r;
  logic r_last_r;
  logic [1:0] r_owner_r;
  logic r_answer_rr;
  logic r_stray_rr;
  logic b_answer_r;
  logic b_stray_r;
  logic [1:0] b_owner_r;
  logic b_answer_rr;
  logic b_stray_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_answer_r  <= 1'b0;
      r_stray_r   <= 1'b0;
      r_answer_rr <= 1'b0;
      r_stray_rr  <= 1'b0;
      b_answer_r  <= 1'b0;
      b_stray_r   <= 1'b0;
      b_answer_rr <= 1'b0;
      b_stray_rr  <= 1'b0;
    end else begin
      r_answer_r  <= r_answer;
      r_stray_r   <= r_watch && !r_answer;
      r_answer_rr <= r_answer_r;
      r_stray_rr  <= r_stray_r;
      b_answer_r  <= b_answer;
      b_stray_r   <= b_watch && !b_answer;
      b_answer_rr <= b_answer_r;
      b_stray_rr  <= b_stray_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r_last_r  <= i_rlast;
    r_owner_r <= rd_owner_r;
    b_owner_r <= wr_owner_r;
  end

  // Routed copies of the watched responses
  logic dec_watch;
  logic fill_watch;
  logic ring_r_watch;
  logic meta_b_watch;
  logic ring_b_watch;
  logic mig_b_watch;
  logic r_owner_port;
  logic b_owner_port;

  assign dec_watch = dec_valid && dec.id == watch_rd_r;
  assign fill_watch = fill_r_valid && fill_r.id == watch_rd_r;
  assign ring_r_watch = ring_r_valid && ring_r.id == watch_rd_r;
  assign meta_b_watch = meta_b_valid && meta_b.id == watch_wr_r;
  assign ring_b_watch = ring_b_valid && ring_b.id == watch_wr_r;
  assign mig_b_watch = mig_b_valid && mig_b.id == watch_wr_r;

  // Line reads go to the decompressor, fills to the metadata cache and ring reads to the
  // allocator. Foreground and write-back B go to the metadata cache.
  always_comb begin
    unique case (r_owner_r)
      2'(PORT_FG), 2'(PORT_MIG): r_owner_port = dec_watch;
      2'(PORT_FILL): r_owner_port = fill_watch;
      default: r_owner_port = ring_r_watch;
    endcase
    unique case (b_owner_r)
      2'(PORT_FG), 2'(PORT_FILL): b_owner_port = meta_b_watch;
      2'(PORT_RING): b_owner_port = ring_b_watch;
      default: b_owner_port = mig_b_watch;
    endcase
  end

  // Requester class of the watched IDs
  logic rd_owner_class;
  logic wr_owner_class;

  always_comb begin
    unique case (rd_owner_r)
      2'(PORT_FG): rd_owner_class = dn_rd_class(watch_rd_r) inside {DNC_FG_READ, DNC_RMW_READ};
      2'(PORT_FILL): rd_owner_class = dn_rd_class(watch_rd_r) == DNC_META;
      2'(PORT_RING): rd_owner_class = dn_rd_class(watch_rd_r) == DNC_RING;
      default: rd_owner_class = dn_rd_class(watch_rd_r) == DNC_MIG;
    endcase
    unique case (wr_owner_r)
      2'(PORT_FG): wr_owner_class = dn_wr_class(watch_wr_r) == DNC_FG_WRITE;
      2'(PORT_FILL): wr_owner_class = dn_wr_class(watch_wr_r) == DNC_META;
      2'(PORT_RING): wr_owner_class = dn_wr_class(watch_wr_r) == DNC_RING;
      default: wr_owner_class = dn_wr_class(watch_wr_r) == DNC_MIG;
    endcase
  end

  // Environment: every requester keeps to its own IDs
  always_comb begin
    if (i_ar_valid[PORT_FG])
      assume (dn_rd_class(i_ar_id[PORT_FG]) inside {DNC_FG_READ, DNC_RMW_READ});
    if (i_ar_valid[PORT_FILL]) assume (dn_rd_class(i_ar_id[PORT_FILL]) == DNC_META);
    if (i_ar_valid[PORT_RING]) assume (dn_rd_class(i_ar_id[PORT_RING]) == DNC_RING);
    if (i_ar_valid[PORT_MIG]) assume (dn_rd_class(i_ar_id[PORT_MIG]) == DNC_MIG);
    if (i_w_valid[PORT_FG]) assume (dn_wr_class(i_w_id[PORT_FG]) == DNC_FG_WRITE);
    if (i_w_valid[PORT_FILL]) assume (dn_wr_class(i_w_id[PORT_FILL]) == DNC_META);
    if (i_w_valid[PORT_RING]) assume (dn_wr_class(i_w_id[PORT_RING]) == DNC_RING);
    if (i_w_valid[PORT_MIG]) assume (dn_wr_class(i_w_id[PORT_MIG]) == DNC_MIG);
  end

  // Environment: bursts, ID reuse, and responses that follow their requests
  always_comb begin
    if (reset_seen_r) begin
      assume (i_wb_last == wb_second_r);
      if (wb_second_r && i_w_valid[PORT_FILL]) assume (i_w_id[PORT_FILL] == wb_id_r);
      for (int port = 0; port < PORTS; port++) begin
        if (i_ar_valid[port] && i_ar_id[port] == watch_rd_r) assume (!rd_open_r);
        if (i_w_valid[port] && i_w_id[port] == watch_wr_r) assume (wr_open_r < OPEN_LIMIT);
      end
      if (i_rvalid && i_rid == watch_rd_r) assume (!(arvalid && i_arready && arid == watch_rd_r));
    end
  end

  // Entries of the read queue in front of the AR register, which hold the address, the ID and
  // the length with the length in bit 0
  localparam int unsigned QUEUE_DEPTH = 2;
  logic [1:0] queue_count;
  logic [QUEUE_DEPTH-1:0] queue_held;
  id_t queue_id[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_watch;
  logic [QUEUE_DEPTH-1:0] queue_mapped;

  assign queue_count = u_dut.u_rd_arb.u_queue.count_r;

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      queue_held[slot] = 2'(1'(slot - u_dut.u_rd_arb.u_queue.rd_ptr_r)) < queue_count;
      queue_id[slot] = u_dut.u_rd_arb.u_queue.mem_r[slot][ID_W:1];
      queue_watch[slot] = queue_held[slot] && queue_id[slot] == watch_rd_r;
      queue_mapped[slot] = !queue_held[slot] || dn_rd_class(queue_id[slot]) != DNC_NONE;
    end
  end

`ifndef PROGRESS
  // Every answer to a watched request is routed once, to its requester, and every other
  // response with that ID is dropped, counted and reported
  always @(posedge i_clk) begin
    if (check) begin
      assert ((dec_watch || fill_watch || ring_r_watch) == r_answer_r);
      assert (int'(dec_watch) + int'(fill_watch) + int'(ring_r_watch) <= 1);
      assert (!r_answer_r || r_owner_port);
      assert (!r_stray_rr || (dropped[DN_REPORT_R] && err[DN_REPORT_R].valid
                              && err[DN_REPORT_R].kind == ERR_UNMATCHED));
      assert (!r_answer_rr || !dropped[DN_REPORT_R]);
      assert ((meta_b_watch || ring_b_watch || mig_b_watch) == b_answer_r);
      assert (int'(meta_b_watch) + int'(ring_b_watch) + int'(mig_b_watch) <= 1);
      assert (!b_answer_r || b_owner_port);
      assert (!b_stray_rr || (dropped[DN_REPORT_B] && err[DN_REPORT_B].valid
                              && err[DN_REPORT_B].kind == ERR_UNMATCHED));
      assert (!b_answer_rr || !dropped[DN_REPORT_B]);
      assert (quiet == quiet_expected);
      assert (rready && bready);

      // Reference state is consistent: sent only once granted, by the requester of the class
      assert (!rd_sent_r || rd_open_r);
      assert (wr_sent_r <= wr_open_r);
      assert (wr_open_r <= OPEN_LIMIT);
      assert (!rd_open_r || rd_owner_class);
      assert (wr_open_r == '0 || wr_owner_class);

      // Requests on AR, in the read queue and on AW carry IDs of the map
      assert (!arvalid || dn_rd_class(arid) != DNC_NONE);
      assert (queue_mapped == '1);
      assert (!awvalid || dn_wr_class(awid) != DNC_NONE);
      assert (!u_dut.u_resp.aw_sent_r || dn_wr_class(u_dut.u_resp.aw_sent_id_r) != DNC_NONE);

      // A request waiting in the AR or AW register or in the read queue is granted and not yet
      // sent, and the watched read ID waits in one place at most
      assert (!(arvalid && arid == watch_rd_r) || (rd_open_r && !rd_sent_r));
      assert (queue_watch == '0 || (rd_open_r && !rd_sent_r));
      assert (int'(queue_watch[0]) + int'(queue_watch[1]) + int'(arvalid && arid == watch_rd_r) <= 1);
      assert (queue_count <= 2'(QUEUE_DEPTH));
      assert (u_dut.u_rd_arb.u_queue.wr_ptr_r == 1'(u_dut.u_rd_arb.u_queue.rd_ptr_r + queue_count));
      assert (queue_count == '0 || u_dut.u_rd_arb.ar_valid_r);
      assert (!(awvalid && awid == watch_wr_r) || wr_sent_r < wr_open_r);

      // Nothing is outstanding in the quiet period, and only a write-back holds a burst
      assert (!quiet_expected || (!rd_open_r && wr_open_r == '0));
      assert (u_dut.u_wr_arb.burst_r == wb_second_r);
      assert (!wb_second_r || u_dut.u_wr_arb.owner_r == 2'(PORT_FILL));

      // Outstanding state of the master against the reference
      assert (u_dut.u_resp.rd_busy_r[watch_rd_r] == (rd_sent_r || (r_answer_r && r_last_r)));
      // Write IDs carry bit 7, and the count of the other half belongs to its partner ID
      assert (!watch_wr_r[ID_W-1] || u_dut.u_resp.wr_count_r[watch_wr_r[6:0]]
              == 8'(wr_sent_r) + 8'(b_answer_r)
                 - 8'(u_dut.u_resp.aw_sent_r && u_dut.u_resp.aw_sent_id_r == watch_wr_r));
    end
  end
`else
  // With a fixed MIG_SHARE below eight, a waiting foreground request sees at most
  // 2 * MIG_SHARE page-operation grants on its channel: the rest of one window and the
  // share of the next.
  logic [3:0] share;
  logic [4:0] rd_wait_r;
  logic [4:0] wr_wait_r;

  assign share = (share_r > 4'(WINDOW)) ? 4'(WINDOW) : share_r;

  always_comb begin
    assume (i_mig_share == share_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_ar_valid[PORT_FG] || ar_take[PORT_FG]) rd_wait_r <= '0;
    else if (ar_take[PORT_MIG] && rd_wait_r != '1) rd_wait_r <= rd_wait_r + 1'b1;
    if (!i_rst_n || !i_w_valid[PORT_FG] || w_take[PORT_FG]) wr_wait_r <= '0;
    else if (w_take[PORT_MIG] && wr_wait_r != '1) wr_wait_r <= wr_wait_r + 1'b1;
  end

  always @(posedge i_clk) begin
    if (check && share < 4'(WINDOW)) begin
      assert (rd_wait_r <= 5'(2 * share));
      assert (wr_wait_r <= 5'(2 * share));
    end
  end
`endif

endmodule
