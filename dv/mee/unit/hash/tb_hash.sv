// Tag units testbench

module tb_hash;
  import imc_mee_pkg::*;

  localparam int unsigned USER_W = 9;
  localparam int unsigned WORDS = DATA_W / MAC_W;
  localparam int unsigned RANDOM_PRODUCTS = 4000;
  localparam int unsigned BEATS_PER_KEY = 600;
  localparam int unsigned CORNERS = 9;

  typedef struct {
    int unsigned due;
    dn_kind_e kind;
    data_t data;
    mac_t mask;
    logic [USER_W-1:0] user;
  } beat_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  // Multiplier alone
  mac_t mul_a;
  mac_t mul_b;
  mac_t mul_product;

  imc_mee_hash_gf_mul u_mul (
    .i_a(mul_a),
    .i_b(mul_b),
    .o_product(mul_product)
  );

  // Verify and sign units on one input stream
  logic [HASH_POWERS-1:0][MAC_W-1:0] hash_pow;
  logic in_valid;
  dn_kind_e in_kind;
  data_t in_data;
  mac_t in_mask;
  logic [USER_W-1:0] in_user;
  logic verify_valid;
  data_t verify_data;
  mac_t verify_hash;
  logic [USER_W-1:0] verify_user;
  logic sign_valid;
  data_t sign_data;
  mac_t sign_mac;
  logic [USER_W-1:0] sign_user;

  imc_mee_hash_verify #(
    .USER_W(USER_W)
  ) u_verify (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_hash_pow(hash_pow),
    .i_valid(in_valid),
    .i_kind(in_kind),
    .i_data(in_data),
    .i_user(in_user),
    .o_valid(verify_valid),
    .o_data(verify_data),
    .o_hash(verify_hash),
    .o_user(verify_user)
  );

  imc_mee_hash_sign #(
    .USER_W(USER_W)
  ) u_sign (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_hash_pow(hash_pow),
    .i_valid(in_valid),
    .i_kind(in_kind),
    .i_data(in_data),
    .i_mask(in_mask),
    .i_user(in_user),
    .o_valid(sign_valid),
    .o_data(sign_data),
    .o_mac(sign_mac),
    .o_user(sign_user)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = !clk;

  // Bit-serial product: one bit of b per step, highest first, reducing as it shifts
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

  // PolyHash over the first n words by Horner's rule
  function automatic mac_t model_poly(data_t data, int n, mac_t h);
    mac_t acc;
    acc = '0;
    for (int word = 0; word < n; word++) begin
      acc = serial_mul(acc ^ data[word*MAC_W+:MAC_W], h);
    end
    return acc;
  endfunction

  function automatic mac_t random_mac();
    return {$urandom(), $urandom()};
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic mac_t corner(int index);
    case (index)
      0: return 64'h0;
      1: return 64'h1;
      2: return 64'h2;
      3: return 64'h1b;
      4: return 64'h8000_0000_0000_0000;
      5: return 64'hffff_ffff_ffff_ffff;
      6: return 64'h8000_0000_0000_0001;
      7: return 64'hf000_0000_0000_0000;
      default: return 64'h5555_5555_aaaa_aaaa;
    endcase
  endfunction

  // Check the multiplier for one operand pair
  task automatic check_product(mac_t a, mac_t b);
    mac_t expected;
    mul_a = a;
    mul_b = b;
    #0.1;
    expected = serial_mul(a, b);
    if (mul_product !== expected) begin
      $error("product %h * %h is %h, expected %h", a, b, mul_product, expected);
      errors++;
    end
  endtask

  // Expected outputs and their checks
  beat_t expected[$];
  int unsigned checked;
  int unsigned kind_count[4];
  mac_t key_h;

  function automatic void check_outputs();
    beat_t beat;
    data_t data_sign;
    mac_t  p8;
    mac_t  p7;
    mac_t  hash_expected;
    mac_t  mac_expected;
    logic  due;
    due = (expected.size() != 0) && (expected[0].due == cycle);
    if (verify_valid !== due || sign_valid !== due) begin
      $error("cycle %0d: verify valid %b, sign valid %b, expected %b", cycle, verify_valid,
             sign_valid, due);
      errors++;
    end
    if (expected.size() != 0 && expected[0].due < cycle) begin
      $error("cycle %0d: beat due at %0d was not answered", cycle, expected[0].due);
      errors++;
      void'(expected.pop_front());
    end
    if (!due) return;
    beat = expected.pop_front();
    p8 = model_poly(beat.data, 8, key_h);
    p7 = model_poly(beat.data, 7, key_h);
    data_sign = beat.data;
    case (beat.kind)
      DN_DATA: begin
        hash_expected = p8;
        mac_expected  = p8 ^ beat.mask;
      end
      DN_NODE: begin
        hash_expected = p7;
        mac_expected = p7 ^ beat.mask;
        data_sign[DATA_W-1:BODY_W] = p7 ^ beat.mask;
      end
      default: begin
        hash_expected = '0;
        mac_expected  = '0;
      end
    endcase
    if (verify_data !== beat.data || verify_hash !== hash_expected
        || verify_user !== beat.user) begin
      $error("cycle %0d: verify kind %s hash %h user %h, expected hash %h user %h%s", cycle,
             beat.kind.name(), verify_hash, verify_user, hash_expected, beat.user,
             verify_data !== beat.data ? ", data differs" : "");
      errors++;
    end
    if (sign_data !== data_sign || sign_mac !== mac_expected || sign_user !== beat.user) begin
      $error("cycle %0d: sign kind %s mac %h tag word %h, expected mac %h tag word %h%s", cycle,
             beat.kind.name(), sign_mac, sign_data[DATA_W-1:BODY_W], mac_expected,
             data_sign[DATA_W-1:BODY_W],
             sign_data[BODY_W-1:0] !== data_sign[BODY_W-1:0] ? ", body differs" : "");
      errors++;
    end
    checked++;
  endfunction

  // Drive one cycle: check the outputs, then present the next input
  task automatic step(bit valid, dn_kind_e kind, data_t data, mac_t mask);
    @(negedge clk);
    cycle++;
    check_outputs();
    in_valid = valid;
    in_kind  = kind;
    in_data  = data;
    in_mask  = mask;
    in_user  = USER_W'($urandom());
    if (valid) begin
      beat_t beat;
      beat.due  = cycle + HASH_LAT;
      beat.kind = kind;
      beat.data = data;
      beat.mask = mask;
      beat.user = in_user;
      expected.push_back(beat);
      kind_count[kind]++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(1'b0, dn_kind_e'($urandom_range(3)), random_data(), random_mac());
  endtask

  // Load H and its powers, computed with the serial product
  task automatic load_key(mac_t h);
    key_h = h;
    hash_pow[0] = h;
    for (int power = 1; power < HASH_POWERS; power++) begin
      hash_pow[power] = serial_mul(hash_pow[power-1], h);
    end
  endtask

  // Random beats: kind, data pattern and gaps drawn at random
  task automatic stream(int beats, int valid_percent);
    int sent;
    sent = 0;
    while (sent < beats) begin
      if ($urandom_range(99) < valid_percent) begin
        data_t data;
        case ($urandom_range(
            9
        ))
          0: data = '0;
          1: data = '1;
          2: data = {WORDS{corner($urandom_range(CORNERS - 1))}};
          default: data = random_data();
        endcase
        step(1'b1, dn_kind_e'($urandom_range(3)), data, random_mac());
        sent++;
      end else begin
        step(1'b0, dn_kind_e'($urandom_range(3)), random_data(), random_mac());
      end
    end
    idle(HASH_LAT + 2);
  endtask

  // Reset for one clock edge in a back-to-back stream. The reset changes just after clock edges,
  // as a reset flop drives it. The beats in flight and the one sampled at the reset edge are
  // lost, and the stream goes on in the next cycle.
  task automatic short_reset_in_stream();
    int unsigned reset_cycle;
    int unsigned lead;
    lead = $urandom_range(HASH_LAT, 3 * HASH_LAT);
    repeat (lead) begin
      step(1'b1, dn_kind_e'($urandom_range(3)), random_data(), random_mac());
    end
    @(posedge clk);
    rst_n <= 1'b0;
    step(1'b1, dn_kind_e'($urandom_range(3)), random_data(), random_mac());
    reset_cycle = cycle;
    @(posedge clk);
    rst_n <= 1'b1;
    while (expected.size() != 0 && expected[$].due > reset_cycle) void'(expected.pop_back());
    stream(BEATS_PER_KEY / 8, 100);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    cycle = 0;
    in_valid = 1'b0;
    in_kind = DN_DATA;
    in_data = '0;
    in_mask = '0;
    in_user = '0;
    load_key(64'h1);

    // Multiplier on corner pairs, then random pairs
    $display("multiplier: corner operands");
    for (int a = 0; a < CORNERS; a++) begin
      for (int b = 0; b < CORNERS; b++) check_product(corner(a), corner(b));
    end
    $display("multiplier: %0d random operand pairs", RANDOM_PRODUCTS);
    for (int pair = 0; pair < RANDOM_PRODUCTS; pair++) begin
      case (pair % 4)
        0: check_product(random_mac(), random_mac());
        1: check_product(random_mac(), corner($urandom_range(CORNERS - 1)));
        2: check_product(corner($urandom_range(CORNERS - 1)), random_mac());
        default: check_product(random_mac() | 64'hff00_0000_0000_0000, random_mac());
      endcase
    end

    // Reset, with the outputs low throughout and just after
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      in_valid = 1'b1;
      if (verify_valid !== 1'b0 || sign_valid !== 1'b0) begin
        $error("tag unit output valid in reset");
        errors++;
      end
    end
    in_valid = 1'b0;
    rst_n = 1'b1;
    idle(HASH_LAT + 1);

    // Corner keys and random keys, sparse and back-to-back beats
    for (int key = 0; key < CORNERS + 4; key++) begin
      mac_t h;
      h = (key < CORNERS) ? corner(key) : random_mac();
      load_key(h);
      $display("[%0d] hash key %h: %0d beats", cycle, h, BEATS_PER_KEY);
      stream(BEATS_PER_KEY / 2, 40);
      stream(BEATS_PER_KEY / 2, 100);
    end

    // Resets of one edge under a full stream
    for (int trial = 0; trial < 8; trial++) begin
      load_key(random_mac());
      $display("[%0d] reset of one edge in a back-to-back stream", cycle);
      short_reset_in_stream();
    end

    if (expected.size() != 0) begin
      $error("%0d beats never answered", expected.size());
      errors++;
    end
    $display("checked %0d beats: %0d data, %0d node, %0d tag block, %0d plain", checked,
             kind_count[DN_DATA], kind_count[DN_NODE], kind_count[DN_TAGBLK], kind_count[DN_PLAIN]);
    if (checked == 0) begin
      $error("no beat was checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
