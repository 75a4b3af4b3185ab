// Metadata page lock slots

module imc_meta_lock
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned SLOTS = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Lock requests
  input  logic  i_req_valid,
  input  logic  i_req_slot,
  input  page_t i_req_page,
  output logic  o_req_ready,

  // Lookup of the page, and its result in stage 1
  output logic o_lookup_valid,
  output logic o_lookup_slot,
  output page_t o_lookup_page,
  input logic i_lookup_take,
  input logic i_result_valid,
  input logic i_result_slot,
  input logic [ROW_W-1:0] i_result_row,
  input logic i_result_locked,
  input logic i_retry,

  // Failed fill of a page
  input logic  i_fill_fail,
  input page_t i_fill_page,

  // Pins drained, then the whole entry is read
  output logic [SLOTS-1:0][ROW_W-1:0] o_row,
  input logic [SLOTS-1:0] i_pins_clear,
  output logic o_read_valid,
  output logic o_read_slot,
  input logic i_read_take,

  // Lock refused after a failed fill
  output logic  o_refuse_valid,
  output logic  o_refuse_slot,
  output page_t o_refuse_page,
  input  logic  i_refuse_take,

  // Unlock
  output logic [SLOTS-1:0] o_held,
  input logic i_unlock_take,
  input logic i_unlock_slot
);

  localparam int unsigned RETRY_W = 4;

  typedef enum logic [3:0] {
    LS_IDLE,
    LS_LOOKUP,
    LS_PEND,
    LS_WAIT,
    LS_DRAIN,
    LS_READ,
    LS_GRANT,
    LS_HELD,
    LS_REFUSE
  } lock_state_e;

  lock_state_e [SLOTS-1:0] state_r;
  lock_state_e [SLOTS-1:0] state_nxt;
  page_t [SLOTS-1:0] page_r;
  page_t [SLOTS-1:0] page_nxt;
  logic lookup_valid_r;
  logic lookup_slot_r;
  page_t lookup_page_r;
  logic lookup_valid_nxt;
  logic lookup_slot_nxt;
  logic [SLOTS-1:0][ROW_W-1:0] row_r;
  logic [RETRY_W-1:0] retry_r;
  logic [SLOTS-1:0] owner;
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] fill_failed;
  logic [SLOTS-1:0] taken_elsewhere;

  assign o_req_ready = i_rst_n && (state_r[i_req_slot] == LS_IDLE);

  // Lowest slot first for the lookup, the read and the refusal
  always_comb begin
    o_read_valid = 1'b0;
    o_read_slot = 1'b0;
    o_refuse_valid = 1'b0;
    o_refuse_slot = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (state_r[slot] == LS_READ) begin
        o_read_valid = 1'b1;
        o_read_slot  = 1'(slot);
      end
      if (state_r[slot] == LS_REFUSE) begin
        o_refuse_valid = 1'b1;
        o_refuse_slot  = 1'(slot);
      end
    end
    o_refuse_page = page_r[o_refuse_slot];
    for (int slot = 0; slot < SLOTS; slot++) o_held[slot] = (state_r[slot] == LS_HELD);
  end

  assign o_row = row_r;

  // Owners, and the slots that a failed fill of their page refuses
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      owner[slot] = (state_r[slot] == LS_DRAIN) || (state_r[slot] == LS_READ)
                    || (state_r[slot] == LS_GRANT) || (state_r[slot] == LS_HELD);
      waiting[slot] = (state_r[slot] == LS_LOOKUP) || (state_r[slot] == LS_PEND)
                      || (state_r[slot] == LS_WAIT);
      fill_failed[slot] = waiting[slot] && i_fill_fail && (i_fill_page == page_r[slot]);
    end

    // A slot never takes a page that the other slot owns, even if its lookup found the entry
    // unlocked, so one owner per page holds without relying on the tags
    taken_elsewhere[0] = owner[1] && (page_r[1] == page_r[0]);
    taken_elsewhere[1] = owner[0] && (page_r[0] == page_r[1]);
  end

  // Slot states
  always_comb begin
    state_nxt = state_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      unique case (state_r[slot])
        LS_LOOKUP: if (i_lookup_take && (o_lookup_slot == 1'(slot))) state_nxt[slot] = LS_PEND;
        LS_PEND: begin
          if (i_result_valid && (i_result_slot == 1'(slot))) begin
            state_nxt[slot] = (i_result_locked && !taken_elsewhere[slot]) ? LS_DRAIN : LS_WAIT;
          end
        end
        // Retry on any event, and now and then without one
        LS_WAIT:   if (i_retry || (retry_r == '0)) state_nxt[slot] = LS_LOOKUP;
        LS_DRAIN:  if (i_pins_clear[slot]) state_nxt[slot] = LS_READ;
        LS_READ:   if (i_read_take && (o_read_slot == 1'(slot))) state_nxt[slot] = LS_GRANT;
        LS_GRANT:  state_nxt[slot] = LS_HELD;
        LS_HELD:   if (i_unlock_take && (i_unlock_slot == 1'(slot))) state_nxt[slot] = LS_IDLE;
        LS_REFUSE: if (i_refuse_take && (o_refuse_slot == 1'(slot))) state_nxt[slot] = LS_IDLE;
        default:   ;
      endcase

      // Refuse a waiting slot whose page failed to fill
      if (fill_failed[slot] && !(i_result_valid && (i_result_slot == 1'(slot))
                                 && i_result_locked)) begin
        state_nxt[slot] = LS_REFUSE;
      end
    end
    if (i_req_valid && o_req_ready) state_nxt[i_req_slot] = LS_LOOKUP;
  end

  always_comb begin
    page_nxt = page_r;
    if (i_req_valid && o_req_ready) page_nxt[i_req_slot] = i_req_page;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: LS_IDLE};
      retry_r <= '0;
    end else begin
      state_r <= state_nxt;
      retry_r <= retry_r + 1'b1;
    end
  end

  // Page and entry row of each slot
  always_ff @(posedge i_clk) begin
    page_r <= page_nxt;
    if (i_result_valid) row_r[i_result_slot] <= i_result_row;
  end

  // Choose the next lookup from the next states, so the cache's tag compare and RAM address
  // start at a register
  always_comb begin
    lookup_valid_nxt = 1'b0;
    lookup_slot_nxt  = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (state_nxt[slot] == LS_LOOKUP) begin
        lookup_valid_nxt = 1'b1;
        lookup_slot_nxt  = 1'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lookup_valid_r <= 1'b0;
    else lookup_valid_r <= lookup_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    lookup_slot_r <= lookup_slot_nxt;
    lookup_page_r <= page_nxt[lookup_slot_nxt];
  end

  assign o_lookup_valid = lookup_valid_r;
  assign o_lookup_slot  = lookup_slot_r;
  assign o_lookup_page  = lookup_page_r;

`ifndef SYNTHESIS
  a_lookup_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lookup_valid |-> (state_r[o_lookup_slot] == LS_LOOKUP) && (o_lookup_page == page_r[o_lookup_slot])
    && !((o_lookup_slot == 1'b1) && (state_r[0] == LS_LOOKUP)))
  else $error("registered lock lookup differs from the slot states");
  a_lookup_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r[0] == LS_LOOKUP) || (state_r[1] == LS_LOOKUP)) |-> o_lookup_valid)
  else $error("lock lookup waiting but not shown");
  a_grant_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_take |-> o_read_valid)
  else $error("lock read without a request");
  a_refuse_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse_take |-> o_refuse_valid)
  else $error("lock refusal without a request");
  a_result_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && i_result_locked |-> state_r[i_result_slot] == LS_PEND)
  else $error("lock lookup result for a slot that did not ask");
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(owner[0] && owner[1] && (page_r[0] == page_r[1])))
  else $error("two lock slots own one page");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_held_until_unlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (state_r[0] == LS_HELD) && !(i_unlock_take && !i_unlock_slot) |=> (state_r[0] == LS_HELD))
  else $error("lock slot 0 left its lock without an unlock");
  a_held_until_unlock_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (state_r[1] == LS_HELD) && !(i_unlock_take && i_unlock_slot) |=> (state_r[1] == LS_HELD))
  else $error("lock slot 1 left its lock without an unlock");
`endif

endmodule
