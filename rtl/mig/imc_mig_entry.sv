// Page operation entry

module imc_mig_entry
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  // Old fields, taken as the operation decides
  input logic i_decide,
  input field_t [PAGE_LINES-1:0] i_old_field,

  // Lines passed over, dropped on a failed read, or lost in a failed write
  input logic i_pass,
  input line_t i_pass_line,
  input logic i_pass_poison,
  input logic i_drop,
  input line_t i_drop_line,
  input logic i_write_failed,
  input write_rec_t i_failed_rec,

  // Fields of placed lines
  input logic i_place_valid,
  input line_t i_place_line,
  input field_t i_place_field,
  input logic [1:0] i_place_skipped,

  // Layout of the new chunks
  input chunk_t [PAGE_CHUNKS-1:0] i_unpack_ptr,
  input chunk_t [PAGE_CHUNKS-1:0] i_pack_ptr,
  input logic [COUNT_W-1:0] i_pack_chunks,
  input logic [BUMP_W-1:0] i_pack_bump,
  input logic i_base_valid,
  input logic [BASE_IDX_W-1:0] i_base_idx,

  // New entries
  output entry_t o_unpack_entry,
  output entry_t o_pack_entry
);

  logic [PAGE_LINES-1:0] poison_r;
  logic [PAGE_LINES-1:0] poison_nxt;
  field_t [PAGE_LINES-1:0] field_r;
  field_t [PAGE_LINES-1:0] field_nxt;
  logic [DEAD_W-1:0] dead_r;
  logic [DEAD_W-1:0] dead_nxt;
  // Kept as nets so that synthesis does not fold the late failed-write select back into
  // the adders
  (* keep *) logic [DEAD_W-1:0] dead_placed;
  (* keep *) logic [DEAD_W-1:0] dead_failed;
  logic placed_valid_r;
  line_t placed_line_r;
  field_t placed_field_r;
  logic [1:0] placed_skipped_r;

  // Lines of an unpack that end as POISON
  always_comb begin
    poison_nxt = poison_r;
    if (i_pass) poison_nxt[i_pass_line] = i_pass_poison;
    if (i_drop) poison_nxt[i_drop_line] = 1'b1;
    if (i_write_failed) poison_nxt[i_failed_rec.first] = 1'b1;
  end

  // Hold each placed field a cycle, which keeps the field array's wide enables off the
  // placement path. A block's B always comes later than the fields of its lines.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_valid_r   <= 1'b0;
      placed_skipped_r <= '0;
    end else begin
      placed_valid_r   <= i_place_valid;
      placed_skipped_r <= i_place_skipped;
    end
  end

  always_ff @(posedge i_clk) begin
    placed_line_r  <= i_place_line;
    placed_field_r <= i_place_field;
  end

  // Form both dead counts before the failed write is known, and select at the end
  assign dead_placed = dead_r + DEAD_W'(placed_skipped_r);
  assign dead_failed = dead_placed + DEAD_W'(i_failed_rec.granules);
  assign dead_nxt = i_write_failed ? dead_failed : dead_placed;

  // Fields of a pack: placed lines take their slot, failed lines become POISON and the
  // granules they held become dead
  always_comb begin
    field_nxt = field_r;
    if (placed_valid_r) field_nxt[placed_line_r] = placed_field_r;
    if (i_drop) field_nxt[i_drop_line] = '{code: CODE_POISON, offset: '0};
    if (i_write_failed && i_failed_rec.granules != '0) begin
      for (int index = 0; index < PAGE_LINES; index++) begin
        if (LINE_W'(index) >= i_failed_rec.first && LINE_W'(index) <= i_failed_rec.last
            && code_granules(
                field_r[index].code
            ) != '0) begin
          field_nxt[index] = '{code: CODE_POISON, offset: '0};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r <= '0;
      dead_r   <= '0;
    end else if (i_start) begin
      poison_r <= '0;
      dead_r   <= '0;
    end else begin
      poison_r <= poison_nxt;
      dead_r   <= dead_nxt;
    end
  end

  // Fields need no reset. A pack starts from ZERO lines, with POISON lines kept.
  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      for (int index = 0; index < PAGE_LINES; index++) begin
        field_r[index].code   <= (i_old_field[index].code == CODE_POISON) ? CODE_POISON : CODE_ZERO;
        field_r[index].offset <= '0;
      end
    end else begin
      field_r <= field_nxt;
    end
  end

  // Unpacked entry: every line RAW at granule 4L of the new chunks
  always_comb begin
    o_unpack_entry = '0;
    for (int index = 0; index < PAGE_LINES; index++) begin
      o_unpack_entry.field[index].code   = poison_r[index] ? CODE_POISON : CODE_RAW;
      o_unpack_entry.field[index].offset = OFFSET_W'(4 * index);
    end
    o_unpack_entry.ptr = i_unpack_ptr;
    o_unpack_entry.header.state = PAGE_UNPACKED;
    o_unpack_entry.header.chunks = COUNT_W'(PAGE_CHUNKS);
    o_unpack_entry.header.bump = BUMP_W'(PAGE_GRANULES);
  end

  // Packed entry: a page with no chunks holds no base
  always_comb begin
    o_pack_entry = '0;
    o_pack_entry.field = field_r;
    o_pack_entry.ptr = i_pack_ptr;
    o_pack_entry.header.state = PAGE_PACKED;
    o_pack_entry.header.chunks = i_pack_chunks;
    o_pack_entry.header.bump = i_pack_bump;
    o_pack_entry.header.dead = dead_r;
    o_pack_entry.header.base_valid = i_base_valid && (i_pack_chunks != '0);
    o_pack_entry.header.base_idx = (i_base_valid && (i_pack_chunks != '0)) ? i_base_idx : '0;
  end

endmodule
