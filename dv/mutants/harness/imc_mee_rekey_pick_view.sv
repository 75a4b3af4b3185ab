// Request arbiters as the re-encryption engine drives them

module imc_mee_rekey_pick_view #(
  parameter int unsigned WIDTH = 8,
  localparam int unsigned SLOTS = 2,
  localparam int unsigned REQUESTERS = SLOTS + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [SLOTS-1:0] i_slot_valid,
  input logic [SLOTS-1:0][WIDTH-1:0] i_slot_data,
  output logic [SLOTS-1:0] o_slot_ready,
  output logic o_slot_valid,
  output logic [WIDTH-1:0] o_slot_data,
  input logic i_slot_take,
  input logic [REQUESTERS-1:0] i_all_valid,
  input logic [REQUESTERS-1:0][WIDTH-1:0] i_all_data,
  output logic [REQUESTERS-1:0] o_all_ready,
  output logic o_all_valid,
  output logic [WIDTH-1:0] o_all_data,
  input logic i_all_take
);

  logic [SLOTS-1:0] slot_waiting_r;
  logic [SLOTS-1:0] slot_valid;
  logic [REQUESTERS-1:0] all_waiting_r;
  logic [REQUESTERS-1:0] all_valid;

  // Keep every request up until it is taken, as the slots and the INIT walk do
  assign slot_valid = i_slot_valid | slot_waiting_r;
  assign all_valid  = i_all_valid | all_waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_waiting_r <= '0;
      all_waiting_r  <= '0;
    end else begin
      slot_waiting_r <= slot_valid & ~o_slot_ready;
      all_waiting_r  <= all_valid & ~o_all_ready;
    end
  end

  // One arbiter of each size the engine places
  imc_mee_rekey_pick #(
    .SOURCES(SLOTS),
    .WIDTH  (WIDTH)
  ) u_slot_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(slot_valid),
    .i_data (i_slot_data),
    .o_ready(o_slot_ready),
    .o_valid(o_slot_valid),
    .o_data (o_slot_data),
    .i_ready(i_slot_take)
  );

  imc_mee_rekey_pick #(
    .SOURCES(REQUESTERS),
    .WIDTH  (WIDTH)
  ) u_all_pick (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(all_valid),
    .i_data (i_all_data),
    .o_ready(o_all_ready),
    .o_valid(o_all_valid),
    .o_data (o_all_data),
    .i_ready(i_all_take)
  );

endmodule
