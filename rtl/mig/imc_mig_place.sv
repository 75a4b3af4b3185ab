// Packed page placement

module imc_mig_place
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  // Compressed lines, in line order
  input logic i_valid,
  input line_t i_line,
  input logic [3:0] i_code,
  input logic [GRAN_W-1:0] i_granules,
  input data_t i_data,
  output logic o_ready,

  // Close the last block once every line is placed
  input  logic i_flush,
  output logic o_empty,

  // Fresh chunks, one per chunk the bump enters
  output logic   o_take,
  input  logic   i_take_gnt,
  input  chunk_t i_take_chunk,

  // Field of the line placed
  output logic o_field_valid,
  output line_t o_field_line,
  output field_t o_field,
  output logic [1:0] o_skipped,

  // Block writes, one beat per 64-byte block
  output logic o_w_valid,
  output addr_t o_w_addr,
  output data_t o_w_data,
  output strb_t o_w_strb,
  output write_rec_t o_w_rec,
  input logic i_w_ready,

  // Page layout so far
  output logic [BUMP_W-1:0] o_bump,
  output logic [COUNT_W-1:0] o_chunks,
  output chunk_t [PAGE_CHUNKS-1:0] o_ptr
);

  localparam int unsigned BLOCK_W = OFFSET_W - 2;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    addr_t addr;
    data_t data;
    logic [LINE_GRANULES-1:0] mask;
    write_rec_t rec;
  } block_t;

  logic [BUMP_W-1:0] bump_r;
  logic [COUNT_W-1:0] taken_r;
  chunk_t [PAGE_CHUNKS-1:0] ptr_r;
  logic spare_valid_r;
  logic take_req_r;
  logic take_want;
  logic open_valid_r;
  block_t open_r;
  logic pend_valid_r;
  // The block index of a pending write is no longer compared
  /* verilator lint_off UNUSEDSIGNAL */
  block_t pend_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [GRAN_W-1:0] granules;
  logic fits;
  logic [BUMP_W-1:0] place;
  logic [1:0] skipped;
  logic need_take;
  logic new_block;
  logic room;
  logic consume;
  logic close;
  chunk_t chunk;
  data_t shifted;
  logic [LINE_GRANULES-1:0] mask;

  // Slot of the line under the bump rule
  assign granules = i_granules;
  assign fits = ({1'b0, bump_r[1:0]} + granules) <= GRAN_W'(LINE_GRANULES);
  assign place = fits ? bump_r : {bump_r[BUMP_W-1:2] + 1'b1, 2'b00};
  assign skipped = fits ? 2'd0 : 2'(3'd4 - {1'b0, bump_r[1:0]});
  assign need_take = (place[BUMP_W-1:5] == taken_r);
  assign new_block = !open_valid_r || (place[OFFSET_W-1:2] != open_r.block);

  // A new block moves the open one to the pending register, which must be empty. A line
  // that enters a new chunk asks for it from a register and waits until the chunk is in
  // its pointer, which keeps the take handshake off the placement path.
  assign room = !open_valid_r || !new_block || !pend_valid_r;
  assign take_want = i_valid && (granules != '0) && need_take && !spare_valid_r;
  assign o_take = take_req_r && !spare_valid_r;
  assign o_ready = (granules == '0) || (room && (!need_take || spare_valid_r));
  assign consume = i_valid && o_ready;
  assign close = i_flush && !i_valid && open_valid_r && !pend_valid_r;

  // Align the encoded bytes and strobes to the slot in its block
  assign chunk = ptr_r[place[7:5]];
  assign shifted = i_data << (128 * place[1:0]);
  assign mask = LINE_GRANULES'(((5'b1 << granules) - 1'b1) << place[1:0]);

  assign o_field_valid = consume;
  assign o_field_line = i_line;
  assign o_field.code = i_code;
  assign o_field.offset = (granules == '0) ? '0 : place[OFFSET_W-1:0];
  assign o_skipped = (consume && granules != '0) ? skipped : 2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bump_r <= '0;
      taken_r <= '0;
      spare_valid_r <= 1'b0;
      take_req_r <= 1'b0;
      open_valid_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else if (i_start) begin
      bump_r <= '0;
      taken_r <= '0;
      spare_valid_r <= 1'b0;
      take_req_r <= 1'b0;
      open_valid_r <= 1'b0;
      pend_valid_r <= 1'b0;
    end else begin
      take_req_r <= take_want && !(o_take && i_take_gnt);
      if (o_take && i_take_gnt) spare_valid_r <= 1'b1;
      if (o_w_valid && i_w_ready) pend_valid_r <= 1'b0;
      if (consume && granules != '0) begin
        bump_r <= place + BUMP_W'(granules);
        if (need_take) begin
          taken_r <= taken_r + 1'b1;
          spare_valid_r <= 1'b0;
        end
        if (new_block && open_valid_r) pend_valid_r <= 1'b1;
        open_valid_r <= 1'b1;
      end else if (close) begin
        pend_valid_r <= 1'b1;
        open_valid_r <= 1'b0;
      end
    end
  end

  // Blocks and pointers need no reset
  always_ff @(posedge i_clk) begin
    if (i_start) ptr_r <= '0;
    else if (o_take && i_take_gnt) ptr_r[taken_r[2:0]] <= i_take_chunk;
    if ((consume && granules != '0 && new_block && open_valid_r) || close) pend_r <= open_r;
    if (consume && granules != '0) begin
      if (new_block) begin
        open_r.block <= place[OFFSET_W-1:2];
        open_r.addr <= ADDR_W'({chunk, place[4:2], 6'b0});
        open_r.data <= shifted;
        open_r.mask <= mask;
        open_r.rec.first <= i_line;
        open_r.rec.last <= i_line;
        open_r.rec.granules <= granules;
      end else begin
        open_r.data <= open_r.data | shifted;
        open_r.mask <= open_r.mask | mask;
        open_r.rec.last <= i_line;
        open_r.rec.granules <= open_r.rec.granules + granules;
      end
    end
  end

  // Strobes on the occupied granules only
  always_comb begin
    for (int granule = 0; granule < LINE_GRANULES; granule++) begin
      o_w_strb[GRANULE_BYTES*granule+:GRANULE_BYTES] = {GRANULE_BYTES{pend_r.mask[granule]}};
    end
  end

  assign o_w_valid = pend_valid_r;
  assign o_w_addr = pend_r.addr;
  assign o_w_data = pend_r.data;
  assign o_w_rec = pend_r.rec;
  assign o_empty = !open_valid_r && !pend_valid_r;
  assign o_bump = bump_r;
  assign o_chunks = taken_r;
  assign o_ptr = ptr_r;

`ifndef SYNTHESIS
  a_granules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_granules == code_granules(
      i_code
  ))
  else $error("slot size does not match the code");
  a_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume && granules != '0 |-> 32'(place) + 32'(granules) <= PAGE_GRANULES)
  else $error("packed page grew past eight chunks");
  a_spare_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !spare_valid_r)
  else $error("spare chunk left over at the start of a pack");
  a_take_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume && granules != '0 |-> place[BUMP_W-1:5] <= taken_r)
  else $error("slot placed in a chunk not yet taken");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_addr
  ))
  else $error("block write changed while stalled");
  a_block_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume && granules != '0 && !new_block |-> (open_r.mask & mask) == '0)
  else $error("two slots overlap in one block");
`endif

endmodule
