// Migration line buffer

module imc_mig_linebuf
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned STAGE_DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Expanded lines from both decompressor ports
  input logic  [1:0] i_valid,
  // Only the slot and read ID bits of a migration ID vary
  /* verilator lint_off UNUSEDSIGNAL */
  input id_t   [1:0] i_id,
  /* verilator lint_on UNUSEDSIGNAL */
  input data_t [1:0] i_data,
  input logic  [1:0] i_error,

  // Each slot takes its lines in the order of its read IDs
  input logic [SLOTS-1:0][READ_ID_W-1:0] i_next_id,
  output logic [SLOTS-1:0] o_taken,

  // Line taken last, held until popped
  output logic o_valid,
  output logic o_slot,
  output logic [READ_ID_W-1:0] o_id,
  output logic o_error,
  output data_t o_data,
  input logic i_pop
);

  localparam int unsigned DEPTH = SLOTS * READ_IDS;
  localparam int unsigned ROW_W = $clog2(DEPTH);
  localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);

  typedef struct packed {
    logic slot;
    logic [READ_ID_W-1:0] id;
    logic error;
  } line_tag_t;

  // Stage that takes two lines a cycle
  line_tag_t stage_tag_r[STAGE_DEPTH];
  data_t stage_data_r[STAGE_DEPTH];
  logic [STAGE_PTR_W-1:0] stage_rd_r;
  logic [STAGE_PTR_W-1:0] stage_wr_r;
  logic [STAGE_CNT_W-1:0] stage_count_r;
  logic [STAGE_PTR_W-1:0] stage_second;
  logic [1:0] stage_pushes;
  line_tag_t [1:0] in_tag;
  logic stage_pop;
  line_tag_t stage_head;

  // Rows addressed by slot and read ID
  logic [DEPTH-1:0] ready_r;
  logic [DEPTH-1:0] error_r;
  logic [SLOTS-1:0] want;
  logic pick;
  logic last_r;
  logic ram_read;
  logic [ROW_W-1:0] read_row;
  logic head_valid_r;
  line_tag_t head_tag_r;

  // Tag the incoming lines
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      in_tag[port].slot = i_id[port][READ_ID_W];
      in_tag[port].id = i_id[port][READ_ID_W-1:0];
      in_tag[port].error = i_error[port];
    end
  end

  assign stage_pushes = {1'b0, i_valid[0]} + {1'b0, i_valid[1]};
  assign stage_second = i_valid[0] ? stage_wr_r + 1'b1 : stage_wr_r;
  assign stage_pop = (stage_count_r != '0);
  assign stage_head = stage_tag_r[stage_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_rd_r <= '0;
      stage_wr_r <= '0;
      stage_count_r <= '0;
    end else begin
      stage_wr_r <= stage_wr_r + STAGE_PTR_W'(stage_pushes);
      if (stage_pop) stage_rd_r <= stage_rd_r + 1'b1;
      stage_count_r <= stage_count_r + STAGE_CNT_W'(stage_pushes) - STAGE_CNT_W'(stage_pop);
    end
  end

  // Staged lines need no reset
  always_ff @(posedge i_clk) begin
    if (i_valid[0]) begin
      stage_tag_r[stage_wr_r]  <= in_tag[0];
      stage_data_r[stage_wr_r] <= i_data[0];
    end
    if (i_valid[1]) begin
      stage_tag_r[stage_second]  <= in_tag[1];
      stage_data_r[stage_second] <= i_data[1];
    end
  end

  // Pick a slot whose next line is in, turn about when both are
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      want[slot] = ready_r[{1'(slot), i_next_id[slot]}];
    end
  end

  assign pick = want[1] && (!want[0] || !last_r);
  assign ram_read = (want != '0) && (!head_valid_r || i_pop);
  assign read_row = {pick, i_next_id[pick]};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_taken
    assign o_taken[slot] = ram_read && (pick == 1'(slot));
  end

  // A row is marked ready the cycle after its write, so the RAM never reads a row in
  // the cycle it is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      last_r <= 1'b0;
      head_valid_r <= 1'b0;
      head_tag_r <= '0;
    end else begin
      if (stage_pop) ready_r[{stage_head.slot, stage_head.id}] <= 1'b1;
      if (ram_read) begin
        ready_r[read_row] <= 1'b0;
        last_r <= pick;
        head_valid_r <= 1'b1;
        head_tag_r.slot <= pick;
        head_tag_r.id <= i_next_id[pick];
        head_tag_r.error <= error_r[read_row];
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  // Error flags need no reset
  always_ff @(posedge i_clk) begin
    if (stage_pop) error_r[{stage_head.slot, stage_head.id}] <= stage_head.error;
  end

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk(i_clk),
    .i_re(ram_read),
    .i_raddr(read_row),
    .o_rdata(o_data),
    .i_we(stage_pop),
    .i_waddr({stage_head.slot, stage_head.id}),
    .i_wdata(stage_data_r[stage_rd_r])
  );

  assign o_valid = head_valid_r;
  assign o_slot = head_tag_r.slot;
  assign o_id = head_tag_r.id;
  assign o_error = head_tag_r.error;

`ifndef SYNTHESIS
  initial begin
    assert (STAGE_DEPTH == (1 << STAGE_PTR_W))
    else $fatal(1, "line buffer stage depth must be a power of two");
  end

  a_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(stage_count_r) + 32'(stage_pushes) - 32'(stage_pop)) <= STAGE_DEPTH)
  else $error("push into a full line buffer stage");
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop from an empty line buffer");
  a_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_pop |-> !ready_r[{
    stage_head.slot, stage_head.id
  }])
  else $error("line returned on a read ID whose last line is still buffered");
`endif

endmodule
