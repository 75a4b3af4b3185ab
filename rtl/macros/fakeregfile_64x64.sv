// Simulation model of the ASAP7 fakeregfile_64x64

module fakeregfile_64x64 (
  input logic rclk,
  input logic ren_in,
  input logic [5:0] raddr_in,
  output logic [63:0] rdata_out,
  input logic wclk,
  input logic wen_in,
  input logic [5:0] waddr_in,
  input logic [63:0] wdata_in,
  input logic [63:0] wmask_in
);

  logic [63:0] mem_r[64];

  // Read a row, old data when it is written in the same cycle
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_r[raddr_in];
  end

  // Write the masked bits of a row
  always_ff @(posedge wclk) begin
    if (wen_in) mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
