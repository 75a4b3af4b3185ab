// Migration slot arbiter

module imc_mig_arbiter
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Pages of the slots
  input mig_req_t [SLOTS-1:0] i_slot_req,

  // Claims, takes and releases of the slots
  input logic [SLOTS-1:0] i_slot_claim_req,
  input logic [SLOTS-1:0] i_slot_claim_valid,
  input logic [SLOTS-1:0][COUNT_W-1:0] i_slot_claim_count,
  input logic [SLOTS-1:0][COUNT_W-1:0] i_slot_claim_present,
  input logic [SLOTS-1:0] i_slot_claim_full,
  output logic [SLOTS-1:0] o_slot_claim_turn,
  output logic [SLOTS-1:0] o_slot_claim_gnt,
  input logic [SLOTS-1:0] i_slot_take,
  output logic [SLOTS-1:0] o_slot_take_gnt,
  input logic [SLOTS-1:0] i_slot_release_valid,
  input logic [SLOTS-1:0][COUNT_W-1:0] i_slot_release_count,
  output logic [SLOTS-1:0] o_slot_release_gnt,

  // Chunk allocator
  output logic o_claim_valid,
  output logic [COUNT_W-1:0] o_claim_count,
  output logic [COUNT_W-1:0] o_claim_present,
  output logic o_claim_full,
  input logic i_claim_gnt,
  output logic o_take,
  input logic i_take_valid,
  output logic o_release_valid,
  output logic [COUNT_W-1:0] o_release_count,

  // Locks and unlocks of the slots
  input  logic   [SLOTS-1:0] i_slot_lock_req,
  output logic   [SLOTS-1:0] o_slot_lock_ready,
  output logic   [SLOTS-1:0] o_slot_lock_gnt,
  input  logic   [SLOTS-1:0] i_slot_unlock_valid,
  input  logic   [SLOTS-1:0] i_slot_unlock_write,
  input  entry_t [SLOTS-1:0] i_slot_unlock_entry,
  output logic   [SLOTS-1:0] o_slot_unlock_ready,

  // Metadata cache
  output logic   o_lock_req_valid,
  output logic   o_lock_req_slot,
  output page_t  o_lock_req_page,
  input  logic   i_lock_req_ready,
  input  logic   i_lock_gnt_valid,
  input  logic   i_lock_gnt_slot,
  output logic   o_unlock_valid,
  output logic   o_unlock_slot,
  output page_t  o_unlock_page,
  output logic   o_unlock_write,
  output entry_t o_unlock_entry,
  input  logic   i_unlock_ready,

  // Frees of old chunks
  input logic [SLOTS-1:0] i_slot_free_valid,
  input chunk_t [SLOTS-1:0] i_slot_free_chunk,
  output logic [SLOTS-1:0] o_slot_free_ready,
  output logic o_free_valid,
  output chunk_t o_free_chunk,
  input logic i_free_ready,

  // Base references
  input logic [SLOTS-1:0] i_slot_ref_inc,
  input logic [SLOTS-1:0][BASE_IDX_W-1:0] i_slot_ref_inc_idx,
  input logic [SLOTS-1:0][1:0] i_slot_ref_dec,
  input logic [SLOTS-1:0][1:0][BASE_IDX_W-1:0] i_slot_ref_dec_idx,
  output logic o_ref_inc_valid,
  output logic [BASE_IDX_W-1:0] o_ref_inc_idx,
  output logic [1:0] o_ref_dec_valid,
  output logic [1:0][BASE_IDX_W-1:0] o_ref_dec_idx
);

  logic claim_owner_valid_r;
  logic claim_owner_r;
  logic lock_last_r;
  logic unlock_last_r;
  logic free_last_r;
  logic take_last_r;
  logic release_last_r;
  logic lock_held_r;
  logic unlock_held_r;
  logic free_held_r;
  logic lock_held_pick_r;
  logic unlock_held_pick_r;
  logic free_held_pick_r;
  logic lock_pick;
  logic unlock_pick;
  logic free_pick;
  logic take_pick;
  logic release_pick;

  // Base references: a take from the deciding slot, releases from the unlocking one. Lock
  // grants come one a cycle and a slot decides in the cycle after its grant, so the two
  // slots never take a reference in the same cycle.
  assign o_ref_inc_valid = i_slot_ref_inc != '0;
  assign o_ref_inc_idx   = i_slot_ref_inc[1] ? i_slot_ref_inc_idx[1] : i_slot_ref_inc_idx[0];
  assign o_ref_dec_valid = i_slot_ref_dec[unlock_pick];
  assign o_ref_dec_idx   = i_slot_ref_dec_idx[unlock_pick];

  // One slot at a time claims its chunks. A claim that may use the reserve (a write's
  // unpack, or an operation on the page that one waits for) takes the turn from a claim
  // that waits above the reserve; the allocator then briefly sees the larger need, which
  // is safe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_owner_valid_r <= 1'b0;
      claim_owner_r <= 1'b0;
    end else if (!claim_owner_valid_r || !i_slot_claim_req[claim_owner_r]) begin
      claim_owner_valid_r <= (i_slot_claim_req != '0);
      claim_owner_r <= pick_of_two(i_slot_claim_req, claim_owner_r);
    end else if (!i_claim_gnt && !i_slot_claim_full[claim_owner_r]
                 && i_slot_claim_req[!claim_owner_r] && i_slot_claim_full[!claim_owner_r]) begin
      claim_owner_r <= !claim_owner_r;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_turn
    assign o_slot_claim_turn[slot] = claim_owner_valid_r && (claim_owner_r == 1'(slot))
                                     && i_slot_claim_req[slot];
    assign o_slot_claim_gnt[slot] = i_claim_gnt && o_slot_claim_turn[slot];
  end

  assign o_claim_valid = i_slot_claim_valid[claim_owner_r] && o_slot_claim_turn[claim_owner_r];
  assign o_claim_count = i_slot_claim_count[claim_owner_r];
  assign o_claim_present = i_slot_claim_present[claim_owner_r];
  assign o_claim_full = i_slot_claim_full[claim_owner_r];

  // Takes within each slot's claim, one a cycle
  assign take_pick = pick_of_two(i_slot_take, take_last_r);
  assign o_take = i_slot_take != '0;

  // Claims never taken go back, one slot a cycle
  assign release_pick = pick_of_two(i_slot_release_valid, release_last_r);
  assign o_release_valid = i_slot_release_valid != '0;
  assign o_release_count = i_slot_release_count[release_pick];

  // Lock requests. A stalled request keeps its slot, as do unlocks and frees.
  assign lock_pick = lock_held_r ? lock_held_pick_r : pick_of_two(i_slot_lock_req, lock_last_r);
  assign o_lock_req_valid = i_slot_lock_req != '0;
  assign o_lock_req_slot = lock_pick;
  assign o_lock_req_page = i_slot_req[lock_pick].page;

  // Unlocks
  assign unlock_pick = unlock_held_r ? unlock_held_pick_r : pick_of_two(
      i_slot_unlock_valid, unlock_last_r
  );
  assign o_unlock_valid = i_slot_unlock_valid != '0;
  assign o_unlock_slot = unlock_pick;
  assign o_unlock_page = i_slot_req[unlock_pick].page;
  assign o_unlock_write = i_slot_unlock_write[unlock_pick];
  assign o_unlock_entry = i_slot_unlock_entry[unlock_pick];

  // Frees of old chunks
  assign free_pick = free_held_r ? free_held_pick_r : pick_of_two(i_slot_free_valid, free_last_r);
  assign o_free_valid = i_slot_free_valid != '0;
  assign o_free_chunk = i_slot_free_chunk[free_pick];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_grant
    assign o_slot_take_gnt[slot] = i_take_valid && i_slot_take[slot] && (take_pick == 1'(slot));
    assign o_slot_release_gnt[slot] = i_slot_release_valid[slot] && (release_pick == 1'(slot));
    assign o_slot_lock_ready[slot] = i_lock_req_ready && i_slot_lock_req[slot]
                                     && (lock_pick == 1'(slot));
    assign o_slot_lock_gnt[slot] = i_lock_gnt_valid && (i_lock_gnt_slot == 1'(slot));
    assign o_slot_unlock_ready[slot] = i_unlock_ready && i_slot_unlock_valid[slot]
                                       && (unlock_pick == 1'(slot));
    assign o_slot_free_ready[slot] = i_free_ready && i_slot_free_valid[slot]
                                     && (free_pick == 1'(slot));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_last_r <= 1'b0;
      unlock_last_r <= 1'b0;
      free_last_r <= 1'b0;
      lock_held_r <= 1'b0;
      unlock_held_r <= 1'b0;
      free_held_r <= 1'b0;
      lock_held_pick_r <= 1'b0;
      unlock_held_pick_r <= 1'b0;
      free_held_pick_r <= 1'b0;
      take_last_r <= 1'b0;
      release_last_r <= 1'b0;
    end else begin
      lock_held_r <= o_lock_req_valid && !i_lock_req_ready;
      unlock_held_r <= o_unlock_valid && !i_unlock_ready;
      free_held_r <= o_free_valid && !i_free_ready;
      lock_held_pick_r <= lock_pick;
      unlock_held_pick_r <= unlock_pick;
      free_held_pick_r <= free_pick;
      if (o_lock_req_valid && i_lock_req_ready) lock_last_r <= lock_pick;
      if (o_unlock_valid && i_unlock_ready) unlock_last_r <= unlock_pick;
      if (o_free_valid && i_free_ready) free_last_r <= free_pick;
      if (o_take && i_take_valid) take_last_r <= take_pick;
      if (o_release_valid) release_last_r <= release_pick;
    end
  end

`ifndef SYNTHESIS
  a_one_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_slot_claim_valid))
  else $error("two slots claim at once");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_lock_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_lock_req_valid && !i_lock_req_ready |=> o_lock_req_valid && $stable(
      o_lock_req_slot
  ) && $stable(
      o_lock_req_page
  ))
  else $error("lock request changed while stalled");
  a_unlock_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_unlock_valid && !i_unlock_ready |=> o_unlock_valid && $stable(
      o_unlock_slot
  ) && $stable(
      o_unlock_page
  ) && $stable(
      o_unlock_write
  ))
  else $error("unlock changed while stalled");
  a_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_chunk
  ))
  else $error("free changed while stalled");
  a_one_ref_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_slot_ref_inc))
  else $error("both slots take a base reference at once");
  a_ref_release_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_dec_valid != '0 |-> o_unlock_valid && i_unlock_ready)
  else $error("base reference released outside an unlock");
  a_ref_releases_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_ref_dec[!unlock_pick] == '0)
  else $error("base reference released by a slot that is not unlocking");
`endif

endmodule
