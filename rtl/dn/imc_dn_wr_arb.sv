// Downstream write arbiter with AW and W registers

module imc_dn_wr_arb
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_quiet,
  input logic [3:0] i_mig_share,
  input logic i_fg_valid,
  input dn_w_t i_fg,
  output logic o_fg_ready,
  input logic i_wb_valid,
  input dn_w_t i_wb,
  output logic o_wb_ready,
  input logic i_ring_valid,
  input dn_w_t i_ring,
  output logic o_ring_ready,
  input logic i_mig_valid,
  input dn_w_t i_mig,
  output logic o_mig_ready,
  output logic o_awvalid,
  output id_t o_awid,
  output addr_t o_awaddr,
  output logic [7:0] o_awlen,
  input logic i_awready,
  output logic o_wvalid,
  output data_t o_wdata,
  output strb_t o_wstrb,
  output logic o_wlast,
  input logic i_wready
);

  typedef enum logic [1:0] {
    SRC_FG_WRITE = 2'd0,
    SRC_WRITE_BACK = 2'd1,
    SRC_RING = 2'd2,
    SRC_MIGRATION = 2'd3
  } source_e;

  logic aw_valid_r;
  id_t aw_id_r;
  addr_t aw_addr_r;
  logic [0:0] aw_len_r;
  logic w_valid_r;
  data_t w_data_r;
  strb_t w_strb_r;
  logic w_last_r;
  logic burst_r;
  source_e owner_r;
  logic ring_turn_r;
  logic w_free;
  logic aw_free;
  logic can_start;
  logic high_waiting;
  logic mig_first;
  logic wb_take;
  logic ring_take;
  logic fg_take;
  logic mig_take;
  logic take;
  logic start;
  logic wb_first;
  logic ring_first;
  logic fg_first;
  logic mig_pick;
  source_e pick_source;
  dn_w_t pick;

  // A new request needs room for both its address and its first beat
  assign w_free = !w_valid_r || i_wready;
  assign aw_free = !aw_valid_r || i_awready;
  assign can_start = !i_quiet && !burst_r && w_free && aw_free;
  assign high_waiting = i_wb_valid || i_ring_valid;

  // Write-backs and ring writes first, and a started burst keeps its grant
  always_comb begin
    o_wb_ready   = can_start && (!i_ring_valid || !ring_turn_r);
    o_ring_ready = can_start && (!i_wb_valid || ring_turn_r);
    o_fg_ready   = can_start && !high_waiting && (!i_mig_valid || !mig_first);
    o_mig_ready  = can_start && !high_waiting && (!i_fg_valid || mig_first);
    if (burst_r) begin
      case (owner_r)
        SRC_FG_WRITE: o_fg_ready = w_free;
        SRC_WRITE_BACK: o_wb_ready = w_free;
        SRC_RING: o_ring_ready = w_free;
        default: o_mig_ready = w_free;
      endcase
    end
  end

  assign wb_take = i_wb_valid && o_wb_ready;
  assign ring_take = i_ring_valid && o_ring_ready;
  assign fg_take = i_fg_valid && o_fg_ready;
  assign mig_take = i_mig_valid && o_mig_ready;
  assign take = wb_take || ring_take || fg_take || mig_take;
  assign start = take && !burst_r;

  // Select the beat that would be granted from the valids and turns alone. The ports' readies
  // only decide whether it is taken, so they stay off the select of the wide payload.
  assign wb_first = i_wb_valid && (!i_ring_valid || !ring_turn_r);
  assign ring_first = i_ring_valid && (!i_wb_valid || ring_turn_r);
  assign fg_first = i_fg_valid && !high_waiting && (!i_mig_valid || !mig_first);
  assign mig_pick = !wb_first && !ring_first && !fg_first;

  always_comb begin
    if (burst_r) pick_source = owner_r;
    else if (wb_first) pick_source = SRC_WRITE_BACK;
    else if (ring_first) pick_source = SRC_RING;
    else if (mig_pick) pick_source = SRC_MIGRATION;
    else pick_source = SRC_FG_WRITE;
    case (pick_source)
      SRC_WRITE_BACK: pick = i_wb;
      SRC_RING: pick = i_ring;
      SRC_MIGRATION: pick = i_mig;
      default: pick = i_fg;
    endcase
  end

  imc_dn_share u_share (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mig_share(i_mig_share),
    .i_fg_valid(i_fg_valid),
    .i_fg_take(fg_take && !burst_r),
    .i_mig_take(mig_take && !burst_r),
    .o_mig_first(mig_first)
  );

  // Output valids, burst ownership and the high-priority turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r <= 1'b0;
      burst_r <= 1'b0;
      owner_r <= SRC_FG_WRITE;
      ring_turn_r <= 1'b0;
    end else begin
      if (start) aw_valid_r <= 1'b1;
      else if (i_awready) aw_valid_r <= 1'b0;
      if (take) w_valid_r <= 1'b1;
      else if (i_wready) w_valid_r <= 1'b0;
      if (take) begin
        burst_r <= !pick.last;
        owner_r <= pick_source;
      end
      if (wb_take && !burst_r && i_ring_valid) ring_turn_r <= 1'b1;
      else if (ring_take && !burst_r && i_wb_valid) ring_turn_r <= 1'b0;
    end
  end

  // Load the payload registers whenever they are free, so their enables follow the ports alone.
  // A load without a grant leaves its valid low.
  always_ff @(posedge i_clk) begin
    if (aw_free) begin
      aw_id_r   <= pick.id;
      aw_addr_r <= pick.addr;
      aw_len_r  <= pick.len;
    end
    if (w_free) begin
      w_data_r <= pick.data;
      w_strb_r <= pick.strb;
      w_last_r <= pick.last;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid = aw_id_r;
  assign o_awaddr = aw_addr_r;
  assign o_awlen = 8'(aw_len_r);
  assign o_wvalid = w_valid_r;
  assign o_wdata = w_data_r;
  assign o_wstrb = w_strb_r;
  assign o_wlast = w_last_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({wb_take, ring_take, fg_take, mig_take}))
    else $error("two write requesters granted");
  a_quiet_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quiet |-> !take)
    else $error("write granted during the quiet period");
  a_pick_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (pick_source == SRC_WRITE_BACK && wb_take) || (pick_source == SRC_RING && ring_take)
             || (pick_source == SRC_MIGRATION && mig_take) || (pick_source == SRC_FG_WRITE && fg_take))
    else $error("payload select differs from the grant");
  a_burst_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && burst_r |-> pick_source == owner_r)
    else $error("burst beat from another requester");
  a_strobe_set: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> pick.strb != '0)
    else $error("write beat without a strobe");
  a_second_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && burst_r |-> pick.last)
    else $error("write burst longer than two beats");
  a_first_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> pick.last == (pick.len == 1'b0))
    else $error("first beat last flag does not match its length");
`endif
  // verilog_format: on

endmodule
