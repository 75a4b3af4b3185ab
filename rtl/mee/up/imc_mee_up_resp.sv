// R and B channels in AXI order

module imc_mee_up_resp
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS),
  localparam int unsigned RD_W = $clog2(READ_TRACKERS),
  localparam int unsigned WR_W = $clog2(WRITE_TRACKERS),
  localparam int unsigned POS_W = 7
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_lockdown,

  // Records in acceptance order
  input logic i_r_push,
  input logic [ID_W-1:0] i_r_id,
  input logic [RD_W-1:0] i_r_index,
  input logic [7:0] i_r_beats,
  input logic i_r_last,
  output logic o_r_full,
  input logic i_b_push,
  input logic [ID_W-1:0] i_b_id,
  input logic i_b_last,
  output logic o_b_full,
  output logic [POS_W-1:0] o_b_pos,
  input logic [WRITE_TRACKERS-1:0] i_retire,
  input logic [POS_W-1:0] i_bpos[WRITE_TRACKERS],

  // Tracker results
  input logic [OPS-1:0] i_done,
  input logic [OPS-1:0] i_fail,
  input logic [OPS-1:0] i_zero,
  input logic [OPS-1:0] i_bypass,
  input logic [OPS-1:0] i_slverr,
  input logic [OPS-1:0] i_decerr,
  input logic [OPS-1:0] i_wr_error,
  output logic o_rd_answer,
  output logic [SLOT_W-1:0] o_rd_answer_slot,
  output logic o_wr_answer,
  output logic [SLOT_W-1:0] o_wr_answer_slot,

  // Read data
  output logic o_ram_read,
  output logic [RD_W-1:0] o_ram_index,
  output logic o_ram_hold,
  input logic i_ram_busy,
  input data_t i_ram_data,
  input logic i_fast_valid,
  input logic [RD_W-1:0] i_fast_index,
  input data_t i_fast_data,

  output logic [ID_W-1:0] o_rid,
  output data_t o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast,
  output logic o_rvalid,
  input logic i_rready,
  output logic [ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,
  output logic o_bvalid,
  input logic i_bready,

  output logic o_evt_read,
  output logic o_evt_write,
  output logic o_evt_bypass
);

  localparam int unsigned DEPTH = 1 << POS_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned R_W = ID_W + RD_W + 8 + 1;
  localparam int unsigned B_W = ID_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned EVT_W = 8;

  // Tracker results padded to a power of two for indexing by slot
  localparam int unsigned SLOTS = 1 << SLOT_W;
  logic [SLOTS-1:0] done_pad;
  logic [SLOTS-1:0] fail_pad;
  logic [SLOTS-1:0] zero_pad;
  logic [SLOTS-1:0] bypass_pad;
  logic [SLOTS-1:0] wr_error_pad;
  logic [SLOTS-1:0] slverr_pad;
  logic [SLOTS-1:0] decerr_pad;

  assign done_pad = SLOTS'(i_done);
  assign fail_pad = SLOTS'(i_fail);
  assign zero_pad = SLOTS'(i_zero);
  assign bypass_pad = SLOTS'(i_bypass);
  assign wr_error_pad = SLOTS'(i_wr_error);
  assign slverr_pad = SLOTS'(i_slverr);
  assign decerr_pad = SLOTS'(i_decerr);

  // Read records
  logic r_empty;
  logic [R_W-1:0] r_rec;
  logic [ID_W-1:0] h_id;
  logic [RD_W-1:0] h_index;
  logic [7:0] h_beats;
  logic h_last;
  logic r_pop;
  logic [COUNT_W-1:0] r_count;

  // Write the record a cycle after the AR side makes it, off the burst arithmetic
  logic r_push_r;
  logic [R_W-1:0] r_new_r;
  logic r_fifo_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_push_r <= 1'b0;
    else r_push_r <= i_r_push;
  end

  always_ff @(posedge i_clk) begin
    if (i_r_push) r_new_r <= {i_r_id, i_r_index, i_r_beats, i_r_last};
  end

  assign o_r_full = (32'(r_count) + 32'(r_push_r)) >= DEPTH;

  imc_fifo #(
    .WIDTH(R_W),
    .DEPTH(DEPTH)
  ) u_r_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (r_push_r),
    .i_data (r_new_r),
    .o_full (r_fifo_full),
    .i_pop  (r_pop),
    .o_data (r_rec),
    .o_empty(r_empty),
    .o_count(r_count)
  );

  assign {h_id, h_index, h_beats, h_last} = r_rec;

  // Staged line: its record, with the data in the RAM output or zero
  logic st_valid_r;
  logic [ID_W-1:0] st_id_r;
  logic [RD_W-1:0] st_index_r;
  logic [7:0] st_beats_r;
  logic st_last_r;
  logic [1:0] st_resp_r;
  logic st_ram_r;

  // R output register, repeated for the beats of one line
  logic out_valid_r;
  logic [ID_W-1:0] out_id_r;
  data_t out_data_r;
  logic [1:0] out_resp_r;
  logic [RD_W-1:0] out_index_r;
  logic [7:0] out_beats_r;
  logic out_last_r;

  logic out_free;
  logic head_ready;
  logic head_fast;
  logic load_staged;
  logic load_fast;
  logic stage;
  logic head_fail;
  logic head_zero;
  logic [1:0] head_resp;
  logic [SLOT_W-1:0] head_slot;

  assign head_slot = SLOT_W'(h_index);
  assign out_free = !out_valid_r || (i_rready && (out_beats_r == '0));
  assign head_ready = !r_empty && done_pad[head_slot];
  assign head_fast = !r_empty && i_fast_valid && (i_fast_index == h_index) && !i_lockdown;
  assign load_staged = out_free && st_valid_r;
  assign load_fast = out_free && !st_valid_r && head_fast;
  assign stage = head_ready && !load_fast && !i_ram_busy && (!st_valid_r || load_staged);
  assign r_pop = stage || load_fast;
  assign head_fail = fail_pad[head_slot] || slverr_pad[head_slot] || i_lockdown;
  assign head_zero = head_fail || decerr_pad[head_slot] || zero_pad[head_slot];
  assign head_resp = head_fail ? RESP_SLVERR : (decerr_pad[head_slot] ? RESP_DECERR : RESP_OKAY);

  // Read the line a cycle ahead of its load
  assign o_ram_read = stage && !head_zero;
  assign o_ram_index = h_index;
  assign o_ram_hold = st_valid_r && st_ram_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= 1'b0;
    end else if (stage) begin
      st_valid_r <= 1'b1;
    end else if (load_staged) begin
      st_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage) begin
      st_id_r <= h_id;
      st_index_r <= h_index;
      st_beats_r <= h_beats;
      st_last_r <= h_last;
      st_resp_r <= head_resp;
      st_ram_r <= !head_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load_staged || load_fast) begin
      out_valid_r <= 1'b1;
    end else if (out_valid_r && i_rready && (out_beats_r == '0)) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_staged) begin
      out_id_r <= st_id_r;
      out_data_r <= (st_ram_r && !i_lockdown) ? i_ram_data : '0;
      out_resp_r <= i_lockdown ? RESP_SLVERR : st_resp_r;
      out_index_r <= st_index_r;
      out_beats_r <= st_beats_r;
      out_last_r <= st_last_r;
    end else if (load_fast) begin
      out_id_r <= h_id;
      out_data_r <= i_fast_data;
      out_resp_r <= RESP_OKAY;
      out_index_r <= h_index;
      out_beats_r <= h_beats;
      out_last_r <= h_last;
    end else if (out_valid_r && i_rready) begin
      out_beats_r <= out_beats_r - 8'd1;
    end
  end

  assign o_rvalid = out_valid_r;
  assign o_rid = out_id_r;
  assign o_rdata = out_data_r;
  assign o_rresp = out_resp_r;
  assign o_rlast = out_last_r && (out_beats_r == '0);
  assign o_rd_answer = out_valid_r && i_rready && (out_beats_r == '0);
  assign o_rd_answer_slot = SLOT_W'(out_index_r);

  // Write records: one B per burst with the worst answer of its lines. A finished write
  // leaves its answer at its record's position and frees its tracker, so a slow write
  // does not hold the trackers of the writes behind it.
  logic b_empty;
  logic [B_W-1:0] b_rec;
  logic [ID_W-1:0] bh_id;
  logic bh_last;
  logic b_pop;
  logic [COUNT_W-1:0] b_count;
  logic [1:0] bh_line_resp;
  logic [1:0] worst_r;
  logic [1:0] worst;
  logic bout_valid_r;
  logic [ID_W-1:0] bout_id_r;
  logic [1:0] bout_resp_r;
  logic [POS_W-1:0] b_tail_r;
  logic [POS_W-1:0] b_head_r;
  logic [DEPTH-1:0] res_done_r;
  logic [DEPTH-1:0][1:0] res_resp_r;
  logic [DEPTH-1:0] res_prot_r;
  logic [DEPTH-1:0] res_bypass_r;
  logic retire_valid;
  logic [WR_W-1:0] retire_index;
  logic [SLOT_W-1:0] retire_slot;
  logic [POS_W-1:0] retire_pos;
  logic [1:0] retire_resp;
  logic [POS_W-1:0] bpos_pad[1 << WR_W];

  imc_fifo #(
    .WIDTH(B_W),
    .DEPTH(DEPTH)
  ) u_b_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_b_push),
    .i_data ({i_b_id, i_b_last}),
    .o_full (o_b_full),
    .i_pop  (b_pop),
    .o_data (b_rec),
    .o_empty(b_empty),
    .o_count(b_count)
  );

  assign {bh_id, bh_last} = b_rec;
  assign o_b_pos = b_tail_r;

  // Retire one finished write a cycle into the answer table
  for (genvar i = 0; i < (1 << WR_W); i++) begin : g_bpos_pad
    if (i < WRITE_TRACKERS) begin : g_used
      assign bpos_pad[i] = i_bpos[i];
    end else begin : g_spare
      assign bpos_pad[i] = '0;
    end
  end

  imc_mee_up_pick #(
    .WIDTH(WRITE_TRACKERS)
  ) u_retire_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_retire),
    .i_take (retire_valid),
    .o_valid(retire_valid),
    .o_index(retire_index)
  );

  assign retire_slot = SLOT_W'(retire_index) + SLOT_W'(READ_TRACKERS);
  assign retire_pos = bpos_pad[retire_index];
  assign retire_resp = (wr_error_pad[retire_slot] || slverr_pad[retire_slot]) ? RESP_SLVERR
                     : (decerr_pad[retire_slot] ? RESP_DECERR : RESP_OKAY);

  assign bh_line_resp = i_lockdown ? RESP_SLVERR : res_resp_r[b_head_r];
  assign worst = (bh_line_resp > worst_r) ? bh_line_resp : worst_r;
  assign b_pop = !b_empty && res_done_r[b_head_r] && (!bh_last || !bout_valid_r || i_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      worst_r <= RESP_OKAY;
      bout_valid_r <= 1'b0;
      b_tail_r <= '0;
      b_head_r <= '0;
      res_done_r <= '0;
    end else begin
      if (i_b_push) b_tail_r <= b_tail_r + 1'b1;
      if (b_pop) begin
        b_head_r <= b_head_r + 1'b1;
        res_done_r[b_head_r] <= 1'b0;
      end
      if (retire_valid) res_done_r[retire_pos] <= 1'b1;
      if (b_pop) worst_r <= bh_last ? RESP_OKAY : worst;
      if (b_pop && bh_last) bout_valid_r <= 1'b1;
      else if (i_bready) bout_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_valid) begin
      res_resp_r[retire_pos] <= retire_resp;
      res_prot_r[retire_pos] <= !bypass_pad[retire_slot] && !slverr_pad[retire_slot]
                                && !decerr_pad[retire_slot];
      res_bypass_r[retire_pos] <= bypass_pad[retire_slot];
    end
    if (b_pop && bh_last) begin
      bout_id_r   <= bh_id;
      bout_resp_r <= worst;
    end
  end

  assign o_bvalid = bout_valid_r;
  assign o_bid = bout_id_r;
  assign o_bresp = bout_resp_r;
  assign o_wr_answer = retire_valid;
  assign o_wr_answer_slot = retire_slot;

  // Events; a bypassed read and write can end in one cycle, so one is kept back
  logic read_done;
  logic write_done;
  logic [EVT_W-1:0] bypass_owed_r;
  logic [EVT_W-1:0] bypass_now;

  assign read_done = o_rd_answer;
  assign write_done = b_pop;
  assign o_evt_read = read_done && !bypass_pad[o_rd_answer_slot] && !slverr_pad[o_rd_answer_slot]
                      && !decerr_pad[o_rd_answer_slot];
  assign o_evt_write = write_done && res_prot_r[b_head_r];
  assign bypass_now = EVT_W'(read_done && bypass_pad[o_rd_answer_slot])
                      + EVT_W'(write_done && res_bypass_r[b_head_r]);
  assign o_evt_bypass = (bypass_owed_r != '0) || (bypass_now != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_owed_r <= '0;
    end else begin
      bypass_owed_r <= bypass_owed_r + bypass_now - EVT_W'(o_evt_bypass);
    end
  end

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rid
  ) && $stable(
      o_rresp
  ))
  else $error("R beat changed while stalled");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ))
  else $error("B changed while stalled");
  a_r_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_r_push |-> !o_r_full) and (r_push_r |-> !r_fifo_full))
  else $error("read record queue overflow");
  a_b_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_push |-> !o_b_full)
  else $error("write record queue overflow");
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(r_count) <= DEPTH && 32'(b_count) <= DEPTH)
  else $error("record count out of range");
`endif

endmodule
