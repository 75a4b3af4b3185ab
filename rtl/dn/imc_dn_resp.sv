// Downstream response tracking and routing

module imc_dn_resp
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_quiet,
  input logic i_rd_grant_valid,
  // The burst length is not needed because a read retires on its last beat
  // verilator lint_off UNUSEDSIGNAL
  input dn_ar_t i_rd_grant,
  // verilator lint_on UNUSEDSIGNAL
  input logic i_ar_sent,
  input id_t i_ar_sent_id,
  input logic i_aw_sent,
  input id_t i_aw_sent_id,
  input id_t i_rid,
  input data_t i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rlast,
  input logic i_rvalid,
  input id_t i_bid,
  input logic [1:0] i_bresp,
  input logic i_bvalid,
  output logic o_dec_valid,
  output dn_r_t o_dec,
  output logic o_fill_r_valid,
  output dn_r_t o_fill_r,
  output logic o_ring_r_valid,
  output dn_r_t o_ring_r,
  output logic o_meta_b_valid,
  output dn_b_t o_meta_b,
  output logic o_ring_b_valid,
  output dn_b_t o_ring_b,
  output logic o_mig_b_valid,
  output dn_b_t o_mig_b,
  output logic [DN_ERR_REPORTS-1:0] o_dropped,
  output err_report_t [DN_ERR_REPORTS-1:0] o_err
);

  localparam int unsigned IDS = 2 ** ID_W;
  localparam int unsigned WR_IDS = IDS / 2;
  localparam int unsigned WR_COUNT_W = 8;

  typedef struct packed {
    rd_ctx_t ctx;
    addr_t   addr;
  } rd_entry_t;

  // Read and write outstanding state per ID
  logic [IDS-1:0] rd_busy_r;
  logic [WR_IDS-1:0][WR_COUNT_W-1:0] wr_count_r;

  // Response input registers
  logic r_valid_r;
  id_t r_id_r;
  data_t r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  logic r_busy_r;
  logic r_busy_nxt;
  dn_class_e r_class_r;
  rd_entry_t r_entry;
  logic b_valid_r;
  id_t b_id_r;
  logic [1:0] b_resp_r;

  // Matching and routing
  dn_class_e r_class;
  dn_class_e b_class;
  logic r_hit;
  logic r_drop;
  logic b_hit;
  logic b_drop;
  logic r_fg_error;
  dn_r_t r_beat;
  dn_b_t b_beat;
  logic [DN_ERR_REPORTS-1:0] dropped_r;
  err_report_t [DN_ERR_REPORTS-1:0] err_r;
  logic [6:0] b_slot;
  logic [WR_IDS-1:0] b_slot_hit;
  logic [6:0] sent_slot;
  logic aw_sent_r;
  id_t aw_sent_id_r;

  // Register responses, dropping all of them in the quiet period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid && !i_quiet;
      b_valid_r <= i_bvalid && !i_quiet;
    end
  end

  // Look the ID's outstanding flag and class up as the beat is registered, with this cycle's
  // updates of the flag, so the registered beat is routed from flops
  always_comb begin
    r_busy_nxt = rd_busy_r[i_rid];
    if (r_hit && r_last_r && (r_id_r == i_rid)) r_busy_nxt = 1'b0;
    if (i_ar_sent && (i_ar_sent_id == i_rid)) r_busy_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      r_id_r <= i_rid;
      r_data_r <= i_rdata;
      r_resp_r <= i_rresp;
      r_last_r <= i_rlast;
      r_busy_r <= r_busy_nxt;
      r_class_r <= dn_rd_class(i_rid);
    end
    if (i_bvalid) begin
      b_id_r   <= i_bid;
      b_resp_r <= i_bresp;
    end
  end

  // Read context per ID, looked up with the incoming ID so it lines up with the R register
  imc_ram_1r1w #(
    .WIDTH($bits(rd_entry_t)),
    .DEPTH(IDS)
  ) u_rd_table (
    .i_clk(i_clk),
    .i_re(i_rvalid),
    .i_raddr(i_rid),
    .o_rdata(r_entry),
    .i_we(i_rd_grant_valid),
    .i_waddr(i_rd_grant.id),
    .i_wdata({i_rd_grant.ctx, i_rd_grant.addr})
  );

  // Match responses
  assign r_class = r_class_r;
  assign b_class = dn_wr_class(b_id_r);
  assign b_slot = b_id_r[6:0];
  assign sent_slot = aw_sent_id_r[6:0];
  assign r_hit = r_valid_r && r_busy_r && (r_class != DNC_NONE);
  assign r_drop = r_valid_r && !r_hit;
  assign b_hit = b_valid_r && b_id_r[ID_W-1] && (wr_count_r[b_slot] != '0) && (b_class != DNC_NONE);
  assign b_drop = b_valid_r && !b_hit;
  assign r_fg_error = r_hit && r_resp_r[1]
                      && ((r_class == DNC_FG_READ) || (r_class == DNC_RMW_READ));

  // Route read data by ID class
  always_comb begin
    r_beat.id = r_id_r;
    r_beat.data = r_data_r;
    r_beat.resp = r_resp_r;
    r_beat.last = r_last_r;
    r_beat.ctx = r_entry.ctx;
    o_dec_valid = 1'b0;
    o_fill_r_valid = 1'b0;
    o_ring_r_valid = 1'b0;
    case (r_class)
      DNC_FG_READ, DNC_RMW_READ, DNC_MIG: o_dec_valid = r_hit;
      DNC_META: o_fill_r_valid = r_hit;
      DNC_RING: o_ring_r_valid = r_hit;
      default: ;
    endcase
  end

  assign o_dec = r_beat;
  assign o_fill_r = r_beat;
  assign o_ring_r = r_beat;

  // Route write responses by ID class
  always_comb begin
    b_beat.id = b_id_r;
    b_beat.resp = b_resp_r;
    o_meta_b_valid = 1'b0;
    o_ring_b_valid = 1'b0;
    o_mig_b_valid = 1'b0;
    case (b_class)
      DNC_FG_WRITE, DNC_META: o_meta_b_valid = b_hit;
      DNC_RING: o_ring_b_valid = b_hit;
      DNC_MIG: o_mig_b_valid = b_hit;
      default: ;
    endcase
  end

  assign o_meta_b = b_beat;
  assign o_ring_b = b_beat;
  assign o_mig_b  = b_beat;

  // A read is outstanding from its AR handshake to its last beat. A response that arrives
  // before the handshake matches nothing, even when its request already waits in AR.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= '0;
    end else begin
      if (r_hit && r_last_r) rd_busy_r[r_id_r] <= 1'b0;
      if (i_ar_sent) rd_busy_r[i_ar_sent_id] <= 1'b1;
    end
  end

  // Register AW handshakes before counting them. A B follows its AW by at least a cycle and is
  // registered itself, so the later count is still in time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_sent_r <= 1'b0;
    else aw_sent_r <= i_aw_sent;
  end

  always_ff @(posedge i_clk) begin
    aw_sent_id_r <= i_aw_sent_id;
  end

  // Match a write response against the count of its own slot, which is the count that b_hit
  // selects, so the count update does not wait for the select over every ID
  always_comb begin
    for (int slot = 0; slot < WR_IDS; slot++) begin
      b_slot_hit[slot] = b_valid_r && b_id_r[ID_W-1] && (b_slot == 7'(slot))
                         && (wr_count_r[slot] != '0) && (b_class != DNC_NONE);
    end
  end

  // Count writes outstanding per ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_count_r <= '0;
    end else begin
      for (int slot = 0; slot < WR_IDS; slot++) begin
        case ({
          aw_sent_r && (sent_slot == 7'(slot)), b_slot_hit[slot]
        })
          2'b10:   wr_count_r[slot] <= wr_count_r[slot] + 1'b1;
          2'b01:   wr_count_r[slot] <= wr_count_r[slot] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Report every foreground read error and every dropped response, one channel per report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
      err_r <= '0;
    end else begin
      dropped_r[DN_REPORT_R] <= r_drop;
      dropped_r[DN_REPORT_B] <= b_drop;
      err_r <= '0;
      if (r_fg_error) begin
        err_r[DN_REPORT_R].valid <= 1'b1;
        err_r[DN_REPORT_R].kind  <= ERR_FG_READ;
        err_r[DN_REPORT_R].addr  <= r_entry.addr;
      end else if (r_drop) begin
        err_r[DN_REPORT_R].valid <= 1'b1;
        err_r[DN_REPORT_R].kind  <= ERR_UNMATCHED;
      end
      if (b_drop) begin
        err_r[DN_REPORT_B].valid <= 1'b1;
        err_r[DN_REPORT_B].kind  <= ERR_UNMATCHED;
      end
    end
  end

  assign o_dropped = dropped_r;
  assign o_err = err_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_rd_id_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_grant_valid |-> !rd_busy_r[i_rd_grant.id] || (r_hit && r_last_r && r_id_r == i_rd_grant.id))
    else $error("read ID %0h reused while outstanding", i_rd_grant.id);
  a_wr_id_upper: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_sent |-> i_aw_sent_id[ID_W-1] && dn_wr_class(i_aw_sent_id) != DNC_NONE)
    else $error("write ID %0h outside the write ID map", i_aw_sent_id);
  a_rd_class: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_grant_valid |-> dn_rd_class(i_rd_grant.id) != DNC_NONE)
    else $error("read ID %0h outside the read ID map", i_rd_grant.id);
  a_wr_count_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_sent_r |-> wr_count_r[sent_slot] != '1)
    else $error("write ID %0h count overflow", aw_sent_id_r);
  a_r_routed_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_valid || o_fill_r_valid || o_ring_r_valid |-> rd_busy_r[r_id_r])
    else $error("read response routed to an idle ID %0h", r_id_r);
  a_b_routed_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meta_b_valid || o_ring_b_valid || o_mig_b_valid |-> wr_count_r[b_slot] != '0)
    else $error("write response routed to an idle ID %0h", b_id_r);
  a_r_one_route: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_dec_valid, o_fill_r_valid, o_ring_r_valid}))
    else $error("read response routed twice");
  a_b_one_route: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_meta_b_valid, o_ring_b_valid, o_mig_b_valid}))
    else $error("write response routed twice");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_r_drop_reported: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && r_drop |=> o_dropped[DN_REPORT_R] && o_err[DN_REPORT_R].valid
               && o_err[DN_REPORT_R].kind == ERR_UNMATCHED)
    else $error("unmatched read beat not counted and reported");
  a_b_drop_reported: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && b_drop |=> o_dropped[DN_REPORT_B] && o_err[DN_REPORT_B].valid
               && o_err[DN_REPORT_B].kind == ERR_UNMATCHED)
    else $error("unmatched write response not counted and reported");
  a_fg_error_reported: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && r_fg_error |=> o_err[DN_REPORT_R].valid && o_err[DN_REPORT_R].kind == ERR_FG_READ)
    else $error("foreground read error not reported");
`endif
  // verilog_format: on

endmodule
