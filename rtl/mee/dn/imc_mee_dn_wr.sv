// Downstream write channel: arbitration, signing, AW and W, and B routing

module imc_mee_dn_wr
  import imc_mee_pkg::*;
#(
  parameter int unsigned SOURCES = 4,
  parameter int unsigned DEPTH   = 8,
  parameter int unsigned SLOTS   = 128
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [2:0] i_share,
  input logic i_lockdown,
  input logic [HASH_POWERS-1:0][MAC_W-1:0] i_hash_pow,

  // Write requests and answers
  input logic [SOURCES-1:0] i_wr_valid,
  // Lines are 64-byte aligned, so the low address bits of a request are not used
  // verilator lint_off UNUSEDSIGNAL
  input dn_wr_req_t [SOURCES-1:0] i_wr,
  // verilator lint_on UNUSEDSIGNAL
  output logic [SOURCES-1:0] o_wr_ready,
  output logic o_sig_valid,
  output dn_sig_t o_sig,
  output logic o_b_valid,
  output dn_b_t o_b,

  // AXI4 write channels
  output logic o_awvalid,
  output id_t o_awid,
  output addr_t o_awaddr,
  input logic i_awready,
  output logic o_wvalid,
  output data_t o_wdata,
  output strb_t o_wstrb,
  input logic i_wready,
  input id_t i_bid,
  input logic [1:0] i_bresp,
  input logic i_bvalid,

  output logic o_idle
);

  localparam int unsigned RESERVE_W = $clog2(DEPTH + 1);

  // Routing bits carried through the sign unit
  typedef struct packed {
    dn_src_e src;
    req_tag_t tag;
    logic data;
    strb_t strb;
    line_addr_t line;
  } user_t;

  typedef struct packed {
    dn_src_e  src;
    req_tag_t tag;
  } owner_t;

  typedef struct packed {
    line_addr_t line;
    owner_t owner;
  } aw_entry_t;

  // Grant and sign
  logic [SOURCES-1:0] grant;
  logic take;
  dn_wr_req_t pick;
  dn_src_e pick_src;
  user_t pick_user;
  logic [RESERVE_W-1:0] reserved_r;
  logic signed_valid;
  data_t signed_data;
  mac_t signed_mac;
  user_t signed_user;

  // Queues to AW and W
  aw_entry_t aw_head;
  aw_entry_t aw_out;
  aw_entry_t hold_r;
  logic hold_valid_r;
  logic head_offer;
  logic park;
  data_t w_head;
  strb_t w_strb;
  logic aw_empty;
  logic aw_full;
  logic w_empty;
  logic w_full;
  logic side_empty;
  logic side_full;
  logic aw_take;
  logic w_take;
  logic w_pop;
  logic aw_pop;
  logic drain;
  logic discard;
  logic slot_left;
  logic aw_held_r;
  logic [RESERVE_W-1:0] aw_ahead_r;
  logic [RESERVE_W-1:0] aw_count;
  logic [RESERVE_W-1:0] w_count;
  logic [RESERVE_W-1:0] unused_side_count;

  // B responses
  logic dram_b_valid;
  dn_b_t dram_b;
  logic b_valid_r;
  dn_b_t b_r;
  logic ids_idle;

  // Grant while the queues keep room for every beat in the sign unit
  imc_mee_dn_arb #(
    .SOURCES(SOURCES)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_share(i_share),
    .i_enable(reserved_r < RESERVE_W'(DEPTH)),
    .i_valid(i_wr_valid),
    .o_grant(grant)
  );

  assign o_wr_ready = grant;
  assign take = grant != '0;

  // Select the granted request
  always_comb begin
    pick = i_wr[0];
    pick_src = DN_SRC_UP;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        pick = i_wr[source];
        pick_src = dn_src_e'(source);
      end
    end
  end

  // Only plaintext writes keep their strobes
  always_comb begin
    pick_user.src  = pick_src;
    pick_user.tag  = pick.tag;
    pick_user.data = pick.kind == DN_DATA;
    pick_user.strb = (pick.kind == DN_PLAIN) ? pick.strb : '1;
    pick_user.line = pick.addr[ADDR_W-1:6];
  end

  imc_mee_hash_sign #(
    .USER_W($bits(user_t))
  ) u_sign (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hash_pow(i_hash_pow),
    .i_valid(take),
    .i_kind(pick.kind),
    .i_data(pick.data),
    .i_mask(pick.mask),
    .i_user(pick_user),
    .o_valid(signed_valid),
    .o_data(signed_data),
    .o_mac(signed_mac),
    .o_user(signed_user)
  );

  // Data tags go back as soon as they are known, well before the B
  assign o_sig_valid = signed_valid && signed_user.data;

  always_comb begin
    o_sig.src = signed_user.src;
    o_sig.tag = signed_user.tag;
    o_sig.mac = signed_mac;
  end

  // Signed beats queue for AW and W. The strobes sit beside the W data, which keeps each
  // queue within the size of a flop array.
  imc_fifo #(
    .WIDTH($bits(aw_entry_t)),
    .DEPTH(DEPTH)
  ) u_aw_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (signed_valid),
    .i_data ({signed_user.line, signed_user.src, signed_user.tag}),
    .o_full (aw_full),
    .i_pop  (aw_pop),
    .o_data (aw_head),
    .o_empty(aw_empty),
    .o_count(aw_count)
  );

  imc_fifo #(
    .WIDTH(DATA_W),
    .DEPTH(DEPTH)
  ) u_w_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (signed_valid),
    .i_data (signed_data),
    .o_full (w_full),
    .i_pop  (w_pop),
    .o_data (w_head),
    .o_empty(w_empty),
    .o_count(w_count)
  );

  imc_fifo #(
    .WIDTH(STRB_W),
    .DEPTH(DEPTH)
  ) u_side_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (signed_valid),
    .i_data (signed_user.strb),
    .o_full (side_full),
    .i_pop  (w_pop),
    .o_data (w_strb),
    .o_empty(side_empty),
    .o_count(unused_side_count)
  );

  // AW needs a write slot; W follows its AW by at least a cycle
  // After lockdown no new AW is offered, but one already offered stays valid until it is
  // taken, and the W of every AW that has left is still sent.
  assign head_offer = !hold_valid_r && !aw_empty && slot_left && (!i_lockdown || aw_held_r);
  assign o_awvalid = hold_valid_r || head_offer;
  assign aw_out = hold_valid_r ? hold_r : aw_head;
  assign o_awid = aw_out.line[ID_W-1:0];
  assign o_awaddr = {aw_out.line, 6'd0};
  assign aw_take = o_awvalid && i_awready;

  assign o_wvalid = !w_empty && aw_ahead_r != '0;
  assign o_wdata = w_head;
  assign o_wstrb = w_strb;
  assign w_take = o_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
    end else begin
      aw_held_r <= head_offer && !i_awready && !i_lockdown;
    end
  end

  // Park an AW still waiting at lockdown outside the queue, so the writes behind it can be
  // answered while it waits to be taken
  assign park = i_lockdown && head_offer && !i_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (park) begin
      hold_valid_r <= 1'b1;
    end else if (i_awready) begin
      hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park) hold_r <= aw_head;
  end

  // After lockdown, answer the oldest write whose AW was never offered, marked unsent, one in
  // each cycle the B port is free. Its W beat stays queued behind those of the AWs that left
  // and is dropped when it reaches the head, which is when no AW is ahead or parked and the W
  // queue is the longer one.
  assign drain   = i_lockdown && !aw_empty && !head_offer && !dram_b_valid;
  assign discard = i_lockdown && aw_ahead_r == '0 && !hold_valid_r && w_count > aw_count;
  assign w_pop   = w_take || discard;
  assign aw_pop  = (head_offer && i_awready) || drain || park;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ahead_r <= '0;
    end else if (aw_take && !w_pop) begin
      aw_ahead_r <= aw_ahead_r + 1'b1;
    end else if (w_pop && !aw_take && aw_ahead_r != '0) begin
      aw_ahead_r <= aw_ahead_r - 1'b1;
    end
  end

  // Entries granted and not yet taken from the W queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else if (take && !w_pop) begin
      reserved_r <= reserved_r + 1'b1;
    end else if (w_pop && !take) begin
      reserved_r <= reserved_r - 1'b1;
    end
  end

  // Route each B to the oldest write of its AWID
  imc_mee_dn_wr_ids #(
    .SLOTS(SLOTS)
  ) u_ids (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_slot_left(slot_left),
    .i_aw_take(aw_take),
    .i_aw_id(o_awid),
    .i_aw_src(aw_out.owner.src),
    .i_aw_tag(aw_out.owner.tag),
    .i_bvalid(i_bvalid),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .o_b_valid(dram_b_valid),
    .o_b(dram_b),
    .o_idle(ids_idle)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= dram_b_valid || drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dram_b_valid) b_r <= dram_b;
    else if (drain)
      b_r <= '{src: aw_head.owner.src, tag: aw_head.owner.tag, error: 1'b0, unsent: 1'b1};
  end

  assign o_b_valid = b_valid_r;
  assign o_b = b_r;

  assign o_idle = reserved_r == '0 && ids_idle && !b_valid_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_aw_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    signed_valid |-> !aw_full && !w_full && !side_full)
    else $error("signed beat with no room in the queues");
  a_queues_paired: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_empty == side_empty)
    else $error("W queue and its side queue out of step");
  a_w_after_aw: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid |-> aw_ahead_r != '0)
    else $error("W offered before its AW");
  a_locked_no_new_aw: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lockdown && o_awvalid |-> aw_held_r || hold_valid_r)
    else $error("new AW offered after lockdown");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_awvalid && !i_awready |=> o_awvalid && $stable({o_awid, o_awaddr}))
    else $error("AW changed while stalled");
  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_wvalid && !i_wready |=> o_wvalid && $stable({o_wdata, o_wstrb}))
    else $error("W changed while stalled");
  a_park_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r |-> slot_left && i_lockdown)
    else $error("parked AW without a write slot or outside lockdown");
  a_discard_unsent: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    discard |-> !w_empty && !o_wvalid)
    else $error("W beat dropped with its AW sent");
  a_unsent_locked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_b_valid && o_b.unsent |-> i_lockdown && !o_b.error)
    else $error("write answered as unsent outside lockdown or as a DRAM error");
`endif
  // verilog_format: on

endmodule
