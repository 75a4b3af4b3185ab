// Metadata table clear

module imc_mig_init
  import imc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,
  input addr_t i_meta_base,
  input page_t i_first,
  input logic [31:0] i_count,
  output logic o_busy,
  output logic o_done,

  // Cached entries are dropped first
  output logic o_inval_req,
  input  logic i_inval_done,

  // Zero beats
  output logic  o_w_valid,
  output addr_t o_w_addr,
  input  logic  i_w_ready,
  input  logic  i_b_valid,
  input  logic  i_b_error,
  output logic  o_err_valid,
  output addr_t o_err_addr
);

  localparam int unsigned ACK_DEPTH = 16;

  typedef enum logic [1:0] {
    INIT_IDLE,
    INIT_INVAL,
    INIT_WRITE,
    INIT_ACK
  } init_state_e;

  init_state_e state_r;
  addr_t base_r;
  page_t page_r;
  logic [31:0] left_r;
  logic beat_r;
  logic ack_full;
  logic ack_empty;
  logic w_fire;

  assign o_busy = (state_r != INIT_IDLE);
  assign o_inval_req = (state_r == INIT_INVAL);

  // Two beats of one entry, at META_BASE + 128 * page. The base is taken at the start,
  // so the address adder does not follow an input port.
  assign o_w_valid = (state_r == INIT_WRITE) && !ack_full;
  assign o_w_addr = base_r + ADDR_W'({page_r, beat_r, 6'b0});
  assign w_fire = o_w_valid && i_w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INIT_IDLE;
      base_r  <= '0;
      page_r  <= '0;
      left_r  <= '0;
      beat_r  <= 1'b0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      unique case (state_r)
        INIT_IDLE: begin
          if (i_start) begin
            state_r <= INIT_INVAL;
            base_r  <= i_meta_base;
            page_r  <= i_first;
            left_r  <= i_count;
            beat_r  <= 1'b0;
          end
        end
        INIT_INVAL: begin
          if (i_inval_done) state_r <= (left_r == '0) ? INIT_ACK : INIT_WRITE;
        end
        INIT_WRITE: begin
          if (w_fire) begin
            beat_r <= !beat_r;
            if (beat_r) begin
              page_r <= page_r + 1'b1;
              left_r <= left_r - 1'b1;
              if (left_r == 32'd1) state_r <= INIT_ACK;
            end
          end
        end
        INIT_ACK: begin
          if (ack_empty) begin
            state_r <= INIT_IDLE;
            o_done  <= 1'b1;
          end
        end
        default: state_r <= INIT_IDLE;
      endcase
    end
  end

  // Addresses wait for their B, for the error report
  imc_fifo #(
    .WIDTH(ADDR_W),
    .DEPTH(ACK_DEPTH)
  ) u_ack (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (w_fire),
    .i_data (o_w_addr),
    .o_full (ack_full),
    .i_pop  (i_b_valid && !ack_empty),
    .o_data (o_err_addr),
    .o_empty(ack_empty),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_err_valid = i_b_valid && i_b_error && !ack_empty;

`ifndef SYNTHESIS
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !ack_empty)
  else $error("metadata clear response without a write");
`endif

endmodule
