// Line decompressor

module imc_decomp
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_valid,
  input dn_r_t i_r,
  output logic o_base_read,
  output logic [BASE_IDX_W-1:0] o_base_idx,
  input data_t i_base_data,
  output logic [1:0] o_valid,
  output id_t [1:0] o_id,
  output data_t [1:0] o_data,
  output logic [1:0] o_error,
  output rd_ctx_t [1:0] o_ctx
);

  localparam int unsigned GRANULE_BITS = GRANULE_BYTES * 8;
  localparam int unsigned BASE_MASK_BITS = LINE_BYTES;
  localparam int unsigned BASE_PAYLOAD_BYTES = 40;
  localparam int unsigned BASE_COUNT_W = $clog2(LINE_BYTES);
  localparam int unsigned GROUPS = BASE_MASK_BITS / 8;
  localparam int unsigned GROUP_COUNT_W = 4;
  localparam int unsigned WITHIN_W = 3;
  localparam int unsigned PREFIX_LEVELS = $clog2(GROUPS);
  localparam int unsigned CODES = 16;

  // Delta variants in code order from B8D1: base bytes and delta bytes
  localparam int unsigned DELTA_VARIANTS = 6;
  localparam int unsigned VARIANT_BASE_BYTES[DELTA_VARIANTS] = '{8, 8, 8, 4, 4, 2};
  localparam int unsigned VARIANT_DELTA_BYTES[DELTA_VARIANTS] = '{1, 2, 4, 1, 2, 1};

  // Deltas this wide take the carries into their bytes from the beat, in stage 1
  localparam int unsigned EARLY_DELTA_W = 32;
  localparam int unsigned CARRY_BLOCK_W = 8;

  logic [3:0] code;
  logic response_error;
  logic bypass;
  logic bypass_error;
  logic unused_last;

  // Stage 1: slot shifted to byte 0
  logic s1_valid_r;
  id_t s1_id_r;
  rd_ctx_t s1_ctx_r;
  data_t s1_slot_r;
  logic [GROUPS-1:0][BASE_COUNT_W-1:0] s1_group_offset_r;
  logic [BASE_MASK_BITS-1:0][WITHIN_W-1:0] s1_within_r;
  data_t slot;
  logic [LINE_GRANULES-1:0][GROUPS-1:0][GROUP_COUNT_W-1:0] candidate_count;
  logic [LINE_GRANULES-1:0][GROUPS-1:0][BASE_COUNT_W-1:0] candidate_offset;
  logic [LINE_GRANULES-1:0][BASE_MASK_BITS-1:0][WITHIN_W-1:0] candidate_within;
  logic [GROUP_COUNT_W-1:0] group_sum;
  logic [CODES-1:0] s1_code_hot_r;

  // Stage 2: expanded line
  logic s2_valid_r;
  id_t s2_id_r;
  rd_ctx_t s2_ctx_r;
  data_t s2_data_r;
  logic s2_error_r;
  logic [LINE_BYTES-1:0][BASE_COUNT_W-1:0] rank;
  data_t [DELTA_VARIANTS-1:0] delta_line;
  data_t base_line;
  logic [7:0] payload_byte;
  data_t expanded;
  logic expand_error;
  logic base_code;

  // Sort the beat: RAW, ZERO and failed lines take the bypass
  assign code = i_r.ctx.code;
  assign response_error = i_r.resp[1];
  assign bypass_error = response_error || !code_is_valid(code) || code == CODE_POISON;
  assign bypass = bypass_error || code == CODE_RAW || code == CODE_ZERO;
  assign unused_last = i_r.last;

  // Bypass port, no register
  assign o_valid[0] = i_rst_n && i_valid && bypass;
  assign o_id[0] = i_r.id;
  assign o_data[0] = (!bypass_error && code == CODE_RAW) ? i_r.data : '0;
  assign o_error[0] = bypass_error;
  assign o_ctx[0] = i_r.ctx;

  // Shift the slot down by its granule offset
  always_comb begin
    unique case (i_r.ctx.gran)
      2'd0: slot = i_r.data;
      2'd1: slot = {GRANULE_BITS'(0), i_r.data[DATA_W-1:GRANULE_BITS]};
      2'd2: slot = {(2 * GRANULE_BITS)'(0), i_r.data[DATA_W-1:2*GRANULE_BITS]};
      default: slot = {(3 * GRANULE_BITS)'(0), i_r.data[DATA_W-1:3*GRANULE_BITS]};
    endcase
  end

  // Count the mask bits of each group at every granule offset
  // The counts are taken from the beat before the shift and picked by the
  // offset last, because the offset arrives late from the read-context table.
  always_comb begin
    for (int offset = 0; offset < LINE_GRANULES; offset++) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_sum = '0;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          candidate_within[offset][group*8+bit_index] = WITHIN_W'(group_sum);
          group_sum = group_sum + GROUP_COUNT_W'(i_r.data[offset*GRANULE_BITS+group*8+bit_index]);
        end
        candidate_count[offset][group] = group_sum;
      end
    end
  end

  // Sum the group counts below each group in a prefix tree, at every granule offset
  for (genvar offset = 0; offset < LINE_GRANULES; offset++) begin : g_offset
    logic [PREFIX_LEVELS:0][GROUPS-1:0][BASE_COUNT_W-1:0] prefix;

    for (genvar group = 0; group < GROUPS; group++) begin : g_prefix_start
      assign prefix[0][group] = BASE_COUNT_W'(candidate_count[offset][group]);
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

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_offset
      if (group == 0) begin : g_first
        assign candidate_offset[offset][group] = '0;
      end else begin : g_later
        assign candidate_offset[offset][group] = prefix[PREFIX_LEVELS][group-1];
      end
    end
  end

  // Read the base line with the beat, for the expansion in stage 1
  assign o_base_read = i_valid && i_r.ctx.base_valid
      && (code inside {CODE_BASE1, CODE_BASE2, CODE_BASE3});
  assign o_base_idx = i_r.ctx.base_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid && !bypass;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_id_r <= i_r.id;
      s1_ctx_r <= i_r.ctx;
      s1_code_hot_r <= CODES'(1) << code;
      s1_slot_r <= slot;
      s1_group_offset_r <= candidate_offset[i_r.ctx.gran];
      s1_within_r <= candidate_within[i_r.ctx.gran];
    end
  end

  // Expand the base-plus-delta codes
  for (genvar variant = 0; variant < DELTA_VARIANTS; variant++) begin : g_delta
    localparam int unsigned ELEMENT_W = VARIANT_BASE_BYTES[variant] * 8;
    localparam int unsigned DELTA_W = VARIANT_DELTA_BYTES[variant] * 8;
    localparam int unsigned HIGH_W = ELEMENT_W - DELTA_W;
    localparam int unsigned ELEMENTS = LINE_BYTES / VARIANT_BASE_BYTES[variant];
    localparam int unsigned DELTAS_AT = ELEMENT_W + ELEMENTS;
    localparam int unsigned BLOCKS = DELTA_W / CARRY_BLOCK_W;
    localparam int unsigned SLOT_BITS = DELTAS_AT + ELEMENTS * DELTA_W;

    logic [ELEMENT_W-1:0] base;
    logic [ELEMENTS-1:0] zero_base;
    logic [HIGH_W-1:0] high_up;
    logic [HIGH_W-1:0] high_down;
    logic unused_up_carry;
    logic unused_down_carry;

    assign base = s1_slot_r[ELEMENT_W-1:0];
    assign zero_base = s1_slot_r[ELEMENT_W+:ELEMENTS];

    // Step the high bits of the base up and down, once for every element
    imc_comp_adder #(
      .WIDTH(HIGH_W)
    ) u_up (
      .i_a(base[ELEMENT_W-1:DELTA_W]),
      .i_b('0),
      .i_carry(1'b1),
      .o_sum(high_up),
      .o_carry(unused_up_carry)
    );

    imc_comp_adder #(
      .WIDTH(HIGH_W)
    ) u_down (
      .i_a(base[ELEMENT_W-1:DELTA_W]),
      .i_b('1),
      .i_carry(1'b0),
      .o_sum(high_down),
      .o_carry(unused_down_carry)
    );

    // Find the carry into every byte of each wide element, at every granule offset
    // The offset picks last, as for the mask counts, and the data comes early from
    // the response register. This leaves stage 2 a byte-wide add for the low bits.
    if (DELTA_W >= EARLY_DELTA_W) begin : g_early
      logic [LINE_GRANULES-1:0][ELEMENTS-1:0][BLOCKS:1] candidate_carry;
      logic [ELEMENTS-1:0][BLOCKS:1] s1_carry_r;

      for (genvar offset = 0; offset < LINE_GRANULES; offset++) begin : g_carry_offset
        localparam int unsigned AT = offset * GRANULE_BITS;

        // Leave out the offsets where the slot would cross the block
        if (AT + SLOT_BITS > DATA_W) begin : g_outside
          assign candidate_carry[offset] = '0;
        end else begin : g_inside
          for (genvar element = 0; element < ELEMENTS; element++) begin : g_carry_element
            logic [BLOCKS:0] carry;

            assign carry[0] = 1'b0;

            for (genvar block = 0; block < BLOCKS; block++) begin : g_block
              localparam int unsigned BASE_AT = AT + block * CARRY_BLOCK_W;
              localparam int unsigned DELTA_AT = BASE_AT + DELTAS_AT + element * DELTA_W;

              logic [CARRY_BLOCK_W-1:0] delta_part;
              logic [CARRY_BLOCK_W-1:0] base_part;
              logic [  CARRY_BLOCK_W:0] total;

              assign delta_part = i_r.data[DELTA_AT+:CARRY_BLOCK_W];
              assign base_part = i_r.data[BASE_AT+:CARRY_BLOCK_W];
              assign total = {1'b0, delta_part} + {1'b0, base_part};
              assign carry[block+1] = total[CARRY_BLOCK_W]
                  || (&(delta_part ^ base_part) && carry[block]);
            end

            assign candidate_carry[offset][element] = carry[BLOCKS:1];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_valid) s1_carry_r <= candidate_carry[i_r.ctx.gran];
      end
    end

    // Add each delta to the low bits, and take the high bits by its sign and carry
    // The adder always takes the base, and an element against a zero base picks the bare
    // delta after it. This keeps the zero-base bit and its fanout out of the carry chain.
    for (genvar element = 0; element < ELEMENTS; element++) begin : g_element
      logic [DELTA_W-1:0] delta;
      logic [DELTA_W-1:0] sum;
      logic [DELTA_W-1:0] low;
      logic [HIGH_W-1:0] high;
      logic carry;
      logic sign;

      assign delta = s1_slot_r[DELTAS_AT+element*DELTA_W+:DELTA_W];
      assign sign  = delta[DELTA_W-1];

      if (DELTA_W >= EARLY_DELTA_W) begin : g_byte_add
        // Add each byte with its carry from stage 1
        for (genvar block = 0; block < BLOCKS; block++) begin : g_block
          logic carry_in;

          if (block == 0) begin : g_first
            assign carry_in = 1'b0;
          end else begin : g_later
            assign carry_in = g_early.s1_carry_r[element][block];
          end

          assign sum[block*CARRY_BLOCK_W+:CARRY_BLOCK_W] = delta[block*CARRY_BLOCK_W+:CARRY_BLOCK_W]
              + base[block*CARRY_BLOCK_W+:CARRY_BLOCK_W] + CARRY_BLOCK_W'(carry_in);
        end

        assign carry = g_early.s1_carry_r[element][BLOCKS];
      end else begin : g_full_add
        imc_comp_adder #(
          .WIDTH(DELTA_W)
        ) u_add (
          .i_a(delta),
          .i_b(base[DELTA_W-1:0]),
          .i_carry(1'b0),
          .o_sum(sum),
          .o_carry(carry)
        );
      end

      always_comb begin
        if (zero_base[element]) begin
          low  = delta;
          high = {HIGH_W{sign}};
        end else begin
          low = sum;
          if (carry == sign) high = base[ELEMENT_W-1:DELTA_W];
          else if (carry) high = high_up;
          else high = high_down;
        end
      end

      assign delta_line[variant][element*ELEMENT_W+:ELEMENT_W] = {high, low};
    end
  end

  // Rank each byte among the differing bytes of a BASE mask
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        rank[group*8+bit_index] = s1_group_offset_r[group]
            + BASE_COUNT_W'(s1_within_r[group*8+bit_index]);
      end
    end
  end

  // Expand the BASE codes against the page's base line
  // Select the payload byte as an AND-OR over the decoded rank, so the 40 payloads form
  // no priority chain
  always_comb begin
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      payload_byte = '0;
      for (int payload = 0; payload < BASE_PAYLOAD_BYTES; payload++) begin
        payload_byte = payload_byte | ({8{rank[byte_index] == BASE_COUNT_W'(payload)}}
            & s1_slot_r[(BASE_MASK_BITS/8+payload)*8+:8]);
      end
      base_line[byte_index*8+:8] = s1_slot_r[byte_index] ? payload_byte
          : i_base_data[byte_index*8+:8];
    end
  end

  assign base_code = |s1_code_hot_r[CODE_BASE3:CODE_BASE1];

  // Pick the expansion of the line's code
  // The code is decoded to one-hot in stage 1, which keeps the decode out of
  // the expansion adders' path.
  always_comb begin
    expanded = '0;
    if (s1_code_hot_r[CODE_REPEAT]) expanded = {(LINE_BYTES / 8) {s1_slot_r[63:0]}};
    for (int variant = 0; variant < DELTA_VARIANTS; variant++) begin
      if (s1_code_hot_r[int'(CODE_B8D1)+variant]) expanded = expanded | delta_line[variant];
    end
    if (base_code && s1_ctx_r.base_valid) expanded = expanded | base_line;
    expand_error = !(|s1_code_hot_r[CODE_BASE3:CODE_REPEAT]) || (base_code && !s1_ctx_r.base_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_id_r <= s1_id_r;
      s2_ctx_r <= s1_ctx_r;
      s2_data_r <= expanded;
      s2_error_r <= expand_error;
    end
  end

  // Expansion port
  assign o_valid[1] = s2_valid_r;
  assign o_id[1] = s2_id_r;
  assign o_data[1] = s2_data_r;
  assign o_error[1] = s2_error_r;
  assign o_ctx[1] = s2_ctx_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_valid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid))
    else $error("output valid unknown");
  a_raw_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !bypass_error && code == CODE_RAW |-> i_r.ctx.gran == '0)
    else $error("RAW line at granule %0d", i_r.ctx.gran);
  a_slot_in_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !bypass |-> 3'(i_r.ctx.gran) + code_granules(code) <= 3'(LINE_GRANULES))
    else $error("slot of code %0d at granule %0d crosses the block", code, i_r.ctx.gran);
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_two_cycles: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !bypass |-> ##2 o_valid[1])
    else $error("expansion port lost a line");
`endif
  // verilog_format: on

endmodule
