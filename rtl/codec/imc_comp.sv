// Line compressor

module imc_comp
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_valid,
  input comp_req_t i_req,
  output logic o_ready,
  output logic [BASE_IDX_W-1:0] o_base_idx,
  input data_t i_base_data,
  output logic o_valid,
  output comp_rsp_t o_rsp,
  input logic i_ready
);

  localparam int unsigned CODES = 16;

  typedef logic [CODES-1:0] code_set_t;

  logic advance;
  logic unused_base;

  // Stage 1: element differences
  logic s1_valid_r;
  comp_req_t s1_req_r;
  logic [LINE_BYTES-1:0] s1_byte_set_r;

  // Stage 2: fit checks
  logic s2_valid_r;
  comp_req_t s2_req_r;
  code_set_t s2_fits_r;
  code_set_t fits;

  // Stage 3: size and pick
  logic s3_valid_r;
  comp_req_t s3_req_r;
  logic [3:0] s3_code_r;
  logic [3:0] pick;

  // Stage 4: pack
  logic s4_valid_r;
  comp_rsp_t s4_rsp_r;
  data_t packed_data;

  // Move every stage together, and only when the output is free
  assign advance = !s4_valid_r || i_ready;
  assign o_ready = i_rst_n && advance;

  // The base line is read for the line in stage 1 and used by the fit checks.
  assign o_base_idx = s1_req_r.base_idx;
  assign unused_base = ^i_base_data;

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

  // Mark the nonzero bytes
  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      s1_req_r <= i_req;
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        s1_byte_set_r[byte_index] <= |i_req.data[byte_index*8+:8];
      end
    end
  end

  // Collect the codes that can hold the line
  always_comb begin
    fits = '0;
    fits[CODE_ZERO] = ~|s1_byte_set_r;
    fits[CODE_RAW] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid_r) begin
      s2_req_r  <= s1_req_r;
      s2_fits_r <= fits;
    end
  end

  // Pick the smallest slot, and the lowest code among equal slots
  always_comb begin
    pick = CODE_RAW;
    for (int granules = LINE_GRANULES; granules >= 0; granules--) begin
      for (int code = int'(CODE_RAW); code >= 0; code--) begin
        if (s2_fits_r[code] && code_granules(4'(code)) == GRAN_W'(granules)) pick = 4'(code);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s2_valid_r) begin
      s3_req_r  <= s2_req_r;
      s3_code_r <= pick;
    end
  end

  // Pack the encoded bytes from byte 0
  always_comb begin
    packed_data = '0;
    if (s3_code_r == CODE_RAW) packed_data = s3_req_r.data;
  end

  always_ff @(posedge i_clk) begin
    if (advance && s3_valid_r) begin
      s4_rsp_r.src <= s3_req_r.src;
      s4_rsp_r.tag <= s3_req_r.tag;
      s4_rsp_r.page <= s3_req_r.page;
      s4_rsp_r.line <= s3_req_r.line;
      s4_rsp_r.code <= s3_code_r;
      s4_rsp_r.data <= packed_data;
      s4_rsp_r.base_valid <= s3_req_r.base_valid;
      s4_rsp_r.base_idx <= s3_req_r.base_idx;
    end
  end

  assign o_valid = s4_valid_r;
  assign o_rsp   = s4_rsp_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_valid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_valid))
    else $error("output valid unknown");
  a_out_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_rsp))
    else $error("compressed line changed while stalled");
  a_code_legal: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> code_is_valid(o_rsp.code) && o_rsp.code != CODE_POISON)
    else $error("compressor chose code %0d", o_rsp.code);
  a_within_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_rsp.data >> (8 * code_bytes(o_rsp.code))) == '0)
    else $error("encoded bytes past the length of code %0d", o_rsp.code);
`endif
  // verilog_format: on

endmodule
