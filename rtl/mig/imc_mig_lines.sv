// Migration line transfers

module imc_mig_lines
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_init_busy,

  // Pages and bases of the slots
  input mig_req_t [SLOTS-1:0] i_slot_req,
  input logic [SLOTS-1:0] i_slot_base_valid,
  input logic [SLOTS-1:0][BASE_IDX_W-1:0] i_slot_base_idx,

  // Line reads of the slots
  input logic [SLOTS-1:0] i_slot_ar_valid,
  input dn_ar_t [SLOTS-1:0] i_slot_ar,
  output logic [SLOTS-1:0] o_slot_ar_ready,
  output logic o_ar_valid,
  output dn_ar_t o_ar,
  input logic i_ar_ready,

  // Returned lines, taken by each slot in read ID order
  input logic [1:0] i_r_valid,
  input id_t [1:0] i_r_id,
  input data_t [1:0] i_r_data,
  input logic [1:0] i_r_error,
  input logic [SLOTS-1:0][READ_ID_W-1:0] i_slot_next_id,
  output logic [SLOTS-1:0] o_slot_taken,
  output logic [READ_ID_W-1:0] o_ret_id,
  input logic [SLOTS-1:0] i_slot_ret_pack,
  input line_t [SLOTS-1:0] i_slot_ret_line,
  input addr_t [SLOTS-1:0] i_slot_ret_addr,
  input logic [SLOTS-1:0] i_slot_code_err,
  output logic [SLOTS-1:0] o_slot_code_taken,
  output logic [SLOTS-1:0] o_slot_ret_write,
  output logic [SLOTS-1:0] o_slot_ret_comp,
  output logic [SLOTS-1:0] o_slot_ret_drop,

  // Compressor
  output logic o_comp_valid,
  output comp_req_t o_comp,
  input logic i_comp_ready,
  input logic i_comp_rsp_valid,
  input comp_rsp_t i_comp_rsp,
  output logic o_comp_rsp_ready,
  output logic [SLOTS-1:0] o_slot_rsp_valid,
  output mig_rsp_t o_rsp,
  input logic [SLOTS-1:0] i_slot_rsp_ready,

  // Writes of INIT and the slots
  input logic i_init_w_valid,
  input addr_t i_init_w_addr,
  output logic o_init_w_ready,
  input logic [SLOTS-1:0] i_slot_zero_valid,
  input addr_t [SLOTS-1:0] i_slot_zero_addr,
  output logic [SLOTS-1:0] o_slot_zero_ready,
  input logic [SLOTS-1:0] i_slot_blk_valid,
  input addr_t [SLOTS-1:0] i_slot_blk_addr,
  input data_t [SLOTS-1:0] i_slot_blk_data,
  input strb_t [SLOTS-1:0] i_slot_blk_strb,
  output logic [SLOTS-1:0] o_slot_blk_ready,
  output logic o_w_valid,
  output dn_w_t o_w,
  input logic i_w_ready,

  // Write responses, back to INIT or their slot
  input logic i_b_valid,
  input dn_b_t i_b,
  output logic o_init_b_valid,
  output logic [SLOTS-1:0] o_slot_b_valid,
  output logic o_b_error,
  input line_t [SLOTS-1:0] i_slot_b_line,
  input logic i_init_err_valid,
  input addr_t i_init_err_addr,

  // Error reports
  output err_report_t o_err
);

  // Compressed lines in flight, held in the queue and the skid buffer behind it
  localparam int unsigned RSP_QUEUE_DEPTH = 4;
  localparam int unsigned COMP_CREDITS = RSP_QUEUE_DEPTH + 2;
  localparam int unsigned CREDIT_W = $clog2(COMP_CREDITS + 1);

  logic ar_last_r;
  logic zero_last_r;
  logic blk_last_r;
  logic ar_pick;
  logic zero_pick;
  logic blk_pick;
  logic ar_valid_r;
  dn_ar_t ar_r;
  logic ar_load;
  logic w_valid_r;
  dn_w_t w_r;
  logic w_load;
  logic blk_write;
  logic buf_valid;
  logic buf_slot;
  logic buf_error;
  data_t buf_data;
  logic buf_pop;
  logic buf_write;
  logic buf_comp;
  logic buf_drop;
  mig_rsp_t rsp_in;
  mig_rsp_t rsp_queued;
  logic rsp_queue_full;
  logic rsp_queue_empty;
  logic rsp_queue_pop;
  logic rsp_valid;
  logic rsp_skid_ready;
  logic rsp_slot;
  logic rsp_taken;
  logic [CREDIT_W-1:0] credit_used_r;
  logic credit_free;
  logic b_valid_r;
  dn_b_t b_r;
  logic b_slot;
  logic b_to_init;
  logic code_report;
  err_report_t err_r;

  // Line reads, through one output register
  assign ar_load = !ar_valid_r || i_ar_ready;
  assign ar_pick = pick_of_two(i_slot_ar_valid, ar_last_r);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ar
    assign o_slot_ar_ready[slot] = ar_load && i_slot_ar_valid[slot] && (ar_pick == 1'(slot));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r <= '0;
      ar_last_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= i_slot_ar_valid != '0;
      ar_r <= i_slot_ar[ar_pick];
      if (i_slot_ar_valid != '0) ar_last_r <= ar_pick;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // Returned lines wait in the line buffer until each slot takes them in order
  imc_mig_linebuf u_linebuf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_r_valid),
    .i_id(i_r_id),
    .i_data(i_r_data),
    .i_error(i_r_error),
    .i_next_id(i_slot_next_id),
    .o_taken(o_slot_taken),
    .o_valid(buf_valid),
    .o_slot(buf_slot),
    .o_id(o_ret_id),
    .o_error(buf_error),
    .o_data(buf_data),
    .i_pop(buf_pop)
  );

  // A pack sends its lines to the compressor, an unpack writes them. A failed line is
  // dropped and reported, but not in the cycle of a failed write.
  assign w_load = !w_valid_r || i_w_ready;
  assign blk_pick = pick_of_two(i_slot_blk_valid, blk_last_r);
  assign blk_write = w_load && !i_init_busy && (i_slot_blk_valid != '0);
  assign buf_drop = buf_valid && buf_error && !(b_valid_r && o_b_error);
  assign buf_write = buf_valid && !buf_error && !i_slot_ret_pack[buf_slot] && w_load
                     && !i_init_busy && !blk_write;
  assign o_comp_valid = buf_valid && !buf_error && i_slot_ret_pack[buf_slot] && credit_free;
  assign buf_comp = o_comp_valid && i_comp_ready;
  assign buf_pop = buf_drop || buf_write || buf_comp;
  assign zero_pick = pick_of_two(i_slot_zero_valid, zero_last_r);
  assign o_init_w_ready = w_load && i_init_busy;

  // Compressor request, tagged with the slot and line
  always_comb begin
    o_comp = '0;
    o_comp.src = SRC_MIG;
    o_comp.tag = {buf_slot, i_slot_ret_line[buf_slot]};
    o_comp.page = i_slot_req[buf_slot].page;
    o_comp.line = i_slot_ret_line[buf_slot];
    o_comp.data = buf_data;
    o_comp.base_valid = i_slot_base_valid[buf_slot];
    o_comp.base_idx = i_slot_base_idx[buf_slot];
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ret
    assign o_slot_ret_write[slot] = buf_write && (buf_slot == 1'(slot));
    assign o_slot_ret_comp[slot] = buf_comp && (buf_slot == 1'(slot));
    assign o_slot_ret_drop[slot] = buf_drop && (buf_slot == 1'(slot));
    assign o_slot_blk_ready[slot] = blk_write && (blk_pick == 1'(slot));
    assign o_slot_zero_ready[slot] = w_load && !i_init_busy && !blk_write && !buf_write
                                     && i_slot_zero_valid[slot] && (zero_pick == 1'(slot));
  end

  // A line goes to the compressor only with room reserved for its result, so the mig
  // never stalls the compressor output. A stalled block write would otherwise hold up every
  // foreground write queued behind a pack line.
  assign credit_free = (credit_used_r != CREDIT_W'(COMP_CREDITS));
  assign rsp_taken   = rsp_valid && i_slot_rsp_ready[rsp_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_used_r <= '0;
    else credit_used_r <= credit_used_r + CREDIT_W'(buf_comp) - CREDIT_W'(rsp_taken);
  end

  // Decode each line's slot size ahead of the queue, which keeps the code decode off the
  // placement path
  always_comb begin
    rsp_in.granules = code_granules(i_comp_rsp.code);
    rsp_in.tag = i_comp_rsp.tag;
    rsp_in.line = i_comp_rsp.line;
    rsp_in.code = i_comp_rsp.code;
    rsp_in.data = i_comp_rsp.data;
  end

  imc_fifo #(
    .WIDTH($bits(mig_rsp_t)),
    .DEPTH(RSP_QUEUE_DEPTH)
  ) u_rsp_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_comp_rsp_valid && i_rst_n),
    .i_data (rsp_in),
    .o_full (rsp_queue_full),
    .i_pop  (rsp_queue_pop),
    .o_data (rsp_queued),
    .o_empty(rsp_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rsp_queue_pop = !rsp_queue_empty && rsp_skid_ready;

  // Hand lines to the slots from a register
  imc_skid #(
    .WIDTH($bits(mig_rsp_t))
  ) u_rsp_skid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(!rsp_queue_empty),
    .i_data (rsp_queued),
    .o_ready(rsp_skid_ready),
    .o_valid(rsp_valid),
    .o_data (o_rsp),
    .i_ready(i_slot_rsp_ready[rsp_slot])
  );

  assign rsp_slot = o_rsp.tag[TAG_W-1];
  assign o_comp_rsp_ready = i_rst_n;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_rsp
    assign o_slot_rsp_valid[slot] = rsp_valid && (rsp_slot == 1'(slot));
  end

  // Writes: INIT, then pack blocks, then returned lines, then zero lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_r <= '0;
      zero_last_r <= 1'b0;
      blk_last_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b0;
      w_r.len   <= '0;
      w_r.strb  <= '1;
      w_r.last  <= 1'b1;
      if (o_init_w_ready && i_init_w_valid) begin
        w_valid_r <= 1'b1;
        w_r.addr <= i_init_w_addr;
        w_r.id <= DNID_MIG_WR_BASE;
        w_r.data <= '0;
      end else if (blk_write) begin
        w_valid_r <= 1'b1;
        w_r.addr <= i_slot_blk_addr[blk_pick];
        w_r.id <= DNID_MIG_WR_BASE | id_t'(blk_pick);
        w_r.data <= i_slot_blk_data[blk_pick];
        w_r.strb <= i_slot_blk_strb[blk_pick];
        blk_last_r <= blk_pick;
      end else if (buf_write) begin
        w_valid_r <= 1'b1;
        w_r.addr <= i_slot_ret_addr[buf_slot];
        w_r.id <= DNID_MIG_WR_BASE | id_t'(buf_slot);
        w_r.data <= buf_data;
      end else if (o_slot_zero_ready != '0) begin
        w_valid_r <= 1'b1;
        w_r.addr <= i_slot_zero_addr[zero_pick];
        w_r.id <= DNID_MIG_WR_BASE | id_t'(zero_pick);
        w_r.data <= '0;
        zero_last_r <= zero_pick;
      end
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w = w_r;

  // Register each write response before it reaches the slots. Its valid comes late from
  // the downstream ID match, and a failed write rewrites a whole range of the field array.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= i_b_valid;
  end

  always_ff @(posedge i_clk) begin
    b_r <= i_b;
  end

  // Write responses go back to their slot by ID
  assign b_slot = b_r.id[0];
  assign o_b_error = b_r.resp[1];
  assign b_to_init = i_init_busy && !b_slot;
  assign o_init_b_valid = b_valid_r && b_to_init;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_b
    assign o_slot_b_valid[slot] = b_valid_r && !b_to_init && (b_slot == 1'(slot));
  end

  // Errors, one a cycle. A failed line waits while a failed write is reported, and a slot's
  // invalid-code report waits for both, so every event gets its own report.
  assign code_report = (i_slot_code_err != '0) && !(b_valid_r && o_b_error) && !buf_drop;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_code
    if (slot == 0) begin : g_first
      assign o_slot_code_taken[slot] = code_report && i_slot_code_err[slot];
    end else begin : g_later
      assign o_slot_code_taken[slot] = code_report && i_slot_code_err[slot]
                                       && (i_slot_code_err[slot-1:0] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= '0;
      if (b_valid_r && o_b_error) begin
        err_r.valid <= 1'b1;
        err_r.kind <= ERR_MIG_WRITE;
        err_r.addr <= i_init_err_valid ? i_init_err_addr : flat_addr(
            i_slot_req[b_slot].page, i_slot_b_line[b_slot]
        );
      end else if (buf_drop) begin
        err_r.valid <= 1'b1;
        err_r.kind  <= ERR_MIG_READ;
        err_r.addr  <= flat_addr(i_slot_req[buf_slot].page, i_slot_ret_line[buf_slot]);
      end else if (code_report) begin
        err_r.valid <= 1'b1;
        err_r.kind  <= ERR_CODE;
        err_r.addr  <= '0;
      end
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("migration read changed while stalled");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("migration write changed while stalled");
  a_w_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> o_w.strb != '0)
  else $error("migration write with no strobe set");
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comp_rsp_valid |-> !rsp_queue_full)
  else $error("compressed line without room in the queue");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_used_r <= CREDIT_W'(COMP_CREDITS))
  else $error("more compressed lines in flight than credits");
  a_comp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_comp_valid && !i_comp_ready |=> o_comp_valid && $stable(
      o_comp
  ))
  else $error("compressor request changed while stalled");
`endif

endmodule
