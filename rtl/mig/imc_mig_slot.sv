// Migration operation slot

module imc_mig_slot
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter logic SLOT = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Request
  input logic i_start,
  input mig_req_t i_req,
  input logic i_merge_full,
  input logic i_merge_cmd,
  input logic i_merge_walk,
  output logic o_active,
  output logic o_mergeable,
  output mig_req_t o_req,
  output logic o_done,
  output logic o_refused,
  output logic o_unpacked,
  output logic o_packed,
  output logic o_repacked,

  // Region of the page and state of the base lines
  input logic i_region_valid,
  // The region index serves the policy queue only
  /* verilator lint_off UNUSEDSIGNAL */
  input region_info_t i_region,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [BASE_SLOTS-1:0] i_base_usable,
  input logic [BASE_SLOTS-1:0] i_base_retiring,

  // Base references
  output logic o_ref_inc_valid,
  output logic [BASE_IDX_W-1:0] o_ref_inc_idx,
  output logic [1:0] o_ref_dec_valid,
  output logic [1:0][BASE_IDX_W-1:0] o_ref_dec_idx,

  // Claim, takes and release
  output logic o_claim_req,
  input logic i_claim_turn,
  output logic o_claim_valid,
  output logic [COUNT_W-1:0] o_claim_count,
  output logic [COUNT_W-1:0] o_claim_present,
  output logic o_claim_full,
  input logic i_claim_gnt,
  output logic o_take,
  input logic i_take_gnt,
  input chunk_t i_take_chunk,
  output logic o_release_valid,
  output logic [COUNT_W-1:0] o_release_count,
  input logic i_release_gnt,

  // Page lock
  output logic   o_lock_req_valid,
  input  logic   i_lock_req_ready,
  input  logic   i_lock_gnt_valid,
  input  logic   i_lock_gnt_error,
  input  entry_t i_lock_gnt_entry,
  output logic   o_unlock_valid,
  output logic   o_unlock_write,
  output entry_t o_unlock_entry,
  input  logic   i_unlock_ready,

  // Line reads and their return, in read ID order
  output logic o_ar_valid,
  output dn_ar_t o_ar,
  input logic i_ar_ready,
  output logic [READ_ID_W-1:0] o_next_id,
  input logic i_taken,
  input logic [READ_ID_W-1:0] i_ret_id,
  output logic o_ret_pack,
  output line_t o_ret_line,
  output addr_t o_ret_addr,
  input logic i_ret_write,
  input logic i_ret_comp,
  input logic i_ret_drop,

  // Compressor base and results
  output logic o_base_valid,
  output logic [BASE_IDX_W-1:0] o_base_idx,
  input logic i_rsp_valid,
  // Source, tag, page and base of a result are known to the slot
  /* verilator lint_off UNUSEDSIGNAL */
  input mig_rsp_t i_rsp,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic o_rsp_ready,

  // Zero-line writes of an unpack
  output logic  o_zero_valid,
  output addr_t o_zero_addr,
  input  logic  i_zero_ready,

  // Block writes of a pack
  output logic  o_blk_valid,
  output addr_t o_blk_addr,
  output data_t o_blk_data,
  output strb_t o_blk_strb,
  input  logic  i_blk_ready,

  // Write responses
  input  logic  i_b_valid,
  input  logic  i_b_error,
  output line_t o_b_line,

  // Frees of old chunks
  output logic   o_free_valid,
  output chunk_t o_free_chunk,
  input  logic   i_free_ready,

  // Report of a line passed over for an invalid code, held until it is taken
  output logic o_code_err,
  input  logic i_code_err_taken
);

  localparam int unsigned LINE_CNT_W = LINE_W + 1;
  localparam int unsigned FLIGHT_W = READ_ID_W + 1;
  localparam int unsigned COMP_CNT_W = LINE_W + 1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CLAIM,
    S_LOCK,
    S_LOCK_WAIT,
    S_DECIDE,
    S_TAKE,
    S_SCAN,
    S_FLUSH,
    S_DRAIN,
    S_UNLOCK,
    S_RELEASE,
    S_FREE
  } slot_state_e;

  slot_state_e state_r;
  mig_req_t req_r;
  entry_t entry_r;
  logic [2:0] op_r;
  logic skip_r;
  logic refused_r;
  logic base_valid_r;
  logic [BASE_IDX_W-1:0] base_idx_r;
  chunk_t [PAGE_CHUNKS-1:0] unpack_ptr_r;
  logic [COUNT_W-1:0] take_count_r;
  logic [LINE_CNT_W-1:0] line_r;
  logic [READ_ID_W-1:0] issue_id_r;
  logic [READ_ID_W-1:0] next_id_r;
  logic [FLIGHT_W-1:0] flight_r;
  logic [COMP_CNT_W-1:0] comp_count_r;
  line_t rd_line_r[READ_IDS];
  logic [COUNT_W-1:0] free_index_r;
  logic [COUNT_W-1:0] free_total;

  // Decision under the lock
  logic [2:0] decide_op;
  logic decide_run;
  logic decide;
  logic select_base;
  logic unlock_fire;
  logic keep_base;

  field_t field;
  field_t [PAGE_LINES-1:0] old_field;
  line_t line;
  logic line_invalid;
  logic line_poison;
  logic scan_done;
  logic is_unpack;
  logic ar_fire;
  logic zero_fire;
  logic pass_line;
  logic take_fire;
  logic unpack_take;

  // Placement
  logic place_take;
  logic place_field_valid;
  line_t place_field_line;
  field_t place_field;
  logic [1:0] place_skipped;
  logic place_empty;
  write_rec_t blk_rec;
  logic [BUMP_W-1:0] place_bump;
  logic [COUNT_W-1:0] place_chunks;
  chunk_t [PAGE_CHUNKS-1:0] place_ptr;
  logic place_ready;

  // Writes waiting for their B
  logic write_queue_full;
  logic write_queue_empty;
  logic write_push;
  write_rec_t write_rec;
  write_rec_t b_rec;
  logic write_failed;
  entry_t unpack_entry;
  entry_t pack_entry;

  assign o_active = (state_r != S_IDLE);
  assign o_mergeable = (state_r == S_CLAIM) || (state_r == S_LOCK) || (state_r == S_LOCK_WAIT);
  assign o_req = req_r;
  assign is_unpack = (op_r == OP_UNPACK);

  // Claim the worst case of eight chunks before the lock
  assign o_claim_req = (state_r == S_CLAIM);
  assign o_claim_valid = (state_r == S_CLAIM) && i_claim_turn;
  assign o_claim_count = COUNT_W'(PAGE_CHUNKS);
  assign o_claim_present = '0;
  assign o_claim_full = req_r.full;

  // An unpack takes all eight, a pack one as its bump enters each chunk
  assign unpack_take = (state_r == S_TAKE);
  assign o_take = unpack_take || place_take;
  assign take_fire = unpack_take && i_take_gnt;

  // Claims that were never taken go back after the last B
  assign o_release_valid = (state_r == S_RELEASE) && (o_release_count != '0);
  assign o_release_count = COUNT_W'(PAGE_CHUNKS) - (is_unpack ? take_count_r : place_chunks);

  // Lock and unlock
  assign o_lock_req_valid = (state_r == S_LOCK);
  assign o_unlock_valid = (state_r == S_UNLOCK);
  assign o_unlock_write = !skip_r;
  assign o_unlock_entry = is_unpack ? unpack_entry : pack_entry;

  // Decide under the lock against the region's current target
  imc_mig_decide u_decide (
    .i_kind(req_r.kind),
    .i_full(req_r.full),
    .i_cmd(req_r.cmd),
    .i_header(entry_r.header),
    .i_region(i_region),
    .i_base_usable(i_base_usable),
    .i_base_retiring(i_base_retiring),
    .o_op(decide_op),
    .o_run(decide_run),
    .o_select_base(select_base)
  );

  assign decide = (state_r == S_DECIDE) && i_region_valid;

  // Take the region's base in the cycle that checks it is usable. The reference then
  // keeps a retirement from completing while the lines are compressed against it.
  assign o_ref_inc_valid = decide && select_base;
  assign o_ref_inc_idx = i_region.base_idx;

  // Release the old entry's base and an unused selection as the new entry is written
  assign unlock_fire = o_unlock_valid && i_unlock_ready;
  assign keep_base = !skip_r && !is_unpack && pack_entry.header.base_valid;
  assign o_ref_dec_valid[0] = unlock_fire && !skip_r && entry_r.header.base_valid;
  assign o_ref_dec_idx[0] = entry_r.header.base_idx;
  assign o_ref_dec_valid[1] = unlock_fire && base_valid_r && !keep_base;
  assign o_ref_dec_idx[1] = base_idx_r;

  // Field of the line under scan
  assign line = line_r[LINE_W-1:0];
  assign field = entry_r.field[line];
  assign scan_done = line_r[LINE_W];

  // Read IDs go out and come back in order
  always_comb begin
    o_ar = '0;
    o_ar.addr = ADDR_W'({entry_r.ptr[field.offset[7:5]], field.offset[4:2], 6'b0});
    o_ar.id = DNID_MIG_RD_BASE | id_t'({SLOT, issue_id_r});
    o_ar.len = '0;
    o_ar.ctx.code = field.code;
    o_ar.ctx.gran = field.offset[1:0];
    o_ar.ctx.base_valid = entry_r.header.base_valid;
    o_ar.ctx.base_idx = entry_r.header.base_idx;
    o_ar.ctx.counted = 1'b0;
    o_ar.ctx.epoch = 1'b0;
  end

  // Read every stored line. An unpack writes ZERO lines as zero beats, a pack leaves
  // them out. POISON lines are passed over, and so are lines with an invalid code, which
  // own no slot and become POISON with a report.
  assign line_invalid = !code_is_valid(field.code);
  assign line_poison = (field.code == CODE_POISON) || line_invalid;
  assign o_ar_valid = (state_r == S_SCAN) && !scan_done && (flight_r != FLIGHT_W'(READ_IDS))
                      && (field.code != CODE_ZERO) && !line_poison;
  assign o_zero_valid = (state_r == S_SCAN) && !scan_done && (field.code == CODE_ZERO) && is_unpack;
  assign o_zero_addr = unpacked_addr(unpack_ptr_r[line[5:3]], line[2:0]);
  assign pass_line = (state_r == S_SCAN) && !scan_done
                     && ((field.code == CODE_POISON) || (line_invalid && !o_code_err)
                         || (field.code == CODE_ZERO && !is_unpack));
  assign ar_fire = o_ar_valid && i_ar_ready;
  assign zero_fire = o_zero_valid && i_zero_ready;
  assign o_next_id = next_id_r;

  // Returned line at the line buffer head
  assign o_ret_pack = !is_unpack;
  assign o_ret_line = rd_line_r[i_ret_id];
  assign o_ret_addr = unpacked_addr(unpack_ptr_r[o_ret_line[5:3]], o_ret_line[2:0]);
  assign o_base_valid = base_valid_r;
  assign o_base_idx = base_idx_r;

  // Compressed lines are placed with the bump rule
  imc_mig_place u_place (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_valid(i_rsp_valid),
    .i_line(i_rsp.line),
    .i_code(i_rsp.code),
    .i_granules(i_rsp.granules),
    .i_data(i_rsp.data),
    .o_ready(place_ready),
    .i_flush(state_r == S_FLUSH),
    .o_empty(place_empty),
    .o_take(place_take),
    .i_take_gnt(i_take_gnt && !unpack_take),
    .i_take_chunk(i_take_chunk),
    .o_field_valid(place_field_valid),
    .o_field_line(place_field_line),
    .o_field(place_field),
    .o_skipped(place_skipped),
    .o_w_valid(o_blk_valid),
    .o_w_addr(o_blk_addr),
    .o_w_data(o_blk_data),
    .o_w_strb(o_blk_strb),
    .o_w_rec(blk_rec),
    .i_w_ready(i_blk_ready),
    .o_bump(place_bump),
    .o_chunks(place_chunks),
    .o_ptr(place_ptr)
  );

  assign o_rsp_ready = place_ready;

  // Every write waits here for its B, which returns in order
  assign write_push  = zero_fire || i_ret_write || (o_blk_valid && i_blk_ready);

  always_comb begin
    if (o_blk_valid && i_blk_ready) begin
      write_rec = blk_rec;
    end else begin
      write_rec.first = zero_fire ? line : o_ret_line;
      write_rec.last = write_rec.first;
      write_rec.granules = '0;
    end
  end

  imc_fifo #(
    .WIDTH($bits(write_rec_t)),
    .DEPTH(PAGE_LINES)
  ) u_write_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (write_push),
    .i_data (write_rec),
    .o_full (write_queue_full),
    .i_pop  (i_b_valid && !write_queue_empty),
    .o_data (b_rec),
    .o_empty(write_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_b_line = b_rec.first;

  // Fields, poisoned lines and dead granules of the new entry. A pack starts a line with
  // an invalid code as POISON, as it starts a POISON line.
  assign write_failed = i_b_valid && i_b_error && !write_queue_empty;

  always_comb begin
    old_field = entry_r.field;
    for (int index = 0; index < PAGE_LINES; index++) begin
      if (!code_is_valid(entry_r.field[index].code)) old_field[index].code = CODE_POISON;
    end
  end

  imc_mig_entry u_entry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_decide(state_r == S_DECIDE),
    .i_old_field(old_field),
    .i_pass(pass_line),
    .i_pass_line(line),
    .i_pass_poison(line_poison),
    .i_drop(i_ret_drop),
    .i_drop_line(o_ret_line),
    .i_write_failed(write_failed),
    .i_failed_rec(b_rec),
    .i_place_valid(place_field_valid),
    .i_place_line(place_field_line),
    .i_place_field(place_field),
    .i_place_skipped(place_skipped),
    .i_unpack_ptr(unpack_ptr_r),
    .i_pack_ptr(place_ptr),
    .i_pack_chunks(place_chunks),
    .i_pack_bump(place_bump),
    .i_base_valid(base_valid_r),
    .i_base_idx(base_idx_r),
    .o_unpack_entry(unpack_entry),
    .o_pack_entry(pack_entry)
  );

  // Free the old chunks once the new entry is written
  assign free_total   = skip_r ? '0 : entry_r.header.chunks;
  assign o_free_valid = (state_r == S_FREE) && (free_index_r != free_total);
  assign o_free_chunk = entry_r.ptr[free_index_r[2:0]];

  // Report each line passed over for an invalid code. The report shares the engine's one
  // report a cycle, so it waits to be taken, the next such line waits behind it, and the
  // page is not unlocked before it is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_code_err <= 1'b0;
    else if (pass_line && line_invalid) o_code_err <= 1'b1;
    else if (i_code_err_taken) o_code_err <= 1'b0;
  end

  // Operation sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      req_r <= '0;
      op_r <= OP_NONE;
      skip_r <= 1'b0;
      refused_r <= 1'b0;
      take_count_r <= '0;
      line_r <= '0;
      issue_id_r <= '0;
      next_id_r <= '0;
      flight_r <= '0;
      comp_count_r <= '0;
      free_index_r <= '0;
      base_valid_r <= 1'b0;
      o_done <= 1'b0;
      o_refused <= 1'b0;
      o_unpacked <= 1'b0;
      o_packed <= 1'b0;
      o_repacked <= 1'b0;
    end else begin
      o_done <= 1'b0;
      o_refused <= 1'b0;
      o_unpacked <= 1'b0;
      o_packed <= 1'b0;
      o_repacked <= 1'b0;
      if (i_merge_full) req_r.full <= 1'b1;
      if (i_merge_cmd) req_r.cmd <= 1'b1;
      if (i_merge_walk) req_r.walk <= 1'b1;

      // Read IDs in flight until their line leaves the line buffer
      if (ar_fire) issue_id_r <= issue_id_r + 1'b1;
      if (i_taken) next_id_r <= next_id_r + 1'b1;
      flight_r <= flight_r + FLIGHT_W'(ar_fire)
                  - FLIGHT_W'(i_ret_write || i_ret_comp || i_ret_drop);
      comp_count_r <= comp_count_r + COMP_CNT_W'(i_ret_comp)
                      - COMP_CNT_W'(i_rsp_valid && place_ready);

      unique case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r <= S_CLAIM;
            req_r <= i_req;
            op_r <= OP_NONE;
            skip_r <= 1'b0;
            refused_r <= 1'b0;
            take_count_r <= '0;
            line_r <= '0;
            free_index_r <= '0;
          end
        end
        S_CLAIM: begin
          if (o_claim_valid && i_claim_gnt) state_r <= S_LOCK;
        end
        S_LOCK: begin
          if (i_lock_req_ready) state_r <= S_LOCK_WAIT;
        end
        // A refused lock leaves the page alone and only returns the claim
        S_LOCK_WAIT: begin
          if (i_lock_gnt_valid && i_lock_gnt_error) begin
            skip_r <= 1'b1;
            refused_r <= 1'b1;
            state_r <= S_RELEASE;
          end else if (i_lock_gnt_valid) begin
            state_r <= S_DECIDE;
          end
        end
        S_DECIDE: begin
          if (decide) begin
            op_r <= decide_op;
            base_valid_r <= select_base;
            if (!decide_run) begin
              skip_r  <= 1'b1;
              state_r <= S_UNLOCK;
            end else begin
              state_r <= (decide_op == OP_UNPACK) ? S_TAKE : S_SCAN;
            end
          end
        end
        S_TAKE: begin
          if (take_fire) begin
            take_count_r <= take_count_r + 1'b1;
            if (take_count_r == COUNT_W'(PAGE_CHUNKS - 1)) state_r <= S_SCAN;
          end
        end
        S_SCAN: begin
          if (!scan_done) begin
            if (ar_fire || zero_fire || pass_line) line_r <= line_r + 1'b1;
          end else if (is_unpack) begin
            state_r <= S_DRAIN;
          end else if ((flight_r == '0) && (comp_count_r == '0) && !i_rsp_valid) begin
            state_r <= S_FLUSH;
          end
        end
        S_FLUSH: begin
          if (place_empty) state_r <= S_DRAIN;
        end
        S_DRAIN: begin
          if ((flight_r == '0) && write_queue_empty && !o_code_err) state_r <= S_UNLOCK;
        end
        S_UNLOCK: begin
          if (i_unlock_ready) begin
            state_r <= S_RELEASE;
            base_valid_r <= 1'b0;
          end
        end
        S_RELEASE: begin
          if (!o_release_valid || i_release_gnt) state_r <= S_FREE;
        end
        S_FREE: begin
          if (o_free_valid && i_free_ready) begin
            free_index_r <= free_index_r + 1'b1;
          end else if (!o_free_valid) begin
            state_r <= S_IDLE;
            o_done <= 1'b1;
            o_refused <= refused_r;
            o_unpacked <= !skip_r && (op_r == OP_UNPACK);
            o_packed <= !skip_r && (op_r == OP_PACK);
            o_repacked <= !skip_r && (op_r == OP_REPACK);
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Entry, chunks and read lines need no reset
  always_ff @(posedge i_clk) begin
    if (take_fire) unpack_ptr_r[take_count_r[2:0]] <= i_take_chunk;
    if (state_r == S_LOCK_WAIT && i_lock_gnt_valid) entry_r <= i_lock_gnt_entry;
    if (ar_fire) rd_line_r[issue_id_r] <= line;
    if (decide) base_idx_r <= i_region.base_idx;
  end

`ifndef SYNTHESIS
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lock_held_r <= 1'b0;
    else if (i_lock_gnt_valid && !i_lock_gnt_error) lock_held_r <= 1'b1;
    else if (o_unlock_valid && i_unlock_ready) lock_held_r <= 1'b0;
  end

  a_lock_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {S_DECIDE, S_TAKE, S_SCAN, S_FLUSH, S_DRAIN, S_UNLOCK}) |-> lock_held_r)
  else $error("slot %0d works on a page it has not locked", SLOT);
  a_lock_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lock_gnt_valid |-> (state_r == S_LOCK_WAIT) && !lock_held_r)
  else $error("slot %0d got a lock it did not ask for", SLOT);
  a_unlock_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unlock_valid |-> lock_held_r)
  else $error("slot %0d unlocks a page it does not hold", SLOT);
  a_refused_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refused_r |-> !o_take && !o_ar_valid && !o_zero_valid && !o_blk_valid && !o_unlock_valid)
  else $error("slot %0d works on a page whose lock was refused", SLOT);
  a_code_err_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_err_taken |-> o_code_err)
  else $error("slot %0d invalid-code report taken while none is held", SLOT);
  a_read_valid_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> code_is_valid(
      o_ar.ctx.code
  ) && (o_ar.ctx.code != CODE_POISON))
  else $error("slot %0d reads a line that owns no slot", SLOT);
  a_take_in_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_fire |-> (take_count_r < COUNT_W'(PAGE_CHUNKS)))
  else $error("slot %0d took more chunks than it claimed", SLOT);
  a_take_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> lock_held_r)
  else $error("slot %0d takes a chunk outside the lock", SLOT);
  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fire |-> !taken_before(
      i_take_chunk, unpack_ptr_r, take_count_r
  ))
  else $error("slot %0d took one chunk twice", SLOT);
  a_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ret_write || i_ret_comp || i_ret_drop) |-> flight_r != '0)
  else $error("slot %0d line returned with no read in flight", SLOT);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> comp_count_r != '0)
  else $error("slot %0d compressed line it did not send", SLOT);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !write_queue_empty)
  else $error("slot %0d write response without a write", SLOT);
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_push |-> !write_queue_full)
  else $error("slot %0d write queue overflow", SLOT);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {zero_fire, i_ret_write, o_blk_valid && i_blk_ready}
  ))
  else $error("slot %0d two writes in one cycle", SLOT);
  a_release_after_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_valid |-> write_queue_empty && (flight_r == '0))
  else $error("slot %0d releases claims with writes outstanding", SLOT);
  a_unpacked_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unlock_valid && o_unlock_write && (o_unlock_entry.header.state == PAGE_UNPACKED)
    |-> unpacked_fields_ok(
      o_unlock_entry
  ))
  else $error("slot %0d writes an UNPACKED entry with a line out of its RAW slot", SLOT);
  a_packed_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unlock_valid && o_unlock_write && (o_unlock_entry.header.state == PAGE_PACKED)
    |-> packed_layout_ok(
      o_unlock_entry
  ))
  else $error("slot %0d writes a PACKED entry whose slots and dead count disagree", SLOT);

  a_base_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    base_valid_r |-> (state_r inside {S_SCAN, S_FLUSH, S_DRAIN, S_UNLOCK}))
  else $error("slot %0d holds a base reference outside a pack", SLOT);
  a_entry_base_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unlock_valid && o_unlock_write && o_unlock_entry.header.base_valid
    |-> base_valid_r && (o_unlock_entry.header.base_idx == base_idx_r))
  else $error("slot %0d writes an entry with a base it did not take", SLOT);
  a_select_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_inc_valid |-> i_base_usable[o_ref_inc_idx] && !i_base_retiring[o_ref_inc_idx])
  else $error("slot %0d took base %0d, which is not usable", SLOT, o_ref_inc_idx);

  function automatic logic taken_before(chunk_t chunk, chunk_t [PAGE_CHUNKS-1:0] taken,
                                        logic [COUNT_W-1:0] count);
    taken_before = 1'b0;
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      if (COUNT_W'(index) < count && taken[index] == chunk) taken_before = 1'b1;
    end
  endfunction

  // Only the line fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic unpacked_fields_ok(entry_t entry);
    unpacked_fields_ok = 1'b1;
    for (int index = 0; index < PAGE_LINES; index++) begin
      if (!(entry.field[index].code inside {CODE_RAW, CODE_POISON})
          || entry.field[index].offset != OFFSET_W'(4 * index)) begin
        unpacked_fields_ok = 1'b0;
      end
    end
  endfunction

  // Slot sizes plus dead granules make the bump, and the chunks cover the bump
  function automatic logic packed_layout_ok(entry_t entry);
    int total;
    total = int'(entry.header.dead);
    for (int index = 0; index < PAGE_LINES; index++) begin
      total += int'(code_granules(entry.field[index].code));
    end
    packed_layout_ok = (total == int'(entry.header.bump))
                       && (int'(entry.header.chunks) == (int'(entry.header.bump) + 31) / 32)
                       && (entry.header.chunks != '0 || !entry.header.base_valid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
