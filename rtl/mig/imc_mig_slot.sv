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
  output logic o_active,
  output mig_req_t o_req,
  output logic o_done,
  output logic o_unpacked,

  // Claim and takes
  output logic o_claim_req,
  input logic i_claim_turn,
  output logic o_claim_valid,
  output logic [COUNT_W-1:0] o_claim_count,
  output logic [COUNT_W-1:0] o_claim_present,
  output logic o_claim_full,
  input logic i_claim_gnt,
  output logic o_take,
  input logic i_take_valid,
  input chunk_t i_take_chunk,

  // Page lock
  output logic   o_lock_req_valid,
  input  logic   i_lock_req_ready,
  input  logic   i_lock_gnt_valid,
  input  entry_t i_lock_gnt_entry,
  output logic   o_unlock_valid,
  output logic   o_unlock_write,
  output entry_t o_unlock_entry,
  input  logic   i_unlock_ready,

  // Line reads and their return
  output logic o_ar_valid,
  output dn_ar_t o_ar,
  input logic i_ar_ready,
  input logic [READ_ID_W-1:0] i_ret_id,
  output line_t o_ret_line,
  output addr_t o_ret_addr,
  input logic i_ret_write,
  input logic i_ret_drop,

  // Zero-line writes
  output logic  o_zero_valid,
  output addr_t o_zero_addr,
  input  logic  i_zero_ready,

  // Write responses
  input  logic  i_b_valid,
  input  logic  i_b_error,
  output line_t o_b_line,

  // Frees of old or unused chunks
  output logic   o_free_valid,
  output chunk_t o_free_chunk,
  input  logic   i_free_ready
);

  localparam int unsigned LINE_CNT_W = LINE_W + 1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CLAIM,
    S_TAKE,
    S_LOCK,
    S_LOCK_WAIT,
    S_SCAN,
    S_DRAIN,
    S_UNLOCK,
    S_FREE
  } slot_state_e;

  slot_state_e state_r;
  mig_req_t req_r;
  entry_t entry_r;
  chunk_t [PAGE_CHUNKS-1:0] new_ptr_r;
  logic [COUNT_W-1:0] take_count_r;
  logic [LINE_CNT_W-1:0] line_r;
  logic [PAGE_LINES-1:0] poison_r;
  logic [PAGE_LINES-1:0] poison_nxt;
  logic [READ_IDS-1:0] rd_busy_r;
  line_t rd_line_r[READ_IDS];
  logic skip_r;
  logic [COUNT_W-1:0] free_index_r;
  logic [COUNT_W-1:0] free_total;

  field_t field;
  line_t line;
  logic scan_done;
  logic id_free;
  logic [READ_ID_W-1:0] id_next;
  logic ar_fire;
  logic zero_fire;
  logic poison_skip;
  logic take_fire;

  logic write_queue_full;
  logic write_queue_empty;
  logic write_push;
  line_t write_line;
  entry_t new_entry;

  assign o_active = (state_r != S_IDLE);
  assign o_req = req_r;

  // Claim all eight chunks, then take them before the lock
  assign o_claim_req = (state_r == S_CLAIM) || (state_r == S_TAKE);
  assign o_claim_valid = (state_r == S_CLAIM) && i_claim_turn;
  assign o_claim_count = COUNT_W'(PAGE_CHUNKS);
  assign o_claim_present = '0;
  assign o_claim_full = req_r.full;
  assign o_take = (state_r == S_TAKE) && i_claim_turn;
  assign take_fire = o_take && i_take_valid;

  // Lock and unlock
  assign o_lock_req_valid = (state_r == S_LOCK);
  assign o_unlock_valid = (state_r == S_UNLOCK);
  assign o_unlock_write = !skip_r;
  assign o_unlock_entry = new_entry;

  // Field of the line under scan
  assign line = line_r[LINE_W-1:0];
  assign field = entry_r.field[line];
  assign scan_done = line_r[LINE_W];

  // Lowest free read ID
  always_comb begin
    id_free = 1'b0;
    id_next = '0;
    for (int id = READ_IDS - 1; id >= 0; id--) begin
      if (!rd_busy_r[id]) begin
        id_free = 1'b1;
        id_next = READ_ID_W'(id);
      end
    end
  end

  // Read every stored line, write ZERO lines as zero beats, pass over POISON
  always_comb begin
    o_ar = '0;
    o_ar.addr = ADDR_W'({entry_r.ptr[field.offset[7:5]], field.offset[4:2], 6'b0});
    o_ar.id = DNID_MIG_RD_BASE | id_t'({SLOT, id_next});
    o_ar.len = '0;
    o_ar.ctx.code = field.code;
    o_ar.ctx.gran = field.offset[1:0];
    o_ar.ctx.base_valid = entry_r.header.base_valid;
    o_ar.ctx.base_idx = entry_r.header.base_idx;
    o_ar.ctx.counted = 1'b0;
    o_ar.ctx.epoch = 1'b0;
  end

  assign o_ar_valid = (state_r == S_SCAN) && !scan_done && id_free
                      && (field.code != CODE_ZERO) && (field.code != CODE_POISON);
  assign o_zero_valid = (state_r == S_SCAN) && !scan_done && (field.code == CODE_ZERO);
  assign o_zero_addr = unpacked_addr(new_ptr_r[line[5:3]], line[2:0]);
  assign poison_skip = (state_r == S_SCAN) && !scan_done && (field.code == CODE_POISON);
  assign ar_fire = o_ar_valid && i_ar_ready;
  assign zero_fire = o_zero_valid && i_zero_ready;

  // Returned line of the line buffer head
  assign o_ret_line = rd_line_r[i_ret_id];
  assign o_ret_addr = unpacked_addr(new_ptr_r[o_ret_line[5:3]], o_ret_line[2:0]);

  // Lines written wait here for their B, which returns in order
  assign write_push = zero_fire || i_ret_write;
  assign write_line = zero_fire ? line : o_ret_line;

  imc_fifo #(
    .WIDTH(LINE_W),
    .DEPTH(PAGE_LINES)
  ) u_write_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (write_push),
    .i_data (write_line),
    .o_full (write_queue_full),
    .i_pop  (i_b_valid && !write_queue_empty),
    .o_data (o_b_line),
    .o_empty(write_queue_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lines that end as POISON
  always_comb begin
    poison_nxt = poison_r;
    if (poison_skip) poison_nxt[line] = 1'b1;
    if (i_ret_drop) poison_nxt[o_ret_line] = 1'b1;
    if (i_b_valid && i_b_error && !write_queue_empty) poison_nxt[o_b_line] = 1'b1;
  end

  // New entry: every line RAW at granule 4L of the new chunks
  always_comb begin
    new_entry = '0;
    for (int index = 0; index < PAGE_LINES; index++) begin
      new_entry.field[index].code   = poison_r[index] ? CODE_POISON : CODE_RAW;
      new_entry.field[index].offset = OFFSET_W'(4 * index);
    end
    new_entry.ptr = new_ptr_r;
    new_entry.header.state = PAGE_UNPACKED;
    new_entry.header.chunks = COUNT_W'(PAGE_CHUNKS);
    new_entry.header.bump = BUMP_W'(PAGE_GRANULES);
  end

  // Free the old chunks after a write, or the new ones when nothing was needed
  assign free_total   = skip_r ? COUNT_W'(PAGE_CHUNKS) : entry_r.header.chunks;
  assign o_free_valid = (state_r == S_FREE) && (free_index_r != free_total);
  assign o_free_chunk = skip_r ? new_ptr_r[free_index_r[2:0]] : entry_r.ptr[free_index_r[2:0]];

  // Operation sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      req_r <= '0;
      take_count_r <= '0;
      line_r <= '0;
      poison_r <= '0;
      rd_busy_r <= '0;
      skip_r <= 1'b0;
      free_index_r <= '0;
      o_done <= 1'b0;
      o_unpacked <= 1'b0;
    end else begin
      o_done <= 1'b0;
      o_unpacked <= 1'b0;
      poison_r <= poison_nxt;
      if (i_merge_full) req_r.full <= 1'b1;
      if (i_merge_cmd) req_r.cmd <= 1'b1;

      // Read IDs come back once the line leaves the line buffer
      for (int id = 0; id < READ_IDS; id++) begin
        if ((i_ret_write || i_ret_drop) && (i_ret_id == READ_ID_W'(id))) rd_busy_r[id] <= 1'b0;
      end
      if (ar_fire) rd_busy_r[id_next] <= 1'b1;

      unique case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r <= S_CLAIM;
            req_r <= i_req;
            take_count_r <= '0;
            line_r <= '0;
            poison_r <= '0;
            skip_r <= 1'b0;
            free_index_r <= '0;
          end
        end
        S_CLAIM: begin
          if (o_claim_valid && i_claim_gnt) state_r <= S_TAKE;
        end
        S_TAKE: begin
          if (take_fire) begin
            take_count_r <= take_count_r + 1'b1;
            if (take_count_r == COUNT_W'(PAGE_CHUNKS - 1)) state_r <= S_LOCK;
          end
        end
        S_LOCK: begin
          if (i_lock_req_ready) state_r <= S_LOCK_WAIT;
        end
        S_LOCK_WAIT: begin
          if (i_lock_gnt_valid) begin
            // A page that is already unpacked needs no work
            if (i_lock_gnt_entry.header.state == PAGE_UNPACKED) begin
              skip_r  <= 1'b1;
              state_r <= S_UNLOCK;
            end else begin
              state_r <= S_SCAN;
            end
          end
        end
        S_SCAN: begin
          if (scan_done) state_r <= S_DRAIN;
          else if (ar_fire || zero_fire || poison_skip) line_r <= line_r + 1'b1;
        end
        S_DRAIN: begin
          if ((rd_busy_r == '0) && write_queue_empty) state_r <= S_UNLOCK;
        end
        S_UNLOCK: begin
          if (i_unlock_ready) state_r <= S_FREE;
        end
        S_FREE: begin
          if (o_free_valid && i_free_ready) begin
            free_index_r <= free_index_r + 1'b1;
          end else if (!o_free_valid) begin
            state_r <= S_IDLE;
            o_done <= 1'b1;
            o_unpacked <= !skip_r;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Entry and chunk registers need no reset
  always_ff @(posedge i_clk) begin
    if (take_fire) new_ptr_r[take_count_r[2:0]] <= i_take_chunk;
    if (state_r == S_LOCK_WAIT && i_lock_gnt_valid) entry_r <= i_lock_gnt_entry;
    if (ar_fire) rd_line_r[id_next] <= line;
  end

`ifndef SYNTHESIS
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lock_held_r <= 1'b0;
    else if (i_lock_gnt_valid) lock_held_r <= 1'b1;
    else if (o_unlock_valid && i_unlock_ready) lock_held_r <= 1'b0;
  end

  a_lock_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {S_SCAN, S_DRAIN, S_UNLOCK}) |-> lock_held_r)
  else $error("slot %0d works on a page it has not locked", SLOT);
  a_lock_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lock_gnt_valid |-> (state_r == S_LOCK_WAIT) && !lock_held_r)
  else $error("slot %0d got a lock it did not ask for", SLOT);
  a_unlock_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unlock_valid |-> lock_held_r)
  else $error("slot %0d unlocks a page it does not hold", SLOT);
  a_take_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_fire |-> (take_count_r < COUNT_W'(PAGE_CHUNKS)))
  else $error("slot %0d took more chunks than it claimed", SLOT);
  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fire |-> !taken_before(
      i_take_chunk, new_ptr_r, take_count_r
  ))
  else $error("slot %0d took one chunk twice", SLOT);
  a_ret_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ret_write || i_ret_drop) |-> rd_busy_r[i_ret_id])
  else $error("slot %0d line returned on an idle read ID", SLOT);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !write_queue_empty)
  else $error("slot %0d write response without a write", SLOT);
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_push |-> !write_queue_full)
  else $error("slot %0d write queue overflow", SLOT);
  a_unpacked_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_unlock_valid && o_unlock_write && (o_unlock_entry.header.state == PAGE_UNPACKED)
    |-> unpacked_fields_ok(
      o_unlock_entry
  ))
  else $error("slot %0d writes an UNPACKED entry with a line out of its RAW slot", SLOT);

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
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
