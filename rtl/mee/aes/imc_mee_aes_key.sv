// AES-256 key expansion

module imc_mee_aes_key
  import imc_mee_pkg::*;
#(
  localparam int unsigned ROUNDS = 14,
  localparam int unsigned ROUND_KEYS = ROUNDS + 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,
  input logic [KEY_W-1:0] i_key,
  output logic o_busy,
  output logic o_done,
  output logic [ROUND_KEYS-1:0][BLOCK_W-1:0] o_round_keys
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned KEY_WORDS = KEY_W / WORD_W;
  localparam int unsigned WORDS = 4 * ROUND_KEYS;
  localparam int unsigned INDEX_W = $clog2(WORDS);

  // Words w[i] of the schedule; while it runs, the newest word sits last
  logic [WORD_W-1:0] words_r[WORDS];
  logic [INDEX_W-1:0] index_r;
  logic [7:0] rcon_r;
  logic busy_r;
  logic done_r;
  logic [2:0] phase;
  logic [WORD_W-1:0] previous;
  logic [WORD_W-1:0] sub_in;
  logic [WORD_W-1:0] sub_out;
  logic [WORD_W-1:0] temp;
  logic [WORD_W-1:0] next_word;
  logic last_step;

  assign phase = index_r[2:0];
  assign previous = words_r[WORDS-1];
  assign last_step = (index_r == INDEX_W'(WORDS - 1));

  // Rotate before the substitution at the start of each key-length step
  assign sub_in = (phase == 3'd0) ? {previous[23:0], previous[31:24]} : previous;

  for (genvar lane = 0; lane < 4; lane++) begin : g_sub
    imc_mee_aes_sbox u_sbox (
      .i_in (sub_in[8*lane+:8]),
      .o_out(sub_out[8*lane+:8])
    );
  end

  always_comb begin
    unique case (phase)
      3'd0: temp = sub_out ^ {rcon_r, 24'h0};
      3'd4: temp = sub_out;
      default: temp = previous;
    endcase
  end

  assign next_word = words_r[WORDS-KEY_WORDS] ^ temp;

  // Step counter and round constant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      index_r <= '0;
      rcon_r  <= 8'h01;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        index_r <= INDEX_W'(KEY_WORDS);
        rcon_r  <= 8'h01;
      end else if (busy_r) begin
        index_r <= index_r + 1'b1;
        if (phase == 3'd0) rcon_r <= {rcon_r[6:0], 1'b0};
        if (last_step) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Load the key words last, then shift each new word in behind them
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      for (int unsigned word = 0; word < KEY_WORDS; word++) begin
        words_r[WORDS-KEY_WORDS+word] <= i_key[KEY_W-1-WORD_W*word-:WORD_W];
      end
    end else if (busy_r) begin
      for (int unsigned word = 0; word < WORDS - 1; word++) begin
        words_r[word] <= words_r[word+1];
      end
      words_r[WORDS-1] <= next_word;
    end
  end

  for (genvar round = 0; round < ROUND_KEYS; round++) begin : g_round_key
    assign o_round_keys[round] = {
      words_r[4*round], words_r[4*round+1], words_r[4*round+2], words_r[4*round+3]
    };
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_done_after_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> $past(o_busy) && !o_busy)
    else $error("key expansion done without running");
  a_rcon_in_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> rcon_r != 8'h00)
    else $error("round constant shifted out");
  // verilog_format: on
`endif

endmodule
