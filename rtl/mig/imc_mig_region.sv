// Region lookup of one page

module imc_mig_region
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned REGIONS   = 8,
  parameter int unsigned PAYLOAD_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,
  input region_span_t [REGIONS-1:0] i_table,

  // Page in
  input logic i_valid,
  input page_t i_page,
  input logic [PAYLOAD_W-1:0] i_payload,

  // Region of the page two cycles later
  output logic o_valid,
  output page_t o_page,
  output logic [PAYLOAD_W-1:0] o_payload,
  output region_info_t o_info
);

  logic match_valid_r;
  logic [REGIONS-1:0] match_r;
  page_t match_page_r;
  logic [PAYLOAD_W-1:0] match_payload_r;
  region_info_t pick;

  logic info_valid_r;
  page_t info_page_r;
  logic [PAYLOAD_W-1:0] info_payload_r;
  region_info_t info_r;

  // Stage 1: compare the page with every range
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r <= 1'b0;
    end else begin
      match_valid_r <= i_valid && !i_flush;
    end
  end

  // Compare results and payload need no reset
  always_ff @(posedge i_clk) begin
    for (int region = 0; region < REGIONS; region++) begin
      match_r[region] <= (i_page >= i_table[region].first)
                         && ({1'b0, i_page} < i_table[region].last);
    end
    match_page_r <= i_page;
    match_payload_r <= i_payload;
  end

  // Stage 2: the lowest matching region wins. Mode and base come from the current
  // table, which differs from the compared one only in the cycle after a commit.
  always_comb begin
    pick = '0;
    for (int region = REGIONS - 1; region >= 0; region--) begin
      if (match_r[region]) begin
        pick.hit = 1'b1;
        pick.index = REGION_IDX_W'(region);
        pick.mode = i_table[region].mode;
        pick.base_enable = i_table[region].base_enable;
        pick.base_idx = i_table[region].base_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r <= 1'b0;
      info_r <= '0;
    end else begin
      info_valid_r <= match_valid_r && !i_flush;
      info_r <= pick;
    end
  end

  // Page and payload need no reset
  always_ff @(posedge i_clk) begin
    info_page_r <= match_page_r;
    info_payload_r <= match_payload_r;
  end

  assign o_valid = info_valid_r;
  assign o_page = info_page_r;
  assign o_payload = info_payload_r;
  assign o_info = info_r;

endmodule
