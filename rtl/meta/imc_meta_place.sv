// Metadata slot placement

module imc_meta_place
  import imc_pkg::*;
  import imc_meta_pkg::*;
(
  input header_t i_hdr,
  input field_t i_field,
  input chunk_t [PAGE_CHUNKS-1:0] i_ptr,
  input line_t i_line,
  input logic [3:0] i_code,
  input logic i_base_valid,
  input logic [BASE_IDX_W-1:0] i_base_idx,
  input logic [WTAG_W-1:0] i_wtag,
  input data_t i_data,
  input data_t i_raw,
  input logic i_chunk_avail,
  input chunk_t i_chunk,

  output place_e o_place,
  output header_t o_hdr,
  output field_t o_field,
  output logic [GRAN_W-1:0] o_granules,
  output logic o_need_chunk,
  output logic [1:0] o_gran,
  output dn_w_t o_w
);

  logic [GRAN_W-1:0] g_new;
  logic [GRAN_W-1:0] g_old;
  logic [BUMP_W-1:0] bump_at;
  logic [2:0] skipped;
  logic [OFFSET_W-1:0] offset;
  chunk_t [PAGE_CHUNKS-1:0] grow_ptr;
  chunk_t ptr;
  logic unused_offset;

  // Strobes of a slot of the given granules at granule 0
  function automatic strb_t slot_strobes(logic [GRAN_W-1:0] granules);
    unique case (granules)
      3'd0:    slot_strobes = '0;
      3'd1:    slot_strobes = strb_t'({16{1'b1}});
      3'd2:    slot_strobes = strb_t'({32{1'b1}});
      3'd3:    slot_strobes = strb_t'({48{1'b1}});
      default: slot_strobes = '1;
    endcase
  endfunction

  // Put the offered chunk in as the next pointer of the page, so the pointer of a bump slot is
  // chosen by its offset alone and the chunk test stays off the address
  always_comb begin
    for (int index = 0; index < PAGE_CHUNKS; index++) begin
      grow_ptr[index] = (COUNT_W'(index) == i_hdr.chunks) ? i_chunk : i_ptr[index];
    end
  end

  // Choose the slot and the new header
  always_comb begin
    g_new = code_granules(i_code);
    g_old = code_granules(i_field.code);
    o_hdr = i_hdr;
    o_field = i_field;
    offset = i_field.offset;
    ptr = i_ptr[i_field.offset[7:5]];
    o_granules = g_new;
    o_need_chunk = 1'b0;
    bump_at = i_hdr.bump;
    skipped = '0;
    o_place = PL_ISSUE;

    if ((i_base_valid != i_hdr.base_valid) || (i_base_valid && (i_base_idx != i_hdr.base_idx))) begin
      o_place = PL_REPLAY;
    end else if (i_hdr.state == PAGE_UNPACKED) begin
      // Fixed raw slot at granule 4L
      offset = {i_line, 2'b00};
      ptr = i_ptr[i_line[5:3]];
      o_granules = '0;
      if (i_field.code == CODE_POISON) o_field = '{code: CODE_RAW, offset: {i_line, 2'b00}};
    end else if (i_code == CODE_ZERO) begin
      o_place = PL_ZERO;
      o_field = '{code: CODE_ZERO, offset: '0};
      o_hdr.dead = i_hdr.dead + DEAD_W'(g_old);
    end else if (g_new <= g_old) begin
      // In place at the old slot
      o_field.code = i_code;
      o_hdr.dead   = i_hdr.dead + DEAD_W'(g_old - g_new);
    end else begin
      // Bump, skipping to the next 64-byte block when the slot would cross it
      if ((3'(i_hdr.bump[1:0]) + g_new) > 3'(LINE_GRANULES)) begin
        bump_at = {i_hdr.bump[BUMP_W-1:2] + 1'b1, 2'b00};
        skipped = 3'(LINE_GRANULES) - 3'(i_hdr.bump[1:0]);
      end
      o_need_chunk = !bump_at[BUMP_W-1] && ({1'b0, bump_at[7:5]} == i_hdr.chunks);
      offset = bump_at[OFFSET_W-1:0];
      ptr = grow_ptr[bump_at[7:5]];
      o_field = '{code: i_code, offset: bump_at[OFFSET_W-1:0]};
      if (bump_at[BUMP_W-1]) begin
        o_place = PL_UNPACK;
      end else if (o_need_chunk && !i_chunk_avail) begin
        o_place = PL_CHUNK;
      end else begin
        o_hdr.bump = bump_at + BUMP_W'(g_new);
        o_hdr.dead = i_hdr.dead + DEAD_W'(g_old) + DEAD_W'(skipped);
        if (o_need_chunk) o_hdr.chunks = i_hdr.chunks + 1'b1;
      end
    end
  end

  // The chunk of the slot is chosen with the pointer above
  assign o_gran = offset[1:0];
  assign unused_offset = ^offset[7:5];

  // Downstream write of the slot, with its data and strobes at granule 0. The caller moves
  // them to the slot's granule, o_gran, after its output register.
  always_comb begin
    o_w.addr = addr_t'({ptr, offset[4:2], 6'b0});
    o_w.id   = DNID_RMW_BASE | id_t'(i_wtag);
    o_w.len  = 1'b0;
    o_w.last = 1'b1;
    if (i_hdr.state == PAGE_UNPACKED) begin
      o_w.data = i_raw;
      o_w.strb = '1;
    end else begin
      o_w.data = i_data;
      o_w.strb = slot_strobes(g_new);
    end
  end

endmodule
