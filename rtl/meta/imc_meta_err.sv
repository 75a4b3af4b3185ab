// Metadata cache error reports

module imc_meta_err
  import imc_pkg::*;
#(
  parameter  int unsigned SOURCES = 4,
  localparam int unsigned PICK_W  = $clog2(SOURCES)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [SOURCES-1:0] i_set,
  input err_report_t [SOURCES-1:0] i_report,
  output err_report_t o_err
);

  err_report_t [SOURCES-1:0] pend_r;
  logic [PICK_W-1:0] pick;
  logic any;

  // Lowest source first
  always_comb begin
    pick = '0;
    any  = 1'b0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (pend_r[source].valid) begin
        pick = PICK_W'(source);
        any  = 1'b1;
      end
    end
  end

  // One report waits per source and one leaves per cycle. A second report of a source
  // replaces the first if that one has not left yet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      if (any) pend_r[pick].valid <= 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        if (i_set[source]) pend_r[source] <= i_report[source];
      end
    end
  end

  assign o_err = pend_r[pick];

`ifndef SYNTHESIS
  a_report_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> pend_r[pick].valid)
  else $error("error report without a pending source");
`endif

endmodule
