// AES engine

module imc_mee_aes_engine
  import imc_mee_pkg::*;
#(
  parameter int unsigned SOURCES = 3
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [KEY_W-1:0] i_key,
  input logic i_key_load,
  output logic o_key_busy,
  output logic o_key_done,
  output logic [HASH_POWERS-1:0][MAC_W-1:0] o_hash_pow,
  input logic [SOURCES-1:0] i_req_valid,
  input aes_req_t [SOURCES-1:0] i_req,
  output logic [SOURCES-1:0] o_req_ready,
  output logic o_rsp_valid,
  output aes_rsp_t o_rsp
);

  localparam int unsigned ROUNDS = 14;
  localparam int unsigned LANES = KS_BLOCKS + 1;
  localparam int unsigned MASK_LANE = KS_BLOCKS;
  localparam int unsigned STAGES = ROUNDS + 2;
  localparam int unsigned BLOCK_BYTES = BLOCK_W / 8;
  localparam int unsigned WHERE_W = 40;
  localparam int unsigned POWER_W = $clog2(HASH_POWERS);

  typedef enum logic [2:0] {
    KEY_IDLE,
    KEY_DRAIN,
    KEY_EXPAND,
    KEY_HASH_ISSUE,
    KEY_HASH_WAIT,
    KEY_POWERS
  } key_state_e;

  // Request, source and hash key flag carried down the pipeline
  typedef struct packed {
    logic hash_key;
    aes_src_e src;
    aes_req_t req;
  } side_t;

  key_state_e key_state_r;
  key_state_e key_state_nxt;
  logic [ROUNDS:0][BLOCK_W-1:0] round_keys;
  logic expand_busy;
  logic expand_done;
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow_r;
  mac_t power_acc_r;
  logic [POWER_W-1:0] power_index_r;
  mac_t power_product;
  logic key_done_r;

  logic [SOURCES-1:0] grant;
  logic [SOURCES-1:0] above_last_r;
  logic accept;
  logic [$clog2(SOURCES+1)-1:0] grant_index;
  aes_req_t chosen;

  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] data_r;
  side_t side_r[STAGES];
  logic [LANES-1:0][BLOCK_W-1:0] input_blocks;
  logic [LANES-1:0][BLOCK_W-1:0] output_blocks;
  side_t out_side;
  logic hash_key_back;

  // Key expansion
  imc_mee_aes_key u_key (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(key_state_r == KEY_DRAIN && valid_r == '0),
    .i_key(i_key),
    .o_busy(expand_busy),
    .o_done(expand_done),
    .o_round_keys(round_keys)
  );

  // Round-robin choice among the sources, starting above the last grant
  always_comb begin
    logic found;
    grant = '0;
    grant_index = '0;
    found = 1'b0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (!found && i_req_valid[source] && above_last_r[source]) begin
        grant[source] = 1'b1;
        grant_index = ($bits(grant_index))'(source);
        found = 1'b1;
      end
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (!found && i_req_valid[source]) begin
        grant[source] = 1'b1;
        grant_index = ($bits(grant_index))'(source);
        found = 1'b1;
      end
    end
  end

  // Select the granted request with a one-hot mux
  always_comb begin
    chosen = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      chosen |= i_req[source] & {$bits(aes_req_t) {grant[source]}};
    end
  end

  assign o_req_ready = (key_state_r == KEY_IDLE) ? grant : '0;
  assign accept = |(i_req_valid & o_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_last_r <= '1;
    end else if (accept) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        above_last_r[source] <= (source > int'(grant_index));
      end
    end
  end

  // Stage 0 holds the chosen request, or the hash key request at KEY_LOAD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], accept || key_state_r == KEY_HASH_ISSUE};
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      side_r[0].hash_key <= 1'b0;
      side_r[0].src <= aes_src_e'(grant_index);
      side_r[0].req <= chosen;
      data_r[0] <= (chosen.kind == AES_DATA);
    end else if (key_state_r == KEY_HASH_ISSUE) begin
      side_r[0] <= '0;
      side_r[0].hash_key <= 1'b1;
      data_r[0] <= 1'b0;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        side_r[stage] <= side_r[stage-1];
        data_r[stage] <= data_r[stage-1];
      end
    end
  end

  // Build the AES inputs of the request in stage 0
  always_comb begin
    for (int unsigned block = 0; block < KS_BLOCKS; block++) begin
      input_blocks[block] = {
        DOMAIN_KEYSTREAM, 8'(block), WHERE_W'(side_r[0].req.where), side_r[0].req.nonce
      };
    end
    if (side_r[0].hash_key) begin
      input_blocks[MASK_LANE] = {DOMAIN_HASH_KEY, 120'h0};
    end else if (side_r[0].req.kind == AES_NODE) begin
      input_blocks[MASK_LANE] = {
        DOMAIN_NODE_TAG, 8'(side_r[0].req.level), WHERE_W'(side_r[0].req.where), side_r[0].req.nonce
      };
    end else begin
      input_blocks[MASK_LANE] = {
        DOMAIN_DATA_TAG, 8'h00, WHERE_W'(side_r[0].req.where), side_r[0].req.nonce
      };
    end
  end

  // Initial key addition, then one round per stage
  // Keystream lanes load only for data requests, so node requests leave them still.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [BLOCK_W-1:0] state_r[ROUNDS+1];
    logic [BLOCK_W-1:0] round_out[ROUNDS+1];
    logic lane_used[ROUNDS+1];

    assign round_out[0] = input_blocks[lane] ^ round_keys[0];

    for (genvar round = 1; round <= ROUNDS; round++) begin : g_round
      imc_mee_aes_round #(
        .LAST(round == ROUNDS)
      ) u_round (
        .i_state(state_r[round-1]),
        .i_round_key(round_keys[round]),
        .o_state(round_out[round])
      );
    end

    for (genvar round = 0; round <= ROUNDS; round++) begin : g_stage
      assign lane_used[round] = valid_r[round] && (lane == MASK_LANE || data_r[round]);

      always_ff @(posedge i_clk) begin
        if (lane_used[round]) state_r[round] <= round_out[round];
      end
    end

    assign output_blocks[lane] = state_r[ROUNDS];
  end

  // Answer from the last stage, keystream bytes in bus order
  assign out_side = side_r[STAGES-1];
  assign hash_key_back = valid_r[STAGES-1] && out_side.hash_key;

  always_comb begin
    o_rsp = '0;
    o_rsp.src = out_side.src;
    o_rsp.tag = out_side.req.tag;
    for (int unsigned block = 0; block < KS_BLOCKS; block++) begin
      for (int unsigned byte_index = 0; byte_index < BLOCK_BYTES; byte_index++) begin
        o_rsp.keystream[8*(BLOCK_BYTES*block+byte_index)+:8] =
            output_blocks[block][BLOCK_W-1-8*byte_index-:8];
      end
    end
    o_rsp.mask = output_blocks[MASK_LANE][MAC_W-1:0];
  end

  assign o_rsp_valid = valid_r[STAGES-1] && !out_side.hash_key;

  // KEY_LOAD: let earlier requests leave under the old key, expand, send the hash key block down the pipeline, then raise H to each power
  imc_mee_hash_gf_mul u_power (
    .i_a(power_acc_r),
    .i_b(hash_pow_r[0]),
    .o_product(power_product)
  );

  always_comb begin
    key_state_nxt = key_state_r;
    unique case (key_state_r)
      KEY_IDLE: if (i_key_load) key_state_nxt = KEY_DRAIN;
      KEY_DRAIN: if (valid_r == '0) key_state_nxt = KEY_EXPAND;
      KEY_EXPAND: if (expand_done) key_state_nxt = KEY_HASH_ISSUE;
      KEY_HASH_ISSUE: key_state_nxt = KEY_HASH_WAIT;
      KEY_HASH_WAIT: if (hash_key_back) key_state_nxt = KEY_POWERS;
      KEY_POWERS: if (power_index_r == POWER_W'(HASH_POWERS - 1)) key_state_nxt = KEY_IDLE;
      default: key_state_nxt = KEY_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_state_r <= KEY_IDLE;
      key_done_r <= 1'b0;
      power_index_r <= '0;
      hash_pow_r <= '0;
      power_acc_r <= '0;
    end else begin
      key_state_r <= key_state_nxt;
      key_done_r  <= (key_state_r == KEY_POWERS) && (key_state_nxt == KEY_IDLE);
      if (hash_key_back && key_state_r == KEY_HASH_WAIT) begin
        hash_pow_r[0] <= output_blocks[MASK_LANE][MAC_W-1:0];
        power_acc_r   <= output_blocks[MASK_LANE][MAC_W-1:0];
        power_index_r <= POWER_W'(1);
      end else if (key_state_r == KEY_POWERS) begin
        hash_pow_r[power_index_r] <= power_product;
        power_acc_r <= power_product;
        power_index_r <= power_index_r + 1'b1;
      end
    end
  end

  assign o_key_busy = (key_state_r != KEY_IDLE);
  assign o_key_done = key_done_r;
  assign o_hash_pow = hash_pow_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_latency_matches: assert property (@(posedge i_clk) STAGES == AES_LAT)
    else $error("pipeline of %0d stages, AES_LAT is %0d", STAGES, AES_LAT);
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_req_ready))
    else $error("more than one AES source granted");
  a_grant_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_ready & ~i_req_valid) == '0)
    else $error("AES ready given to a source without a request");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && accept |-> ##AES_LAT o_rsp_valid)
    else $error("AES request not answered AES_LAT cycles later");
  logic [AES_LAT-1:0] accept_history;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accept_history <= '0;
    else accept_history <= {accept_history[AES_LAT-2:0], accept};
  end
  a_no_extra: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> accept_history[AES_LAT-1])
    else $error("AES answer without a request AES_LAT cycles before");
  a_idle_while_loading: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_key_busy |-> !accept)
    else $error("AES request accepted during KEY_LOAD");
  a_expand_in_state: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expand_busy |-> key_state_r == KEY_EXPAND)
    else $error("key expansion outside its state");
  a_expand_drained: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expand_busy |-> valid_r == '0)
    else $error("key expansion started with AES requests in flight");
  // verilog_format: on
`endif

endmodule
