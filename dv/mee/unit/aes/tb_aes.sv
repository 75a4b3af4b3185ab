// AES engine testbench

module tb_aes;
  import imc_mee_pkg::*;

  localparam int unsigned SOURCES = 3;
  localparam int unsigned ROUNDS = 14;
  localparam int unsigned KEY_CYCLES_MAX = 100;
  localparam int unsigned REQUESTS_PER_KEY = 1500;
  localparam int unsigned FAIR_CYCLES = 300;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam string VECTOR_FILE = "dv/mee/tests/fixtures/aes256_vectors.txt";

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [KEY_W-1:0] key_t;

  typedef struct {
    int unsigned due;
    aes_src_e src;
    aes_req_t req;
  } pending_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  key_t key;
  logic key_load;
  logic key_busy;
  logic key_done;
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow;
  logic [SOURCES-1:0] req_valid;
  aes_req_t [SOURCES-1:0] req;
  logic [SOURCES-1:0] req_ready;
  logic rsp_valid;
  aes_rsp_t rsp;

  imc_mee_aes_engine #(
    .SOURCES(SOURCES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_key(key),
    .i_key_load(key_load),
    .o_key_busy(key_busy),
    .o_key_done(key_done),
    .o_hash_pow(hash_pow),
    .i_req_valid(req_valid),
    .i_req(req),
    .o_req_ready(req_ready),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(negedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Count key done pulses against the loads started
  int unsigned loads_started;
  int unsigned loads_done;

  always @(posedge clk) begin
    if (rst_n && key_done) begin
      if (loads_done >= loads_started) begin
        $error("cycle %0d: key done without a KEY_LOAD", cycle);
        errors++;
      end else begin
        loads_done++;
      end
    end
  end

  // Reference AES-256, written from the standard: S-box from the field inverse and the
  // affine map, byte k of a block at bits 127-8k to 120-8k
  logic [7:0] model_sbox_table[256];

  function automatic logic [7:0] gf8_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    product = '0;
    for (int step = 0; step < 8; step++) begin
      if (b[step]) product ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  function automatic logic [7:0] model_sbox_entry(logic [7:0] x);
    logic [7:0] inverse;
    logic [7:0] result;
    inverse = 8'h01;
    for (int power = 0; power < 254; power++) inverse = gf8_mul(inverse, x);
    result = 8'h63;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      result[bit_index] ^= inverse[bit_index] ^ inverse[(bit_index+4)%8]
                         ^ inverse[(bit_index+5)%8] ^ inverse[(bit_index+6)%8]
                         ^ inverse[(bit_index+7)%8];
    end
    return result;
  endfunction

  function automatic void model_expand(key_t cipher_key, output block_t round_keys[ROUNDS+1]);
    logic [31:0] words[4*(ROUNDS+1)];
    logic [31:0] temp;
    logic [ 7:0] rcon;
    rcon = 8'h01;
    for (int index = 0; index < 8; index++) words[index] = cipher_key[255-32*index-:32];
    for (int index = 8; index < 4 * (ROUNDS + 1); index++) begin
      temp = words[index-1];
      if (index % 8 == 0) begin
        temp = {temp[23:0], temp[31:24]};
        for (int lane = 0; lane < 4; lane++) temp[8*lane+:8] = model_sbox_table[temp[8*lane+:8]];
        temp ^= {rcon, 24'h0};
        rcon = gf8_mul(rcon, 8'h02);
      end else if (index % 8 == 4) begin
        for (int lane = 0; lane < 4; lane++) temp[8*lane+:8] = model_sbox_table[temp[8*lane+:8]];
      end
      words[index] = words[index-8] ^ temp;
    end
    for (int round = 0; round <= ROUNDS; round++) begin
      round_keys[round] = {words[4*round], words[4*round+1], words[4*round+2], words[4*round+3]};
    end
  endfunction

  function automatic block_t model_encrypt_expanded(block_t round_keys[ROUNDS+1], block_t block);
    logic [7:0] state[16];
    logic [7:0] next [16];
    for (int index = 0; index < 16; index++) state[index] = block[127-8*index-:8];
    for (int index = 0; index < 16; index++) state[index] ^= round_keys[0][127-8*index-:8];
    for (int round = 1; round <= ROUNDS; round++) begin
      for (int index = 0; index < 16; index++) state[index] = model_sbox_table[state[index]];
      for (int column = 0; column < 4; column++) begin
        for (int row = 0; row < 4; row++) next[4*column+row] = state[4*((column+row)%4)+row];
      end
      if (round != ROUNDS) begin
        for (int column = 0; column < 4; column++) begin
          logic [7:0] a[4];
          for (int row = 0; row < 4; row++) a[row] = next[4*column+row];
          next[4*column]   = gf8_mul(a[0], 2) ^ gf8_mul(a[1], 3) ^ a[2] ^ a[3];
          next[4*column+1] = a[0] ^ gf8_mul(a[1], 2) ^ gf8_mul(a[2], 3) ^ a[3];
          next[4*column+2] = a[0] ^ a[1] ^ gf8_mul(a[2], 2) ^ gf8_mul(a[3], 3);
          next[4*column+3] = gf8_mul(a[0], 3) ^ a[1] ^ a[2] ^ gf8_mul(a[3], 2);
        end
      end
      for (int index = 0; index < 16; index++)
      state[index] = next[index] ^ round_keys[round][127-8*index-:8];
    end
    for (int index = 0; index < 16; index++) block[127-8*index-:8] = state[index];
    return block;
  endfunction

  function automatic block_t model_encrypt(key_t cipher_key, block_t block);
    block_t round_keys[ROUNDS+1];
    model_expand(cipher_key, round_keys);
    return model_encrypt_expanded(round_keys, block);
  endfunction

  // Bit-serial GF(2^64) product, one bit of b per step
  function automatic mac_t serial_mul(mac_t a, mac_t b);
    mac_t acc;
    logic carry;
    acc = '0;
    for (int step = MAC_W - 1; step >= 0; step--) begin
      carry = acc[MAC_W-1];
      acc   = acc << 1;
      if (carry) acc ^= 64'h1b;
      if (b[step]) acc ^= a;
    end
    return acc;
  endfunction

  // Check the model against the published vectors
  int unsigned vectors_checked;

  task automatic check_model_vectors();
    int file;
    string line;
    string kind;
    key_t vector_key;
    block_t first;
    block_t second;
    block_t third;
    int fields;
    file = $fopen(VECTOR_FILE, "r");
    if (file == 0) $fatal(1, "cannot open %s", VECTOR_FILE);
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s %h %h %h %h", kind, vector_key, first, second, third);
      if (kind == "E" && fields == 4) begin
        if (model_encrypt(vector_key, first) !== second) begin
          $error("model fails block vector, key %h", vector_key);
          errors++;
        end
      end else if (kind == "C" && fields == 5) begin
        if ((model_encrypt(vector_key, first) ^ second) !== third) begin
          $error("model fails counter-mode vector, counter %h", first);
          errors++;
        end
      end else begin
        $fatal(1, "unparsed vector line: %s", line);
      end
      vectors_checked++;
    end
    $fclose(file);
    $display("model checked against %0d published vectors", vectors_checked);
    if (vectors_checked < 5) $fatal(1, "only %0d vectors in %s", vectors_checked, VECTOR_FILE);
  endtask

  // Expected answers
  block_t current_round_keys[ROUNDS+1];
  key_t current_key;
  pending_t pending[$];
  int unsigned answered;
  int unsigned answered_kind[2];
  int unsigned accepted_by_source[SOURCES];

  function automatic block_t aes_input(int lane, aes_req_t request);
    if (lane < KS_BLOCKS) begin
      return {8'h01, 8'(lane), 40'(request.where), request.nonce};
    end else if (request.kind == AES_NODE) begin
      return {8'h03, 5'h0, request.level, 40'(request.where), request.nonce};
    end
    return {8'h02, 8'h00, 40'(request.where), request.nonce};
  endfunction

  function automatic void check_answer();
    pending_t expected;
    block_t output_block;
    data_t keystream;
    mac_t mask;
    logic due;
    due = (pending.size() != 0) && (pending[0].due == cycle);
    if (rsp_valid !== due) begin
      $error("cycle %0d: answer valid %b, expected %b", cycle, rsp_valid, due);
      errors++;
    end
    if (pending.size() != 0 && pending[0].due < cycle) void'(pending.pop_front());
    if (!due) return;
    expected = pending.pop_front();
    for (int block = 0; block < KS_BLOCKS; block++) begin
      output_block = model_encrypt_expanded(current_round_keys, aes_input(block, expected.req));
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        keystream[8*(16*block+byte_index)+:8] = output_block[127-8*byte_index-:8];
      end
    end
    mask = model_encrypt_expanded(current_round_keys, aes_input(KS_BLOCKS, expected.req)) [63:0];
    if (rsp.src !== expected.src || rsp.tag !== expected.req.tag || rsp.mask !== mask) begin
      $error("cycle %0d: answer source %0d tag %h mask %h, expected source %0d tag %h mask %h",
             cycle, rsp.src, rsp.tag, rsp.mask, expected.src, expected.req.tag, mask);
      errors++;
    end
    if (expected.req.kind == AES_DATA && rsp.keystream !== keystream) begin
      $error("cycle %0d: keystream of line %h counter %h differs", cycle, expected.req.where,
             expected.req.nonce);
      errors++;
    end
    answered++;
    answered_kind[expected.req.kind]++;
  endfunction

  // Sources: each holds its request until it is taken
  int valid_percent;
  bit all_data;

  function automatic aes_req_t random_request();
    aes_req_t request;
    request.tag   = req_tag_t'($urandom());
    request.kind  = all_data ? AES_DATA : aes_kind_e'($urandom_range(1));
    request.level = level_t'($urandom());
    request.where = {$urandom(), $urandom()};
    request.nonce = {$urandom(), $urandom(), $urandom()};
    case ($urandom_range(
        7
    ))
      0: request.nonce = '0;
      1: request.nonce = '1;
      2: request.where = '1;
      default: ;
    endcase
    return request;
  endfunction

  task automatic drive_sources();
    for (int source = 0; source < SOURCES; source++) begin
      if (!req_valid[source] && $urandom_range(99) < valid_percent) begin
        req_valid[source] = 1'b1;
        req[source] = random_request();
      end
    end
  endtask

  // One cycle, entered just after a falling edge: drive the sources, then before the rising
  // edge check the answer and record handshakes
  task automatic step();
    logic [SOURCES-1:0] taken;
    drive_sources();
    #0.5;
    cycle++;
    check_answer();
    if ($countones(req_ready) > 1 || (req_ready & ~req_valid) != 0) begin
      $error("cycle %0d: ready %b for valid %b", cycle, req_ready, req_valid);
      errors++;
    end
    if (key_busy && req_ready != 0) begin
      $error("cycle %0d: ready during KEY_LOAD", cycle);
      errors++;
    end
    taken = req_valid & req_ready;
    for (int source = 0; source < SOURCES; source++) begin
      if (taken[source]) begin
        pending_t entry;
        entry.due = cycle + AES_LAT;
        entry.src = aes_src_e'(source);
        entry.req = req[source];
        pending.push_back(entry);
        accepted_by_source[source]++;
      end
    end
    @(negedge clk);
    req_valid &= ~taken;
  endtask

  // Run KEY_LOAD and check its timing, H and the powers
  task automatic load_key(key_t new_key);
    int unsigned start;
    int unsigned busy_cycles;
    mac_t h;
    mac_t power;
    key = new_key;
    key_load = 1'b1;
    loads_started++;
    step();
    key_load = 1'b0;
    start = cycle;
    busy_cycles = 0;
    while (!key_done) begin
      step();
      if (key_busy) busy_cycles++;
      if (cycle - start > 2 * KEY_CYCLES_MAX) $fatal(1, "KEY_LOAD never finished");
    end
    if (cycle - start >= KEY_CYCLES_MAX) begin
      $error("KEY_LOAD took %0d cycles", cycle - start);
      errors++;
    end
    if (busy_cycles == 0) begin
      $error("key busy never raised");
      errors++;
    end
    step();
    if (key_busy || key_done) begin
      $error("key busy %b or done %b after the done pulse", key_busy, key_done);
      errors++;
    end
    if (loads_done != loads_started) begin
      $error("%0d key done pulses for %0d loads", loads_done, loads_started);
      errors++;
    end
    current_key = new_key;
    model_expand(new_key, current_round_keys);
    h = model_encrypt_expanded(current_round_keys, {8'h04, 120'h0}) [63:0];
    power = h;
    for (int index = 0; index < HASH_POWERS; index++) begin
      if (hash_pow[index] !== power) begin
        $error("H^%0d is %h, expected %h", index + 1, hash_pow[index], power);
        errors++;
      end
      power = serial_mul(power, h);
    end
    $display("[%0d] key %h loaded in %0d cycles, H %h", cycle, new_key, cycle - start, h);
  endtask

  task automatic traffic(int requests);
    int unsigned target;
    target = answered + requests;
    while (answered < target) step();
  endtask

  task automatic drain();
    valid_percent = 0;
    repeat (AES_LAT + 4) step();
    if (pending.size() != 0) begin
      $error("%0d requests never answered", pending.size());
      errors++;
      pending.delete();
    end
  endtask

  function automatic key_t random_key();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // Reset for one clock edge under full load. The reset changes just after clock edges, as a reset
  // flop drives it. The requests in flight and those taken at the reset edge are lost, the
  // sources drop theirs, and the key is loaded again.
  task automatic short_reset_in_traffic();
    int unsigned lead;
    lead = $urandom_range(1, 3 * AES_LAT);
    valid_percent = 100;
    repeat (lead) step();
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    repeat (2) step();
    while (pending.size() != 0 && pending[$].due > cycle) void'(pending.pop_back());
    req_valid = '0;
    valid_percent = 0;
    repeat (AES_LAT + 2) step();
    load_key(random_key());
    valid_percent = 60;
    traffic(REQUESTS_PER_KEY / 4);
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    answered = 0;
    vectors_checked = 0;
    valid_percent = 0;
    all_data = 0;
    key = '0;
    key_load = 1'b0;
    loads_started = 0;
    loads_done = 0;
    req_valid = '0;
    req = '0;
    for (int value = 0; value < 256; value++) model_sbox_table[value] = model_sbox_entry(8'(value));
    check_model_vectors();

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    repeat (2) step();

    // Keys of the published vectors, then random keys
    load_key(256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f);
    $display("[%0d] random requests, light load", cycle);
    valid_percent = 20;
    traffic(REQUESTS_PER_KEY / 2);
    $display("[%0d] random requests, every source always asking", cycle);
    valid_percent = 100;
    traffic(REQUESTS_PER_KEY / 2);
    drain();

    // Fair shares with every source asking every cycle
    begin
      int unsigned start_count[SOURCES];
      valid_percent = 100;
      all_data = 1;
      foreach (start_count[source]) start_count[source] = accepted_by_source[source];
      repeat (FAIR_CYCLES) step();
      for (int source = 0; source < SOURCES; source++) begin
        int unsigned share;
        share = accepted_by_source[source] - start_count[source];
        if (share + 1 < FAIR_CYCLES / SOURCES || share > FAIR_CYCLES / SOURCES + 1) begin
          $error("source %0d took %0d of %0d grants", source, share, FAIR_CYCLES);
          errors++;
        end
      end
      all_data = 0;
    end

    // A KEY_LOAD behind requests still in flight lets them finish under the old key
    load_key(256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4);
    traffic(REQUESTS_PER_KEY);
    drain();

    for (int round = 0; round < 3; round++) begin
      load_key({
               $urandom(),
               $urandom(),
               $urandom(),
               $urandom(),
               $urandom(),
               $urandom(),
               $urandom(),
               $urandom()
               });
      valid_percent = 60;
      traffic(REQUESTS_PER_KEY);
      drain();
    end

    for (int trial = 0; trial < 4; trial++) begin
      $display("[%0d] reset of one edge under full load", cycle);
      short_reset_in_traffic();
    end

    $display("answered %0d requests: %0d data, %0d node; by source %0d %0d %0d", answered,
             answered_kind[AES_DATA], answered_kind[AES_NODE], accepted_by_source[0],
             accepted_by_source[1], accepted_by_source[2]);
    $display("%0d key loads, %0d key done pulses", loads_started, loads_done);
    if (loads_started == 0 || loads_done != loads_started) begin
      $error("%0d key done pulses for %0d loads", loads_done, loads_started);
      errors++;
    end
    if (answered == 0) begin
      $error("no request was answered");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
