// One-read one-write RAM wrapper

module imc_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata,
  input  logic i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];

  // A read of the row written in the same cycle returns the old data
  always_ff @(posedge i_clk) begin
    if (i_re) o_rdata <= mem_r[i_raddr];
    if (i_we) mem_r[i_waddr] <= i_wdata;
  end

endmodule
