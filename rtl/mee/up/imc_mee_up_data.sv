// Line data path: decrypt and tag check, merge, forwarding and encryption

module imc_mee_up_data
  import imc_mee_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 96,
  localparam int unsigned OPS = READ_TRACKERS + WRITE_TRACKERS,
  localparam int unsigned SLOT_W = $clog2(OPS),
  localparam int unsigned RD_W = $clog2(READ_TRACKERS),
  localparam int unsigned WR_W = $clog2(WRITE_TRACKERS),
  localparam int unsigned TW_COUNT_W = 5
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_lockdown,

  // Tracker state
  input line_addr_t i_line[OPS],
  input logic [OPS-1:0] i_bypass,
  input logic [SLOT_W-1:0] i_src[OPS],
  input logic [OPS-1:0] i_need_move,
  input logic [1:0] i_move_kind[OPS],
  input logic [OPS-1:0] i_move_rdata,
  input logic [1:0] i_early_mode[OPS],
  input logic [WRITE_TRACKERS-1:0] i_need_dnw,
  output logic o_move_take,
  output logic [SLOT_W-1:0] o_move_slot,
  output logic o_dnw_take,
  output logic [SLOT_W-1:0] o_dnw_slot,
  output logic o_event_valid,
  output logic [SLOT_W-1:0] o_event_slot,
  output logic [2:0] o_event,
  output logic o_event_move,

  // Keystreams, tags and DRAM answers
  input logic i_aes_valid,
  input logic i_aes_encrypt,
  input logic [SLOT_W-1:0] i_aes_slot,
  input data_t i_aes_keystream,
  input mac_t i_aes_mask,
  input logic i_tag_valid,
  input logic [SLOT_W-1:0] i_tag_slot,
  input mac_t i_tag_mac,
  input logic i_early_valid,
  input logic [SLOT_W-1:0] i_early_slot,
  input logic i_rsp_valid,
  input data_t i_rsp_data,
  input mac_t i_rsp_hash,
  input logic i_rsp_error,

  // Write lines from the W channel
  input logic i_wline_valid,
  input logic [WR_W-1:0] i_wline_index,
  input logic i_wline_full,
  input logic i_wline_bypass,
  input data_t i_wline_data,
  input strb_t i_wline_strb,
  output logic o_wline_ready,

  // Read data for R
  input logic i_r_read,
  input logic [RD_W-1:0] i_r_index,
  input logic i_r_hold,
  output logic o_r_busy,
  output data_t o_r_data,
  output logic o_fast_valid,
  output logic [RD_W-1:0] o_fast_index,
  output data_t o_fast_data,

  // Downstream writes
  input logic [TW_COUNT_W-1:0] i_tw_count,
  input logic i_sig_valid,
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  output logic o_dnw_acc,
  output logic [SLOT_W-1:0] o_dnw_acc_slot,
  output logic o_dnw_drop,

  output err_rpt_t o_err_rd,
  output logic o_busy
);

  localparam int unsigned KS_W = DATA_W + MAC_W;
  localparam int unsigned IN_W = DATA_W + STRB_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TW_DEPTH = 16;
  localparam int unsigned SIG_W = 6;

  // Actions of the check pipeline
  localparam logic [2:0] ACT_DROP = 3'd0;
  localparam logic [2:0] ACT_PLAIN = 3'd1;
  localparam logic [2:0] ACT_CHECK = 3'd2;
  localparam logic [2:0] ACT_STORE = 3'd3;
  localparam logic [2:0] ACT_LATE = 3'd4;
  localparam logic [2:0] ACT_ZERO = 3'd5;
  localparam logic [2:0] ACT_FWD = 3'd6;

  localparam logic [2:0] EV_OK = 3'd0;
  localparam logic [2:0] EV_BAD = 3'd1;
  localparam logic [2:0] EV_ERROR = 3'd2;
  localparam logic [2:0] EV_STORED = 3'd3;
  localparam logic [2:0] EV_DROP = 3'd4;

  localparam logic [1:0] MOVE_LATE = 2'd0;
  localparam logic [1:0] MOVE_ZERO = 2'd1;

  function automatic op_t slot_op(logic [SLOT_W-1:0] slot);
    slot_op.write = (slot >= SLOT_W'(READ_TRACKERS));
    slot_op.index = slot_op.write ? OP_IDX_W'(slot - SLOT_W'(READ_TRACKERS)) : OP_IDX_W'(slot);
  endfunction

  function automatic logic [WR_W-1:0] write_index(logic [SLOT_W-1:0] slot);
    write_index = WR_W'(slot - SLOT_W'(READ_TRACKERS));
  endfunction

  // Tracker state padded to a power of two for indexing by slot
  localparam int unsigned SLOTS = 1 << SLOT_W;
  line_addr_t line_pad[SLOTS];
  logic [SLOT_W-1:0] src_pad[SLOTS];
  logic [1:0] move_kind_pad[SLOTS];
  logic [1:0] early_mode_pad[SLOTS];
  logic [SLOTS-1:0] bypass_pad;

  for (genvar i = 0; i < SLOTS; i++) begin : g_pad
    if (i < OPS) begin : g_used
      assign line_pad[i] = i_line[i];
      assign src_pad[i] = i_src[i];
      assign move_kind_pad[i] = i_move_kind[i];
      assign early_mode_pad[i] = i_early_mode[i];
    end else begin : g_spare
      assign line_pad[i] = '0;
      assign src_pad[i] = '0;
      assign move_kind_pad[i] = '0;
      assign early_mode_pad[i] = '0;
    end
  end

  assign bypass_pad = SLOTS'(i_bypass);

  // RAMs
  logic ks_re;
  logic [SLOT_W-1:0] ks_raddr;
  logic [KS_W-1:0] ks_q;
  logic [KS_W-1:0] enc_q;
  logic c0_plain;
  logic c0_in;
  logic e0_bypass;
  logic tag_re;
  mac_t tag_q;
  logic hash_re;
  mac_t hash_q;
  logic rdata_re;
  logic [RD_W-1:0] rdata_raddr;
  data_t rdata_q;
  logic rdata_we;
  logic plain_re;
  logic [WR_W-1:0] plain_raddr;
  data_t plain_q;
  logic plain_we;
  logic [WR_W-1:0] plain_waddr;
  data_t plain_wdata;
  logic in_re;
  logic [WR_W-1:0] in_raddr;
  logic [IN_W-1:0] in_q;
  logic hash_we;

  // Check pipeline
  logic early_r;
  logic [SLOT_W-1:0] early_slot_r;
  logic move_valid;
  logic [SLOT_W-1:0] move_slot;
  logic c0_valid;
  logic [SLOT_W-1:0] c0_slot;
  logic [2:0] c0_act;
  logic c0_write;
  logic c1_valid_r;
  logic [SLOT_W-1:0] c1_slot_r;
  logic [2:0] c1_act_r;
  logic c1_write_r;
  data_t c1_data;
  mac_t c1_hash;
  data_t c1_plain;
  logic c1_ok;
  logic [2:0] c1_event;
  data_t c1_result;
  data_t c1_in_data;
  strb_t c1_in_strb;
  logic c2_valid_r;
  logic [SLOT_W-1:0] c2_slot_r;
  logic [2:0] c2_event_r;
  logic c2_move_r;
  logic c2_write_r;
  data_t c2_result_r;
  mac_t c2_hash_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r <= 1'b0;
    end else begin
      early_r <= i_early_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    early_slot_r <= i_early_slot;
  end

  // Moves use the pipeline in cycles that no DRAM answer needs
  logic [OPS-1:0] move_req;

  imc_mee_up_pick #(
    .WIDTH(OPS)
  ) u_move_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (move_req),
    .i_take (o_move_take),
    .o_valid(move_valid),
    .o_index(move_slot)
  );

  // A late check of a read waits while R owns the read data RAM output
  logic c0_move;

  assign move_req = i_need_move & ~(i_move_rdata &{OPS{i_r_hold}});
  assign c0_move = move_valid && !early_r;
  assign o_move_take = c0_move;
  assign o_move_slot = move_slot;
  assign c0_valid = early_r || c0_move;
  assign c0_slot = early_r ? early_slot_r : move_slot;
  assign c0_write = (c0_slot >= SLOT_W'(READ_TRACKERS));

  always_comb begin
    if (early_r) begin
      unique case (early_mode_pad[early_slot_r])
        2'd0: c0_act = ACT_DROP;
        2'd1: c0_act = ACT_PLAIN;
        2'd2: c0_act = ACT_CHECK;
        default: c0_act = ACT_STORE;
      endcase
    end else if (move_kind_pad[move_slot] == MOVE_LATE) begin
      c0_act = ACT_LATE;
    end else if (move_kind_pad[move_slot] == MOVE_ZERO) begin
      c0_act = ACT_ZERO;
    end else begin
      c0_act = ACT_FWD;
    end
  end

  // RAM reads of the first stage; the write path reads only when the pipeline is idle
  logic e0_take;
  logic [SLOT_W-1:0] e0_slot;

  assign ks_re = c0_valid && ((c0_act == ACT_CHECK) || (c0_act == ACT_LATE));
  assign ks_raddr = c0_slot;
  assign tag_re = c0_valid && ((c0_act == ACT_CHECK) || (c0_act == ACT_LATE));
  assign hash_re = c0_valid && (c0_act == ACT_LATE);
  // A late check of a read takes the read data RAM ahead of R, which waits a cycle
  assign o_r_busy = c0_valid && (c0_act == ACT_LATE) && !c0_write;
  assign rdata_re = o_r_busy || i_r_read;
  assign rdata_raddr = o_r_busy ? RD_W'(c0_slot) : i_r_index;
  // The write path shares the plain RAM and, for a bypassed write, the incoming RAM
  assign c0_plain = c0_valid && (((c0_act == ACT_LATE) && c0_write) || (c0_act == ACT_FWD));
  assign c0_in = c0_valid && c0_write && (c0_act != ACT_DROP);
  assign plain_re = c0_plain || e0_take;
  assign plain_raddr = !c0_plain ? write_index(
      e0_slot
  ) : ((c0_act == ACT_FWD) ? write_index(
      src_pad[c0_slot]
  ) : write_index(
      c0_slot
  ));
  assign in_re = c0_in || (e0_take && e0_bypass);
  assign in_raddr = c0_in ? write_index(c0_slot) : write_index(e0_slot);

  imc_ram_1r1w #(
    .WIDTH(KS_W),
    .DEPTH(OPS)
  ) u_ks_ram (
    .i_clk(i_clk),
    .i_re(ks_re),
    .i_raddr(ks_raddr),
    .o_rdata(ks_q),
    .i_we(i_aes_valid && !i_aes_encrypt),
    .i_waddr(i_aes_slot),
    .i_wdata({i_aes_mask, i_aes_keystream})
  );

  // Keystreams for encryption apart from those of reads, so that line writes and
  // checks run in one cycle
  imc_ram_1r1w #(
    .WIDTH(KS_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_enc_ram (
    .i_clk(i_clk),
    .i_re(e0_take),
    .i_raddr(write_index(e0_slot)),
    .o_rdata(enc_q),
    .i_we(i_aes_valid && i_aes_encrypt),
    .i_waddr(write_index(i_aes_slot)),
    .i_wdata({i_aes_mask, i_aes_keystream})
  );

  imc_ram_1r1w #(
    .WIDTH(MAC_W),
    .DEPTH(OPS)
  ) u_tag_ram (
    .i_clk(i_clk),
    .i_re(tag_re),
    .i_raddr(c0_slot),
    .o_rdata(tag_q),
    .i_we(i_tag_valid),
    .i_waddr(i_tag_slot),
    .i_wdata(i_tag_mac)
  );

  imc_ram_1r1w #(
    .WIDTH(MAC_W),
    .DEPTH(OPS)
  ) u_hash_ram (
    .i_clk(i_clk),
    .i_re(hash_re),
    .i_raddr(c0_slot),
    .o_rdata(hash_q),
    .i_we(hash_we),
    .i_waddr(c2_slot_r),
    .i_wdata(c2_hash_r)
  );

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(READ_TRACKERS)
  ) u_rdata_ram (
    .i_clk(i_clk),
    .i_re(rdata_re),
    .i_raddr(rdata_raddr),
    .o_rdata(rdata_q),
    .i_we(rdata_we),
    .i_waddr(RD_W'(c2_slot_r)),
    .i_wdata(c2_result_r)
  );

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_plain_ram (
    .i_clk(i_clk),
    .i_re(plain_re),
    .i_raddr(plain_raddr),
    .o_rdata(plain_q),
    .i_we(plain_we),
    .i_waddr(plain_waddr),
    .i_wdata(plain_wdata)
  );

  imc_ram_1r1w #(
    .WIDTH(IN_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_in_ram (
    .i_clk(i_clk),
    .i_re(in_re),
    .i_raddr(in_raddr),
    .o_rdata(in_q),
    .i_we(i_wline_valid && o_wline_ready && (!i_wline_full || i_wline_bypass)),
    .i_waddr(i_wline_index),
    .i_wdata({i_wline_strb, i_wline_data})
  );

  assign o_r_data = rdata_q;

  // Second stage: the DRAM answer arrives, decrypt, check and merge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= c0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_slot_r  <= c0_slot;
    c1_act_r   <= c0_act;
    c1_write_r <= c0_write;
  end

  assign {c1_in_strb, c1_in_data} = in_q;

  always_comb begin
    c1_data = i_rsp_data;
    c1_hash = i_rsp_hash;
    if (c1_act_r == ACT_LATE) begin
      c1_data = c1_write_r ? plain_q : rdata_q;
      c1_hash = hash_q;
    end else if (c1_act_r == ACT_FWD) begin
      c1_data = plain_q;
    end else if (c1_act_r == ACT_ZERO) begin
      c1_data = '0;
    end
  end

  assign c1_plain = ((c1_act_r == ACT_CHECK) || (c1_act_r == ACT_LATE))
                    ? (c1_data ^ ks_q[DATA_W-1:0]) : c1_data;
  assign c1_ok = ((c1_hash ^ ks_q[KS_W-1:DATA_W]) == tag_q);

  // Merge the strobed bytes of a partial write over the old line
  always_comb begin
    c1_result = c1_plain;
    if (c1_write_r && (c1_act_r != ACT_STORE)) begin
      for (int b = 0; b < STRB_W; b++) begin
        if (c1_in_strb[b]) c1_result[8*b+:8] = c1_in_data[8*b+:8];
      end
    end
  end

  always_comb begin
    unique case (c1_act_r)
      ACT_DROP:  c1_event = EV_DROP;
      ACT_PLAIN: c1_event = i_rsp_error ? EV_ERROR : EV_OK;
      ACT_CHECK: c1_event = i_rsp_error ? EV_ERROR : (c1_ok ? EV_OK : EV_BAD);
      ACT_STORE: c1_event = i_rsp_error ? EV_ERROR : EV_STORED;
      ACT_LATE:  c1_event = c1_ok ? EV_OK : EV_BAD;
      default:   c1_event = EV_OK;
    endcase
  end

  // Offer a read's result to R in the cycle it arrives
  assign o_fast_valid = c1_valid_r && !c1_write_r && (c1_event == EV_OK);
  assign o_fast_index = RD_W'(c1_slot_r);
  assign o_fast_data  = c1_plain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_slot_r   <= c1_slot_r;
    c2_event_r  <= c1_event;
    c2_move_r   <= (c1_act_r == ACT_LATE) || (c1_act_r == ACT_ZERO) || (c1_act_r == ACT_FWD);
    c2_write_r  <= c1_write_r;
    c2_result_r <= (c1_act_r == ACT_STORE) ? c1_data : c1_result;
    c2_hash_r   <= c1_hash;
  end

  // Third stage: store the line and report
  logic c2_store;

  assign c2_store = c2_valid_r && ((c2_event_r == EV_OK) || (c2_event_r == EV_STORED));
  assign rdata_we = c2_store && !c2_write_r;
  assign hash_we = c2_valid_r && (c2_event_r == EV_STORED);
  assign plain_we = (c2_store && c2_write_r)
                    || (i_wline_valid && i_wline_full && !i_wline_bypass && o_wline_ready);
  assign plain_waddr = (c2_store && c2_write_r) ? write_index(c2_slot_r) : i_wline_index;
  assign plain_wdata = (c2_store && c2_write_r) ? c2_result_r : i_wline_data;
  assign o_wline_ready = !(c2_store && c2_write_r);

  assign o_event_valid = c2_valid_r;
  assign o_event_slot = c2_slot_r;
  assign o_event = c2_event_r;
  assign o_event_move = c2_move_r;

  always_comb begin
    o_err_rd = '0;
    o_err_rd.addr = {line_pad[c2_slot_r], 6'b0};
    if (c2_valid_r && (c2_event_r == EV_BAD)) begin
      o_err_rd.valid = 1'b1;
      o_err_rd.kind  = ERR_DATA_TAG;
    end else if (c2_valid_r && (c2_event_r == EV_ERROR)) begin
      o_err_rd.valid = 1'b1;
      o_err_rd.kind  = ERR_READ;
    end else begin
      o_err_rd.kind = ERR_READ;
    end
  end

  // Encrypt and send line writes when the check pipeline leaves the RAMs free
  logic dnw_valid;
  logic [WRITE_TRACKERS-1:0] dnw_req;
  logic [WR_W-1:0] dnw_index;
  logic e1_valid_r;
  logic [SLOT_W-1:0] e1_slot_r;
  logic e1_bypass_r;
  dn_wr_req_t e1_req;
  logic out_empty;
  logic out_full;
  logic [OUT_COUNT_W-1:0] out_count;
  dn_wr_req_t out_head;
  logic out_pop;
  logic [SIG_W-1:0] sig_owed_r;
  logic out_room;
  logic tag_room;
  logic out_offered_r;

  assign dnw_req = i_need_dnw;

  imc_mee_up_pick #(
    .WIDTH(WRITE_TRACKERS)
  ) u_dnw_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (dnw_req),
    .i_take (e0_take),
    .o_valid(dnw_valid),
    .o_index(dnw_index)
  );

  assign out_pop = (o_dn_wr_valid && i_dn_wr_ready) || o_dnw_drop;
  assign out_room = (32'(out_count) + 32'(e1_valid_r) - 32'(out_pop)) < OUT_DEPTH;
  assign tag_room = (32'(i_tw_count) + 32'(sig_owed_r) + 32'(e1_valid_r) + 32'(out_count))
                    < TW_DEPTH - 1;
  assign e0_slot = SLOT_W'(dnw_index) + SLOT_W'(READ_TRACKERS);
  assign e0_bypass = bypass_pad[e0_slot];
  assign e0_take = dnw_valid && !c0_plain && !(c0_in && e0_bypass) && out_room && tag_room
                   && !i_lockdown;
  assign o_dnw_take = e0_take;
  assign o_dnw_slot = e0_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= e0_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e0_take) begin
      e1_slot_r   <= e0_slot;
      e1_bypass_r <= e0_bypass;
    end
  end

  assign e1_req.tag  = req_tag_t'(slot_op(e1_slot_r));
  assign e1_req.kind = e1_bypass_r ? DN_PLAIN : DN_DATA;
  assign e1_req.addr = {line_pad[e1_slot_r], 6'b0};
  assign e1_req.data = e1_bypass_r ? in_q[DATA_W-1:0] : (plain_q ^ enc_q[DATA_W-1:0]);
  assign e1_req.strb = e1_bypass_r ? in_q[IN_W-1:DATA_W] : '1;
  assign e1_req.mask = enc_q[KS_W-1:DATA_W];

  imc_fifo #(
    .WIDTH($bits(dn_wr_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (e1_valid_r),
    .i_data (e1_req),
    .o_full (out_full),
    .i_pop  (out_pop),
    .o_data (out_head),
    .o_empty(out_empty),
    .o_count(out_count)
  );

  // Drop queued writes after lockdown, except one already offered, which must stay valid
  // until it is taken
  assign o_dn_wr_valid = !out_empty && (!i_lockdown || out_offered_r);
  assign o_dnw_drop = !out_empty && i_lockdown && !out_offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_offered_r <= 1'b0;
    else out_offered_r <= o_dn_wr_valid && !i_dn_wr_ready;
  end

  assign o_dn_wr = out_head;
  assign o_dnw_acc = o_dn_wr_valid && i_dn_wr_ready;
  assign o_dnw_acc_slot = (out_head.tag[OP_IDX_W]) ? (SLOT_W'(out_head.tag[OP_IDX_W-1:0]) + SLOT_W'(READ_TRACKERS))
                                                  : SLOT_W'(out_head.tag[OP_IDX_W-1:0]);

  // Count data tags still owed by the sign unit, to keep room in the tag write queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_owed_r <= '0;
    end else begin
      sig_owed_r <= sig_owed_r + SIG_W'(o_dnw_acc && (out_head.kind == DN_DATA))
                    - SIG_W'(i_sig_valid);
    end
  end

  assign o_busy = c1_valid_r || c2_valid_r || e1_valid_r || !out_empty || early_r;

`ifndef SYNTHESIS
  a_rsp_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c1_valid_r && (c1_act_r inside {ACT_DROP, ACT_PLAIN, ACT_CHECK, ACT_STORE}) |-> i_rsp_valid)
  else $error("DRAM answer missing RD_EARLY cycles after its notice");
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e1_valid_r |-> !out_full || out_pop)
  else $error("line write queue overflow");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_wr_valid && !i_dn_wr_ready |=> o_dn_wr_valid && $stable(
      o_dn_wr
  ))
  else $error("line write changed while stalled");
  a_sig_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sig_valid |-> sig_owed_r != '0)
  else $error("data tag with no line write owed");
  a_fwd_write_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c0_valid && !early_r && (c0_act == ACT_FWD) |-> src_pad[c0_slot] >= SLOT_W'(READ_TRACKERS))
  else $error("forwarding from a tracker that is not a write");
  a_rdata_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_r_read && o_r_busy))
  else $error("R and a late check share the read data RAM");
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(e0_take && c0_plain) && !(e0_take && e0_bypass && c0_in))
  else $error("write path and check pipeline share a RAM read");
`endif

endmodule
