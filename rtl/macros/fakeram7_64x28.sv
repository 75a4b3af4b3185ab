// Simulation model of the ASAP7 fakeram7_64x28

module fakeram7_64x28 (
  input logic clk,
  input logic ce_in,
  input logic we_in,
  input logic [5:0] addr_in,
  input logic [27:0] wd_in,
  output logic [27:0] rd_out
);

  logic [27:0] mem_r[64];

  // Write or read a row, holding read data between reads
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem_r[addr_in] <= wd_in;
      else rd_out <= mem_r[addr_in];
    end
  end

endmodule
