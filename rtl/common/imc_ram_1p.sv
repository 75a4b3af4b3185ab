// Single-port RAM wrapper

module imc_ram_1p #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_en,
  input  logic i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];

  // Read data follows the access by one cycle
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else o_rdata <= mem_r[i_addr];
    end
  end

endmodule
