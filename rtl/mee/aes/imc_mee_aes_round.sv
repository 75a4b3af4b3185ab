// AES round

module imc_mee_aes_round
  import imc_mee_pkg::*;
#(
  parameter bit LAST = 1'b0
) (
  input  logic [BLOCK_W-1:0] i_state,
  input  logic [BLOCK_W-1:0] i_round_key,
  output logic [BLOCK_W-1:0] o_state
);

  localparam int unsigned BYTES = BLOCK_W / 8;
  localparam int unsigned ROWS = 4;
  localparam int unsigned COLUMNS = BYTES / ROWS;

  // Byte k of a state is bits 127-8k to 120-8k, at row k mod 4 and column k / 4
  logic [BYTES-1:0][7:0] in_bytes;
  logic [BYTES-1:0][7:0] sub_bytes;
  logic [BYTES-1:0][7:0] shifted;
  logic [BYTES-1:0][7:0] mixed;
  logic [BLOCK_W-1:0] mixed_state;

  // Multiply by x in GF(2^8)
  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  for (genvar index = 0; index < BYTES; index++) begin : g_byte
    assign in_bytes[index] = i_state[BLOCK_W-1-8*index-:8];

    // Substitute
    imc_mee_aes_sbox u_sbox (
      .i_in (in_bytes[index]),
      .o_out(sub_bytes[index])
    );

    // Shift row r left by r columns
    assign shifted[index] = sub_bytes[4*(((index/ROWS)+(index%ROWS))%COLUMNS)+(index%ROWS)];

    assign mixed_state[BLOCK_W-1-8*index-:8] = mixed[index];
  end

  // Mix each column, except in the last round
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    logic [7:0] a0;
    logic [7:0] a1;
    logic [7:0] a2;
    logic [7:0] a3;

    assign a0 = shifted[4*column];
    assign a1 = shifted[4*column+1];
    assign a2 = shifted[4*column+2];
    assign a3 = shifted[4*column+3];

    if (LAST) begin : g_last
      assign mixed[4*column]   = a0;
      assign mixed[4*column+1] = a1;
      assign mixed[4*column+2] = a2;
      assign mixed[4*column+3] = a3;
    end else begin : g_mix
      assign mixed[4*column]   = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
      assign mixed[4*column+1] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
      assign mixed[4*column+2] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
      assign mixed[4*column+3] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    end
  end

  // Add the round key
  assign o_state = mixed_state ^ i_round_key;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_state, i_round_key})) begin
      a_known :
      assert final (!$isunknown(o_state))
      else $error("round output unknown for a known state and key");
    end
  end
`endif

endmodule
