// Downstream read channel: arbitration, read IDs and verified answers

module imc_mee_dn_rd
  import imc_mee_pkg::*;
#(
  parameter int unsigned SOURCES = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [2:0] i_share,
  input logic [HASH_POWERS-1:0][MAC_W-1:0] i_hash_pow,

  // Read requests and answers
  input logic [SOURCES-1:0] i_rd_valid,
  // Lines are 64-byte aligned, so the low address bits of a request are not used
  // verilator lint_off UNUSEDSIGNAL
  input dn_rd_req_t [SOURCES-1:0] i_rd,
  // verilator lint_on UNUSEDSIGNAL
  output logic [SOURCES-1:0] o_rd_ready,
  output logic o_early_valid,
  output dn_early_t o_early,
  output logic o_rsp_valid,
  output dn_rd_rsp_t o_rsp,

  // AXI4 read channels
  output logic o_arvalid,
  output id_t o_arid,
  output addr_t o_araddr,
  input logic i_arready,
  input id_t i_rid,
  input data_t i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rvalid,

  output logic o_idle
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned COUNT_W = ID_W + 1;
  localparam int unsigned SRC_W = $bits(dn_src_e);
  localparam int unsigned USER_W = SRC_W + REQ_TAG_W + 1;
  localparam int unsigned AR_W = ID_W + LINE_ADDR_W;

  // Owner of a read ID
  typedef struct packed {
    dn_src_e  src;
    req_tag_t tag;
    dn_kind_e kind;
  } owner_t;

  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
    logic error;
  } user_t;

  // Grant and ID allocation
  logic [SOURCES-1:0] grant;
  logic take;
  dn_rd_req_t pick;
  dn_src_e pick_src;
  logic ar_ready;
  logic [COUNT_W-1:0] fresh_r;
  logic fresh_left;
  logic free_empty;
  logic free_full;
  id_t free_head;
  id_t new_id;
  logic id_left;
  logic [COUNT_W-1:0] in_flight_r;
  owner_t owner_r[IDS];
  logic [COUNT_W-1:0] unused_free_count;

  // Response pipeline
  logic r_valid_r;
  id_t r_id_r;
  data_t r_data_r;
  logic r_error_r;
  owner_t r_owner;
  user_t r_user;
  logic early_valid_r;
  dn_early_t early_r;
  logic hash_valid;
  data_t hash_data;
  mac_t hash;
  user_t hash_user;
  logic [AR_W-1:0] ar_data;
  logic [AR_W-1:0] ar_out;

  // Read IDs never used since reset come from a counter, freed ones from a FIFO
  assign fresh_left = !fresh_r[ID_W];
  assign new_id = fresh_left ? fresh_r[ID_W-1:0] : free_head;
  assign id_left = fresh_left || !free_empty;

  imc_mee_dn_arb #(
    .SOURCES(SOURCES)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_share(i_share),
    .i_enable(id_left && ar_ready),
    .i_valid(i_rd_valid),
    .o_grant(grant)
  );

  assign o_rd_ready = grant;
  assign take = grant != '0;

  // Select the granted request
  always_comb begin
    pick = i_rd[0];
    pick_src = DN_SRC_UP;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        pick = i_rd[source];
        pick_src = dn_src_e'(source);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (take && fresh_left) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  imc_fifo #(
    .WIDTH(ID_W),
    .DEPTH(IDS)
  ) u_free (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (r_valid_r),
    .i_data (r_id_r),
    .o_full (free_full),
    .i_pop  (take && !fresh_left),
    .o_data (free_head),
    .o_empty(free_empty),
    .o_count(unused_free_count)
  );

  // Owner table, written at the grant and read when the answer arrives
  always_ff @(posedge i_clk) begin
    if (take) owner_r[new_id] <= '{src: pick_src, tag: pick.tag, kind: pick.kind};
  end

  // AR through a skid buffer, so ready to the sources comes from flops
  assign ar_data = {new_id, pick.addr[ADDR_W-1:6]};

  imc_skid #(
    .WIDTH(AR_W)
  ) u_ar (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(take),
    .i_data (ar_data),
    .o_ready(ar_ready),
    .o_valid(o_arvalid),
    .o_data (ar_out),
    .i_ready(i_arready)
  );

  assign o_arid   = ar_out[AR_W-1-:ID_W];
  assign o_araddr = {ar_out[LINE_ADDR_W-1:0], 6'd0};

  // Register the R beat, then look up its owner and hash it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      r_id_r <= i_rid;
      r_data_r <= i_rdata;
      r_error_r <= i_rresp != 2'b00;
    end
  end

  assign r_owner = owner_r[r_id_r];
  assign r_user  = '{src: r_owner.src, tag: r_owner.tag, error: r_error_r};

  imc_mee_hash_verify #(
    .USER_W(USER_W)
  ) u_verify (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hash_pow(i_hash_pow),
    .i_valid(r_valid_r),
    .i_kind(r_owner.kind),
    .i_data(r_data_r),
    .i_user(r_user),
    .o_valid(hash_valid),
    .o_data(hash_data),
    .o_hash(hash),
    .o_user(hash_user)
  );

  // The early notice leaves one stage into the hash, RD_EARLY cycles before the answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_valid_r <= 1'b0;
    end else begin
      early_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) early_r <= '{src: r_owner.src, tag: r_owner.tag};
  end

  assign o_early_valid = early_valid_r;
  assign o_early = early_r;
  assign o_rsp_valid = hash_valid;

  always_comb begin
    o_rsp.src   = hash_user.src;
    o_rsp.tag   = hash_user.tag;
    o_rsp.data  = hash_data;
    o_rsp.hash  = hash;
    o_rsp.error = hash_user.error;
  end

  // Reads granted and not yet answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else if (take && !hash_valid) begin
      in_flight_r <= in_flight_r + 1'b1;
    end else if (hash_valid && !take) begin
      in_flight_r <= in_flight_r - 1'b1;
    end
  end

  assign o_idle = in_flight_r == '0;

  // verilog_format: off
`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_early_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_early_valid |-> ##RD_EARLY o_rsp_valid && o_rsp.src == $past(o_early.src, RD_EARLY)
                                   && o_rsp.tag == $past(o_early.tag, RD_EARLY))
    else $error("early notice not followed by its answer RD_EARLY cycles later");
  a_rsp_noticed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> $past(o_early_valid, RD_EARLY))
    else $error("answer without an early notice");
  a_free_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> !free_full)
    else $error("read ID freed twice");
  a_in_flight_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight_r <= COUNT_W'(IDS))
    else $error("more reads in flight than IDs");

  // Every R beat answers a read ID in use, and no ID is handed out twice
  logic id_used_r[IDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (id_used_r[id]) id_used_r[id] <= 1'b0;
    end else begin
      if (i_rvalid) begin
        a_r_known: assert (id_used_r[i_rid])
          else $error("R beat for read ID %0d that is not in use", i_rid);
        id_used_r[i_rid] <= 1'b0;
      end
      if (take) begin
        a_id_free: assert (!id_used_r[new_id])
          else $error("read ID %0d handed out while in use", new_id);
        id_used_r[new_id] <= 1'b1;
      end
    end
  end
`endif
  // verilog_format: on

endmodule
