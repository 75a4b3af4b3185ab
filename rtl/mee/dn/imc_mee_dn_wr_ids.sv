// Write slots in AWID order, for routing B responses

module imc_mee_dn_wr_ids
  import imc_mee_pkg::*;
#(
  parameter int unsigned SLOTS = 128
) (
  input logic i_clk,
  input logic i_rst_n,

  // Writes sent on AW
  output logic o_slot_left,
  input logic i_aw_take,
  input id_t i_aw_id,
  input dn_src_e i_aw_src,
  input req_tag_t i_aw_tag,

  // B responses and their owners, a cycle later
  input logic i_bvalid,
  input id_t i_bid,
  input logic [1:0] i_bresp,
  output logic o_b_valid,
  output dn_b_t o_b,

  output logic o_idle
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = SLOT_W + 1;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    dn_src_e  src;
    req_tag_t tag;
  } owner_t;

  // Slots, each linked to the next write of its AWID
  owner_t owner_r[SLOTS];
  slot_t next_r[SLOTS];
  logic [COUNT_W-1:0] fresh_r;
  logic fresh_left;
  logic free_empty;
  logic free_full;
  slot_t free_head;
  slot_t new_slot;
  logic [COUNT_W-1:0] in_use_r;
  logic [COUNT_W-1:0] unused_free_count;

  // Oldest and newest slot of each AWID
  slot_t head_r[IDS];
  slot_t tail_r[IDS];
  logic [IDS-1:0] occupied_r;

  // B stage
  logic b_valid_r;
  id_t b_id_r;
  logic b_error_r;
  slot_t b_slot;
  logic b_last;
  logic b_empties;

  // Slots never used since reset come from a counter, freed ones from a FIFO
  assign fresh_left = fresh_r < COUNT_W'(SLOTS);
  assign new_slot = fresh_left ? SLOT_W'(fresh_r) : free_head;
  assign o_slot_left = fresh_left || !free_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (i_aw_take && fresh_left) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  imc_fifo #(
    .WIDTH(SLOT_W),
    .DEPTH(SLOTS)
  ) u_free (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (b_valid_r),
    .i_data (b_slot),
    .o_full (free_full),
    .i_pop  (i_aw_take && !fresh_left),
    .o_data (free_head),
    .o_empty(free_empty),
    .o_count(unused_free_count)
  );

  // Register the B, then take the oldest write of its AWID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid) begin
      b_id_r <= i_bid;
      b_error_r <= i_bresp != 2'b00;
    end
  end

  assign b_slot = head_r[b_id_r];
  assign b_last = b_slot == tail_r[b_id_r];
  assign b_empties = b_valid_r && b_last;

  assign o_b_valid = b_valid_r;

  always_comb begin
    o_b.src = owner_r[b_slot].src;
    o_b.tag = owner_r[b_slot].tag;
    o_b.error = b_error_r;
    o_b.unsent = 1'b0;
  end

  // Owner and link of a new slot
  always_ff @(posedge i_clk) begin
    if (i_aw_take) begin
      owner_r[new_slot] <= '{src: i_aw_src, tag: i_aw_tag};
      if (occupied_r[i_aw_id] && !(b_empties && b_id_r == i_aw_id)) begin
        next_r[tail_r[i_aw_id]] <= new_slot;
      end
    end
  end

  // Lists of AWIDs. An AW appended to a list that its own B empties in the
  // same cycle starts the list afresh, so the AW update comes last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
    end else begin
      if (b_empties) occupied_r[b_id_r] <= 1'b0;
      if (i_aw_take) occupied_r[i_aw_id] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r && !b_last) head_r[b_id_r] <= next_r[b_slot];
    if (i_aw_take) begin
      tail_r[i_aw_id] <= new_slot;
      if (!occupied_r[i_aw_id] || (b_empties && b_id_r == i_aw_id)) begin
        head_r[i_aw_id] <= new_slot;
      end
    end
  end

  // Slots in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else if (i_aw_take && !b_valid_r) begin
      in_use_r <= in_use_r + 1'b1;
    end else if (b_valid_r && !i_aw_take) begin
      in_use_r <= in_use_r - 1'b1;
    end
  end

  assign o_idle = in_use_r == '0;

  // verilog_format: off
`ifndef SYNTHESIS
  a_aw_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_take |-> o_slot_left)
    else $error("AW sent without a free write slot");
  a_b_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> occupied_r[b_id_r])
    else $error("B for AWID %0d with no write in flight", b_id_r);
  a_free_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> !free_full)
    else $error("write slot freed twice");
  a_in_use_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_use_r <= COUNT_W'(SLOTS))
    else $error("more writes in flight than slots");
`endif
  // verilog_format: on

endmodule
