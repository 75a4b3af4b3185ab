// Line compressor

module imc_comp
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_valid,
  input comp_req_t i_req,
  output logic o_ready,
  output logic o_base_read,
  output logic [BASE_IDX_W-1:0] o_base_idx,
  input data_t i_base_data,
  output logic o_valid,
  output comp_rsp_t o_rsp,
  input logic i_ready
);

  localparam int unsigned CODES = 16;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = DATA_W / WORD_W;

  // Element widths in bytes, and the delta variants in code order from B8D1
  localparam int unsigned WIDTHS = 3;
  localparam int unsigned WIDTH_BYTES[WIDTHS] = '{8, 4, 2};
  localparam int unsigned DELTA_VARIANTS = 6;
  localparam int unsigned VARIANT_WIDTH[DELTA_VARIANTS] = '{0, 0, 0, 1, 1, 2};
  localparam int unsigned VARIANT_DELTA_BYTES[DELTA_VARIANTS] = '{1, 2, 4, 1, 2, 1};

  // Base-line mask, its prefix count and the compaction network
  localparam int unsigned MASK_BITS = LINE_BYTES;
  localparam int unsigned GROUPS = MASK_BITS / 8;
  localparam int unsigned GROUP_SUM_W = 4;
  localparam int unsigned WITHIN_W = 3;
  localparam int unsigned PREFIX_LEVELS = $clog2(GROUPS);
  localparam int unsigned SUM_W = $clog2(MASK_BITS) + 1;
  localparam int unsigned SHIFT_W = $clog2(MASK_BITS);
  localparam int unsigned PAYLOAD_BYTES = 40;
  localparam int unsigned BASE1_BYTES = 8;
  localparam int unsigned BASE2_BYTES = 24;
  localparam int unsigned BASE3_BYTES = 40;

  typedef logic [CODES-1:0] code_set_t;
  typedef logic [LINE_BYTES-1:0][7:0] lanes_t;

  logic advance;

  // Stage 1: line registered, zero-base and repeat checks
  logic s1_valid_r;
  comp_req_t s1_req_r;
  logic s1_zero_r;
  logic s1_repeat_r;

  // Stage 2: element differences, base-line mask and its group counts
  logic s2_valid_r;
  comp_req_t s2_req_r;
  logic s2_zero_r;
  logic s2_repeat_r;
  logic [MASK_BITS-1:0] s2_differ_r;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] s2_group_count_r;
  logic [MASK_BITS-1:0][WITHIN_W-1:0] s2_group_rank_r;
  logic [MASK_BITS-1:0] differ;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_count;
  logic [MASK_BITS-1:0][WITHIN_W-1:0] group_rank;
  logic [GROUP_SUM_W-1:0] group_sum;

  // Stage 3: code picked, other encodings selected, compaction shifts
  logic s3_valid_r;
  logic s3_src_r;
  tag_t s3_tag_r;
  page_t s3_page_r;
  line_t s3_line_r;
  logic s3_base_valid_r;
  logic [BASE_IDX_W-1:0] s3_base_idx_r;
  logic [3:0] s3_code_r;
  data_t s3_other_r;
  data_t s3_raw_r;
  logic [MASK_BITS-1:0] s3_differ_r;
  lanes_t s3_lanes_r;
  logic [GROUPS-1:0][SHIFT_W-1:0] s3_group_offset_r;
  logic [MASK_BITS-1:0][WITHIN_W-1:0] s3_group_rank_r;
  logic [DELTA_VARIANTS-1:0] delta_fits;
  data_t [DELTA_VARIANTS-1:0] delta_encoding;
  code_set_t fits;
  code_set_t other_fits;
  logic [3:0] pick;
  logic [3:0] other_pick;
  data_t other_data;
  logic [PREFIX_LEVELS:0][GROUPS-1:0][SUM_W-1:0] prefix;
  logic [GROUPS-1:0][SHIFT_W-1:0] group_offset;
  logic [SUM_W-1:0] same_total;
  lanes_t differ_lanes;

  // Stage 4: packed encoding
  logic s4_valid_r;
  comp_rsp_t s4_rsp_r;
  logic [MASK_BITS-1:0][SHIFT_W-1:0] shift;
  logic [SHIFT_W:0][LINE_BYTES-1:0][7:0] lane_data;
  logic [SHIFT_W:0][LINE_BYTES-1:0] lane_valid;
  logic [SHIFT_W-1:0][LINE_BYTES-1:0][SHIFT_W-1:0] lane_shift;
  data_t base_encoding;
  data_t packed_data;
  logic s3_base_code;

  // Move every stage together, and only when the output is free
  assign advance = !s4_valid_r || i_ready;
  assign o_ready = i_rst_n && advance;

  // Read the base line as a line enters stage 1, and again while it waits there
  // The store gives a line only in the cycle after its read, so a stalled line
  // reads its base again rather than let the waiting input line take the port.
  assign o_base_read = advance ? i_valid && i_req.base_valid : s1_valid_r && s1_req_r.base_valid;
  assign o_base_idx = advance ? i_req.base_idx : s1_req_r.base_idx;

  // Valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  // Check for a zero line and a repeated word
  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      s1_req_r <= i_req;
      s1_zero_r <= ~|i_req.data;
      s1_repeat_r <= i_req.data == {WORDS{i_req.data[WORD_W-1:0]}};
    end
  end

  // Check every delta variant and build its encoding
  for (genvar variant = 0; variant < DELTA_VARIANTS; variant++) begin : g_delta
    localparam int unsigned WIDTH = VARIANT_WIDTH[variant];
    localparam int unsigned ELEMENT_W = WIDTH_BYTES[WIDTH] * 8;
    localparam int unsigned DELTA_W = VARIANT_DELTA_BYTES[variant] * 8;
    localparam int unsigned HIGH_W = ELEMENT_W - DELTA_W;
    localparam int unsigned ELEMENTS = DATA_W / ELEMENT_W;
    localparam int unsigned ENCODING_W = ELEMENT_W + ELEMENTS + ELEMENTS * DELTA_W;

    logic [ELEMENTS-1:0][ELEMENT_W-1:0] element;
    logic [ELEMENTS-1:0][ELEMENT_W-1:0] s1_element;
    logic [ELEMENTS-1:0] near_zero;
    logic [ELEMENTS-1:0] near_base;
    logic [ELEMENTS-1:0][DELTA_W-1:0] difference;
    logic [ELEMENTS-1:0][DELTA_W-1:0] delta;
    logic [ELEMENTS-1:0] s1_near_zero_r;
    logic [ELEMENTS-1:0] s2_near_zero_r;
    logic [ELEMENTS-1:0] s2_near_base_r;
    logic [ELEMENTS-1:0][DELTA_W-1:0] s2_difference_r;
    logic [ENCODING_W-1:0] encoding;

    assign element = i_req.data;
    assign s1_element = s1_req_r.data;

    // Find the elements that fit the delta as signed values by themselves
    for (genvar index = 0; index < ELEMENTS; index++) begin : g_zero_base
      assign near_zero[index] = (&element[index][ELEMENT_W-1:DELTA_W-1])
          || !(|element[index][ELEMENT_W-1:DELTA_W-1]);
    end

    // Subtract the first element from every element, in the delta bits only
    assign difference[0] = '0;
    assign near_base[0]  = 1'b1;

    for (genvar index = 1; index < ELEMENTS; index++) begin : g_explicit_base
      logic [HIGH_W-1:0] high_a;
      logic [HIGH_W-1:0] high_b;
      logic [HIGH_W-1:0] high_propagate;
      logic carry;
      logic stays_zero;
      logic stays_ones;
      logic high_zero;
      logic high_ones;

      imc_comp_adder #(
        .WIDTH(DELTA_W)
      ) u_subtract (
        .i_a(s1_element[index][DELTA_W-1:0]),
        .i_b(~s1_element[0][DELTA_W-1:0]),
        .i_carry(1'b1),
        .o_sum(difference[index]),
        .o_carry(carry)
      );

      // Test the high bits of the difference for all zeros or all ones without adding them
      // Each high bit of the sum repeats the one below exactly when its propagate bit
      // equals the carry that the bit below passes on for that value, so only the
      // carry out of the delta bits has to wait for the subtract.
      assign high_a = s1_element[index][ELEMENT_W-1:DELTA_W];
      assign high_b = ~s1_element[0][ELEMENT_W-1:DELTA_W];
      assign high_propagate = high_a ^ high_b;
      assign stays_zero = high_propagate[HIGH_W-1:1] == (high_a[HIGH_W-2:0] | high_b[HIGH_W-2:0]);
      assign stays_ones = high_propagate[HIGH_W-1:1] == ~(high_a[HIGH_W-2:0] & high_b[HIGH_W-2:0]);
      assign high_zero = (high_propagate[0] == carry) && stays_zero;
      assign high_ones = (high_propagate[0] != carry) && stays_ones;
      assign near_base[index] = difference[index][DELTA_W-1] ? high_ones : high_zero;
    end

    always_ff @(posedge i_clk) begin
      if (advance && i_valid) s1_near_zero_r <= near_zero;
      if (advance && s1_valid_r) begin
        s2_near_zero_r  <= s1_near_zero_r;
        s2_near_base_r  <= near_base;
        s2_difference_r <= difference;
      end
    end

    // Take the delta from the element or from its difference to the base
    for (genvar index = 0; index < ELEMENTS; index++) begin : g_delta_value
      assign delta[index] = s2_near_zero_r[index] ? s2_req_r.data[index*ELEMENT_W+:DELTA_W]
          : s2_difference_r[index];
    end

    assign encoding = {delta, s2_near_zero_r, s2_req_r.data[ELEMENT_W-1:0]};
    assign delta_fits[variant] = &(s2_near_zero_r | s2_near_base_r);
    assign delta_encoding[variant] = DATA_W'(encoding);
  end

  // Mark the bytes that differ from the page's base line
  always_comb begin
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      differ[byte_index] = s1_req_r.data[byte_index*8+:8] != i_base_data[byte_index*8+:8];
    end
  end

  // Count the equal bytes of each group, and before each byte within its group
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_sum = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        group_rank[group*8+bit_index] = WITHIN_W'(group_sum);
        group_sum = group_sum + GROUP_SUM_W'(!differ[group*8+bit_index]);
      end
      group_count[group] = group_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid_r) begin
      s2_req_r <= s1_req_r;
      s2_zero_r <= s1_zero_r;
      s2_repeat_r <= s1_repeat_r;
      s2_differ_r <= differ;
      s2_group_count_r <= group_count;
      s2_group_rank_r <= group_rank;
    end
  end

  // Sum the group counts in a prefix tree
  for (genvar group = 0; group < GROUPS; group++) begin : g_prefix_start
    assign prefix[0][group] = SUM_W'(s2_group_count_r[group]);
  end

  for (genvar level = 0; level < PREFIX_LEVELS; level++) begin : g_prefix_level
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      if (group[level]) begin : g_add
        assign prefix[level+1][group] = prefix[level][group]
            + prefix[level][((group>>level)<<level)-1];
      end else begin : g_keep
        assign prefix[level+1][group] = prefix[level][group];
      end
    end
  end

  // Take the equal bytes below each group, and below the line
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_offset[group] = (group == 0) ? '0 : SHIFT_W'(prefix[PREFIX_LEVELS][group-1]);
    end
    same_total = prefix[PREFIX_LEVELS][GROUPS-1];
  end

  // Collect the codes that can hold the line
  always_comb begin
    fits = '0;
    fits[CODE_ZERO] = s2_zero_r;
    fits[CODE_REPEAT] = s2_repeat_r;
    for (int variant = 0; variant < DELTA_VARIANTS; variant++) begin
      fits[int'(CODE_B8D1)+variant] = delta_fits[variant];
    end
    fits[CODE_RAW] = 1'b1;
    other_fits = fits;
    fits[CODE_BASE1] = s2_req_r.base_valid && same_total >= SUM_W'(LINE_BYTES - BASE1_BYTES);
    fits[CODE_BASE2] = s2_req_r.base_valid && same_total >= SUM_W'(LINE_BYTES - BASE2_BYTES);
    fits[CODE_BASE3] = s2_req_r.base_valid && same_total >= SUM_W'(LINE_BYTES - BASE3_BYTES);
  end

  // Pick the smallest slot, and the lowest code among equal slots
  always_comb begin
    pick = CODE_RAW;
    other_pick = CODE_RAW;
    for (int granules = LINE_GRANULES; granules >= 0; granules--) begin
      for (int code = int'(CODE_RAW); code >= 0; code--) begin
        if (code_granules(4'(code)) == GRAN_W'(granules)) begin
          if (fits[code]) pick = 4'(code);
          if (other_fits[code]) other_pick = 4'(code);
        end
      end
    end
  end

  // Select the encoding of the best code outside the base-line codes
  always_comb begin
    other_data = '0;
    unique case (other_pick)
      CODE_ZERO: other_data = '0;
      CODE_REPEAT: other_data = DATA_W'(s2_req_r.data[WORD_W-1:0]);
      CODE_B8D1: other_data = delta_encoding[0];
      CODE_B8D2: other_data = delta_encoding[1];
      CODE_B8D4: other_data = delta_encoding[2];
      CODE_B4D1: other_data = delta_encoding[3];
      CODE_B4D2: other_data = delta_encoding[4];
      CODE_B2D1: other_data = delta_encoding[5];
      default: other_data = s2_req_r.data;
    endcase
  end

  // Keep only the differing bytes for the compaction
  always_comb begin
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      differ_lanes[byte_index] = s2_differ_r[byte_index] ? s2_req_r.data[byte_index*8+:8] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s2_valid_r) begin
      s3_src_r <= s2_req_r.src;
      s3_tag_r <= s2_req_r.tag;
      s3_page_r <= s2_req_r.page;
      s3_line_r <= s2_req_r.line;
      s3_base_valid_r <= s2_req_r.base_valid;
      s3_base_idx_r <= s2_req_r.base_idx;
      s3_code_r <= pick;
      s3_other_r <= other_data;
      s3_raw_r <= s2_req_r.data;
      s3_differ_r <= s2_differ_r;
      s3_lanes_r <= differ_lanes;
      s3_group_offset_r <= group_offset;
      s3_group_rank_r <= s2_group_rank_r;
    end
  end

  // Shift each differing byte down by the equal bytes below it
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        shift[group*8+bit_index] = s3_group_offset_r[group]
            + SHIFT_W'(s3_group_rank_r[group*8+bit_index]);
      end
    end
  end

  // Compact the differing bytes, one shift bit per level from the lowest
  // Lower shift bits first never lets two bytes meet in one lane, because the
  // shifts grow with the byte index by less than the index does.
  assign lane_data[0]  = s3_lanes_r;
  assign lane_valid[0] = s3_differ_r;
  assign lane_shift[0] = shift;

  for (genvar level = 0; level < SHIFT_W; level++) begin : g_compact
    localparam int unsigned STEP = 1 << level;

    for (genvar lane = 0; lane < LINE_BYTES; lane++) begin : g_lane
      logic stay;
      logic arrive;

      assign stay = lane_valid[level][lane] && !lane_shift[level][lane][level];

      if (lane + STEP < LINE_BYTES) begin : g_from_above
        assign arrive = lane_valid[level][lane+STEP] && lane_shift[level][lane+STEP][level];
      end else begin : g_none_above
        assign arrive = 1'b0;
      end

      assign lane_valid[level+1][lane] = stay || arrive;

      if (lane + STEP < LINE_BYTES) begin : g_move
        assign lane_data[level+1][lane] = arrive ? lane_data[level][lane+STEP]
            : (stay ? lane_data[level][lane] : '0);
      end else begin : g_hold
        assign lane_data[level+1][lane] = stay ? lane_data[level][lane] : '0;
      end

      // Carry the shift on to the next level, which the last level has not
      if (level + 1 < SHIFT_W && lane + STEP < LINE_BYTES) begin : g_move_shift
        assign lane_shift[level+1][lane] = arrive ? lane_shift[level][lane+STEP]
            : lane_shift[level][lane];
      end else if (level + 1 < SHIFT_W) begin : g_hold_shift
        assign lane_shift[level+1][lane] = lane_shift[level][lane];
      end
    end
  end

  // Pack the mask and the compacted bytes, or the other encoding
  assign base_encoding = DATA_W'({lane_data[SHIFT_W][PAYLOAD_BYTES-1:0], s3_differ_r});
  assign s3_base_code  = s3_code_r inside {CODE_BASE1, CODE_BASE2, CODE_BASE3};
  assign packed_data   = s3_base_code ? base_encoding : s3_other_r;

  always_ff @(posedge i_clk) begin
    if (advance && s3_valid_r) begin
      s4_rsp_r.src <= s3_src_r;
      s4_rsp_r.tag <= s3_tag_r;
      s4_rsp_r.page <= s3_page_r;
      s4_rsp_r.line <= s3_line_r;
      s4_rsp_r.code <= s3_code_r;
      s4_rsp_r.data <= packed_data;
      s4_rsp_r.raw <= s3_raw_r;
      s4_rsp_r.base_valid <= s3_base_valid_r;
      s4_rsp_r.base_idx <= s3_base_idx_r;
    end
  end

  assign o_valid = s4_valid_r;
  assign o_rsp   = s4_rsp_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_valid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid))
    else $error("output valid unknown");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_out_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_rsp))
    else $error("compressed line changed while stalled");
  a_code_legal: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> code_is_valid(o_rsp.code) && o_rsp.code != CODE_POISON)
    else $error("compressor chose code %0d", o_rsp.code);
  a_within_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_rsp.data >> (8 * code_bytes(o_rsp.code))) == '0)
    else $error("encoded bytes past the length of code %0d", o_rsp.code);
  a_base_needs_line: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_rsp.code inside {CODE_BASE1, CODE_BASE2, CODE_BASE3} |-> o_rsp.base_valid)
    else $error("base-line code %0d without a valid base", o_rsp.code);
  a_no_lane_lost: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && s3_base_code |-> $countones(lane_valid[SHIFT_W]) == $countones(s3_differ_r))
    else $error("compaction lost a differing byte");
  a_ready_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> !o_ready)
    else $error("ready while reset is asserted");
`endif
  // verilog_format: on

endmodule
