// Compressor and decompressor testbench

module tb_codec;
  import imc_pkg::*;

  localparam int unsigned RANDOM_LINES = 4000;
  localparam int unsigned FULL_RATE_LINES = 500;
  localparam int unsigned STALL_LINES = 1000;
  localparam int unsigned LATENCY_LINES = 20;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned COMP_LATENCY = 4;
  localparam int unsigned DECOMP_LATENCY = 2;
  localparam int unsigned BASE_LINES = 64;
  localparam int unsigned MAX_VECTORS = 8192;
  localparam int unsigned MIN_VECTORS = 1000;
  localparam int unsigned VECTOR_W = 8 + 4 + 4 + 2 * DATA_W;
  localparam string VECTOR_FILE = "dv/tests/cases/codec/comp_vectors.hex";
  localparam string BASE_FILE = "dv/tests/cases/codec/base_lines.hex";

  // Codes and sizes as the specification lists them
  localparam logic [3:0] ZERO = 4'd0;
  localparam logic [3:0] REPEAT = 4'd1;
  localparam logic [3:0] FIRST_DELTA = 4'd2;
  localparam logic [3:0] LAST_DELTA = 4'd7;
  localparam logic [3:0] BASE1 = 4'd8;
  localparam logic [3:0] BASE2 = 4'd9;
  localparam logic [3:0] BASE3 = 4'd10;
  localparam logic [3:0] RAW = 4'd11;
  localparam logic [3:0] POISON = 4'd15;
  localparam int SPEC_BYTES[12] = '{0, 8, 17, 25, 41, 22, 38, 38, 16, 32, 48, 64};
  localparam int SPEC_GRANULES[12] = '{0, 1, 2, 2, 3, 2, 3, 3, 1, 2, 3, 4};
  localparam int DELTA_BASE_BYTES[2:7] = '{8, 8, 8, 4, 4, 2};
  localparam int DELTA_BYTES[2:7] = '{1, 2, 4, 1, 2, 1};
  localparam int BASE_CAPACITY[8:10] = '{8, 24, 40};

  typedef byte unsigned line_bytes_t[LINE_BYTES];

  // A line sent back through the decompressor, with the line it must give
  typedef struct {
    dn_r_t beat;
    data_t line;
  } loop_beat_t;

  logic clk;
  logic rst_n;

  // Compressor ports
  logic comp_valid;
  comp_req_t comp_req;
  logic comp_ready;
  logic comp_base_read;
  logic [BASE_IDX_W-1:0] comp_base_idx;
  data_t comp_base_data;
  logic comp_out_valid;
  comp_rsp_t comp_out;
  logic comp_out_ready;

  // Decompressor ports
  logic dec_valid;
  dn_r_t dec_r;
  logic dec_base_read;
  logic [BASE_IDX_W-1:0] dec_base_idx;
  data_t dec_base_data;
  logic [1:0] dec_out_valid;
  id_t [1:0] dec_out_id;
  data_t [1:0] dec_out_data;
  logic [1:0] dec_out_error;
  rd_ctx_t [1:0] dec_out_ctx;

  // Test control
  int errors;
  int cycle;
  string phase;
  int comp_valid_pct;
  int comp_ready_pct;
  int dec_valid_pct;
  bit comp_spaced;
  bit comp_full_rate;
  int comp_sent;
  int comp_checked;
  int comp_exact_latency;
  int dec_bypassed;
  int dec_expanded;
  int enables;
  bit comp_accepted;
  bit drivers_paused;
  data_t base_table[BASE_LINES];
  bit coded_lines;
  bit comp_from_vectors;
  bit loop_all_offsets;
  int loop_pct;
  bit dec_from_loop;
  data_t dec_loop_line;
  int stalled_base_reads;
  int code_count[16];
  int loop_count[16][LINE_GRANULES];

  // Directed vectors and their base lines, written by the generator in cases/
  logic [VECTOR_W-1:0] vectors[MAX_VECTORS];
  logic [DATA_W-1:0] vector_bases[BASE_LINES];
  comp_req_t vector_req_q[$];
  comp_rsp_t vector_rsp_q[$];
  loop_beat_t loop_q[$];

  // Compressor scoreboard
  comp_rsp_t comp_expected_q[$];
  data_t comp_line_q[$];
  int comp_accept_enables_q[$];
  int comp_accept_cycle_q[$];
  bit comp_head_shown;
  bit comp_prev_stalled;
  comp_rsp_t comp_prev_out;

  // Decompressor scoreboard for the expansion port
  id_t dec_expected_id_q[$];
  rd_ctx_t dec_expected_ctx_q[$];
  data_t dec_expected_data_q[$];
  bit dec_expected_error_q[$];
  bit dec_expected_loop_q[$];
  int dec_due_q[$];

  imc_comp u_comp (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_valid(comp_valid),
    .i_req(comp_req),
    .o_ready(comp_ready),
    .o_base_read(comp_base_read),
    .o_base_idx(comp_base_idx),
    .i_base_data(comp_base_data),
    .o_valid(comp_out_valid),
    .o_rsp(comp_out),
    .i_ready(comp_out_ready)
  );

  imc_decomp u_decomp (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_valid(dec_valid),
    .i_r(dec_r),
    .o_base_read(dec_base_read),
    .o_base_idx(dec_base_idx),
    .i_base_data(dec_base_data),
    .o_valid(dec_out_valid),
    .o_id(dec_out_id),
    .o_data(dec_out_data),
    .o_error(dec_out_error),
    .o_ctx(dec_out_ctx)
  );

  // Base-line store read by both units. A read answers in the next cycle, and
  // a cycle after no read gives random bytes, so a reader must read again
  // whenever it needs the line.
  always @(posedge clk) begin
    comp_base_data <= comp_base_read ? base_table[comp_base_idx] : random_data();
    dec_base_data  <= dec_base_read ? base_table[dec_base_idx] : random_data();
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report a mismatch, and stop once too many have been seen
  function automatic void fail(string message);
    errors++;
    $error("cycle %0d (%s): %s", cycle, phase, message);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic data_t to_data(line_bytes_t line);
    data_t data;
    for (int index = 0; index < LINE_BYTES; index++) data[index*8+:8] = line[index];
    return data;
  endfunction

  function automatic line_bytes_t to_bytes(data_t data);
    line_bytes_t line;
    for (int index = 0; index < LINE_BYTES; index++) line[index] = data[index*8+:8];
    return line;
  endfunction

  // Draw a line from a mix of zero, edge and random patterns
  function automatic data_t random_line();
    data_t data;
    int kind;
    kind = $urandom_range(9);
    data = '0;
    case (kind)
      0, 1: data = '0;
      2: data[$urandom_range(LINE_BYTES-1)*8+:8] = 8'($urandom_range(255, 1));
      3: data[$urandom_range(DATA_W-1)] = 1'b1;
      4: data[0] = 1'b1;
      5: data[DATA_W-1] = 1'b1;
      6: data = '1;
      7: data = {(LINE_BYTES / 8) {64'(random_data())}};
      default: data = random_data();
    endcase
    return data;
  endfunction

  // Draw a line of elements near zero or near a random base, at some delta width
  function automatic data_t random_delta_line();
    data_t data;
    int variant = $urandom_range(LAST_DELTA, FIRST_DELTA);
    int k = DELTA_BASE_BYTES[variant];
    int d = DELTA_BYTES[variant];
    longint unsigned base = {$urandom, $urandom};
    longint limit = 64'sd1 <<< (8 * d - 1);
    int choice;
    data = '0;
    for (int element = 0; element < LINE_BYTES / k; element++) begin
      longint delta;
      longint unsigned value;
      choice = $urandom_range(3);
      unique case (choice)
        0: delta = limit - 64'(2 - $urandom_range(3));
        1: delta = -limit + 64'(1 - $urandom_range(3));
        default: delta = longint'($urandom_range(2 * 32'(limit) - 1)) - limit;
      endcase
      value = (element == 0 || $urandom_range(1)) ? base + 64'(delta) : 64'(delta);
      for (int index = 0; index < k; index++) data[(element*k+index)*8+:8] = value[index*8+:8];
    end
    return data;
  endfunction

  // Copy a base line and change some of its bytes
  function automatic data_t near_base_line(data_t base);
    int counts[12] = '{0, 1, 7, 8, 9, 23, 24, 25, 39, 40, 41, 64};
    int count = ($urandom_range(1)) ? counts[$urandom_range(11)] : $urandom_range(LINE_BYTES);
    data_t data = base;
    int changed = 0;
    bit [LINE_BYTES-1:0] touched = '0;
    while (changed < count) begin
      int place = $urandom_range(LINE_BYTES - 1);
      if (!touched[place]) begin
        touched[place]   = 1'b1;
        data[place*8+:8] = data[place*8+:8] + 8'($urandom_range(255, 1));
        changed++;
      end
    end
    return data;
  endfunction

  function automatic comp_req_t random_comp_req();
    comp_req_t req;
    req.src = 1'($urandom);
    req.tag = TAG_W'($urandom);
    req.page = PAGE_W'($urandom);
    req.line = LINE_W'($urandom);
    req.data = random_line();
    req.base_valid = 1'($urandom);
    req.base_idx = BASE_IDX_W'($urandom);
    if (coded_lines) begin
      int choice = $urandom_range(3);
      unique case (choice)
        0: req.data = random_delta_line();
        1, 2: begin
          req.data = near_base_line(base_table[req.base_idx]);
          req.base_valid = ($urandom_range(7) != 0);
        end
        default: ;
      endcase
    end
    return req;
  endfunction

  // Read a little-endian value of some bytes
  function automatic longint unsigned read_le(line_bytes_t line, int at, int count);
    longint unsigned value = 0;
    for (int index = count - 1; index >= 0; index--) value = (value << 8) | 64'(line[at+index]);
    return value;
  endfunction

  // Write a little-endian value into some bytes
  function automatic void write_le(ref line_bytes_t line, input int at, input int count,
                                   input longint unsigned value);
    for (int index = 0; index < count; index++) line[at+index] = value[index*8+:8];
  endfunction

  // Tell whether a value of some bytes fits a signed delta of fewer bytes
  function automatic bit fits_delta(longint unsigned value, int width, int delta_width);
    longint signed extended;
    longint signed limit;
    if (width < 8) begin
      value = value & ((64'd1 << (8 * width)) - 1);
      if (value[8*width-1]) value = value | ~((64'd1 << (8 * width)) - 1);
    end
    extended = signed'(value);
    limit = 64'sd1 <<< (8 * delta_width - 1);
    return extended >= -limit && extended < limit;
  endfunction

  // Reference encoder of one code; returns 0 when the code does not apply
  function automatic bit encode_model(logic [3:0] code, line_bytes_t line, line_bytes_t base,
                                      bit base_valid, output line_bytes_t encoded);
    foreach (encoded[index]) encoded[index] = 8'h00;
    if (code == ZERO) begin
      foreach (line[index]) if (line[index] != 0) return 1'b0;
      return 1'b1;
    end else if (code == REPEAT) begin
      foreach (line[index]) if (line[index] != line[index%8]) return 1'b0;
      for (int index = 0; index < 8; index++) encoded[index] = line[index];
      return 1'b1;
    end else if (code >= FIRST_DELTA && code <= LAST_DELTA) begin
      int k = DELTA_BASE_BYTES[code];
      int d = DELTA_BYTES[code];
      int n = LINE_BYTES / k;
      longint unsigned element_mask = (k == 8) ? '1 : ((64'd1 << (8 * k)) - 1);
      longint unsigned base_value = read_le(line, 0, k);
      write_le(encoded, 0, k, base_value);
      for (int element = 0; element < n; element++) begin
        longint unsigned value = read_le(line, element * k, k);
        longint unsigned delta;
        if (fits_delta(value, k, d)) begin
          delta = value;
          encoded[k+element/8][element%8] = 1'b1;
        end else begin
          delta = (value - base_value) & element_mask;
          if (!fits_delta(delta, k, d)) return 1'b0;
        end
        write_le(encoded, k + n / 8 + element * d, d, delta);
      end
      return 1'b1;
    end else if (code >= BASE1 && code <= BASE3) begin
      int next = 8;
      if (!base_valid) return 1'b0;
      for (int index = 0; index < LINE_BYTES; index++) begin
        if (line[index] != base[index]) begin
          if (next - 8 >= BASE_CAPACITY[code]) return 1'b0;
          encoded[index/8][index%8] = 1'b1;
          encoded[next] = line[index];
          next++;
        end
      end
      return 1'b1;
    end else if (code == RAW) begin
      encoded = line;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reference compressor: the smallest slot, then the lowest code
  function automatic comp_rsp_t comp_model(comp_req_t req);
    comp_rsp_t rsp;
    line_bytes_t line = to_bytes(req.data);
    line_bytes_t base = to_bytes(base_table[req.base_idx]);
    line_bytes_t encoded;
    bit found = 1'b0;
    rsp.src = req.src;
    rsp.tag = req.tag;
    rsp.page = req.page;
    rsp.line = req.line;
    rsp.base_valid = req.base_valid;
    rsp.base_idx = req.base_idx;
    rsp.code = RAW;
    rsp.data = req.data;
    rsp.raw = req.data;
    for (int granules = 0; granules <= LINE_GRANULES && !found; granules++) begin
      for (int code = 0; code <= RAW && !found; code++) begin
        if (SPEC_GRANULES[code] == granules && encode_model(
                4'(code), line, base, req.base_valid, encoded
            )) begin
          found = 1'b1;
          rsp.code = 4'(code);
          rsp.data = to_data(encoded);
        end
      end
    end
    return rsp;
  endfunction

  // Reference expansion of a slot that starts at byte 0
  function automatic data_t expand_model(logic [3:0] code, line_bytes_t slot, data_t base,
                                         output bit error);
    line_bytes_t line;
    error = 1'b0;
    foreach (line[index]) line[index] = 8'h00;
    if (code == REPEAT) begin
      foreach (line[index]) line[index] = slot[index%8];
    end else if (code >= FIRST_DELTA && code <= LAST_DELTA) begin
      int k = DELTA_BASE_BYTES[code];
      int d = DELTA_BYTES[code];
      int n = LINE_BYTES / k;
      longint unsigned element_mask = (k == 8) ? '1 : ((64'd1 << (8 * k)) - 1);
      longint unsigned base_value = read_le(slot, 0, k);
      for (int element = 0; element < n; element++) begin
        longint unsigned delta = read_le(slot, k + n / 8 + element * d, d);
        longint unsigned value;
        bit zero_base = slot[k+element/8][element%8];
        if (delta[8*d-1]) delta = delta | ~((64'd1 << (8 * d)) - 1);
        value = zero_base ? delta : delta + base_value;
        value = value & element_mask;
        for (int index = 0; index < k; index++) line[element*k+index] = value[index*8+:8];
      end
    end else if (code >= BASE1 && code <= BASE3) begin
      line_bytes_t base_bytes = to_bytes(base);
      int next = 8;
      for (int index = 0; index < LINE_BYTES; index++) begin
        if (slot[index/8][index%8]) begin
          line[index] = slot[next];
          next++;
        end else begin
          line[index] = base_bytes[index];
        end
      end
    end else begin
      error = 1'b1;
    end
    return to_data(line);
  endfunction

  // Build a downstream beat whose slot holds a well-formed encoding of the code
  function automatic dn_r_t random_encoded_beat(logic [3:0] code);
    dn_r_t beat;
    line_bytes_t block;
    line_bytes_t slot;
    int gran;
    beat.id = ID_W'($urandom);
    beat.resp = chance(50) ? RESP_OKAY : RESP_EXOKAY;
    beat.last = 1'b1;
    beat.ctx.code = code;
    beat.ctx.base_valid = chance(90);
    beat.ctx.base_idx = BASE_IDX_W'($urandom);
    beat.ctx.counted = 1'($urandom);
    beat.ctx.epoch = 1'($urandom);
    block = to_bytes(random_data());
    foreach (slot[index]) slot[index] = 8'h00;
    if (code >= BASE1 && code <= BASE3) begin
      int count = $urandom_range(BASE_CAPACITY[code]);
      int placed = 0;
      while (placed < count) begin
        int position = $urandom_range(LINE_BYTES - 1);
        if (!slot[position/8][position%8]) begin
          slot[position/8][position%8] = 1'b1;
          placed++;
        end
      end
      for (int index = 0; index < count; index++) slot[8+index] = 8'($urandom);
    end else begin
      for (int index = 0; index < SPEC_BYTES[code]; index++) slot[index] = 8'($urandom);
    end
    gran = $urandom_range(LINE_GRANULES - SPEC_GRANULES[code]);
    for (int index = 0; index < SPEC_GRANULES[code] * GRANULE_BYTES; index++) begin
      block[gran*GRANULE_BYTES+index] = slot[index];
    end
    beat.ctx.gran = 2'(gran);
    beat.data = to_data(block);
    return beat;
  endfunction

  function automatic dn_r_t random_beat();
    dn_r_t beat;
    int kind = $urandom_range(9);
    beat = random_encoded_beat(4'($urandom_range(BASE3, REPEAT)));
    case (kind)
      0, 1: begin
        beat.ctx.code = RAW;
        beat.ctx.gran = 2'd0;
      end
      2: begin
        beat.ctx.code = ZERO;
        beat.ctx.gran = 2'd0;
      end
      3: begin
        beat.resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
        beat.ctx.code = 4'($urandom);
        beat.ctx.gran = 2'($urandom);
      end
      4: beat.ctx.code = 4'($urandom_range(14, 12));
      5: beat.ctx.code = POISON;
      default: ;
    endcase
    return beat;
  endfunction

  // Drive the compressor input and output ready
  always @(negedge clk) begin
    if (drivers_paused) begin
    end else if (comp_accepted || !comp_valid) begin
      comp_valid = 1'b0;
      if (comp_spaced) comp_valid = (cycle % 8 == 0);
      else comp_valid = chance(comp_valid_pct);
      if (comp_from_vectors) begin
        comp_valid = comp_valid && vector_req_q.size() > 0;
        if (comp_valid) comp_req = vector_req_q[0];
      end else begin
        comp_req = random_comp_req();
      end
    end
    if (!drivers_paused) comp_out_ready = comp_full_rate || chance(comp_ready_pct);
  end

  // Drive the decompressor, with the compressor's lines first
  always @(negedge clk) begin
    if (!drivers_paused) begin
      dec_from_loop = 1'b0;
      if (loop_q.size() > 0 && chance(loop_pct)) begin
        automatic loop_beat_t loop = loop_q.pop_front();
        dec_valid = 1'b1;
        dec_r = loop.beat;
        dec_loop_line = loop.line;
        dec_from_loop = 1'b1;
      end else begin
        dec_valid = chance(dec_valid_pct);
        dec_r = random_beat();
      end
    end
  end

  // Place a compressed line in a beat at a granule offset, with other bytes around it
  function automatic dn_r_t loop_beat(comp_rsp_t rsp, int gran);
    dn_r_t beat;
    line_bytes_t block = to_bytes(random_data());
    line_bytes_t encoded = to_bytes(rsp.data);
    beat.id = ID_W'($urandom);
    beat.resp = RESP_OKAY;
    beat.last = 1'b1;
    beat.ctx.code = rsp.code;
    beat.ctx.gran = 2'(gran);
    beat.ctx.base_valid = rsp.base_valid;
    beat.ctx.base_idx = rsp.base_idx;
    beat.ctx.counted = 1'($urandom);
    beat.ctx.epoch = 1'($urandom);
    for (int index = 0; index < SPEC_GRANULES[rsp.code] * GRANULE_BYTES; index++) begin
      block[gran*GRANULE_BYTES+index] = encoded[index];
    end
    beat.data = to_data(block);
    return beat;
  endfunction

  // Send a compressed line back through the decompressor
  function automatic void loop_back(comp_rsp_t rsp, data_t line);
    int last_gran = (rsp.code == ZERO) ? LINE_GRANULES - 1 : LINE_GRANULES - SPEC_GRANULES[rsp.code];
    if (rsp.code > RAW) return;
    if (loop_all_offsets) begin
      for (int gran = 0; gran <= last_gran; gran++) loop_q.push_back('{loop_beat(rsp, gran), line});
    end else begin
      loop_q.push_back('{loop_beat(rsp, $urandom_range(last_gran)), line});
    end
  endfunction

  // Check the compressor
  always @(posedge clk) begin
    comp_accepted = 1'b0;
    if (!rst_n) begin
      if (comp_ready !== 1'b0) fail("compressor ready during reset");
      comp_expected_q.delete();
      comp_line_q.delete();
      loop_q.delete();
      comp_accept_enables_q.delete();
      comp_accept_cycle_q.delete();
      comp_head_shown   = 1'b0;
      comp_prev_stalled = 1'b0;
    end else begin
      // Whole-pipeline stall
      if (comp_ready !== (comp_out_ready || !comp_out_valid)) begin
        fail("compressor ready is not the whole-pipeline stall");
      end

      // Held output under a stall
      if (comp_prev_stalled && (!comp_out_valid || comp_out !== comp_prev_out)) begin
        fail("compressor output changed while stalled");
      end

      // Arrival after exactly four moving cycles
      if (comp_out_valid === 1'b1) begin
        if (comp_expected_q.size() == 0) begin
          fail("compressor output with nothing in flight");
        end else if (!comp_head_shown) begin
          comp_head_shown = 1'b1;
          if (enables - comp_accept_enables_q[0] != COMP_LATENCY - 1) begin
            fail($sformatf(
                 "compressor line arrived after %0d moving cycles",
                 enables - comp_accept_enables_q[0] + 1
                 ));
          end
          if (cycle - comp_accept_cycle_q[0] == COMP_LATENCY) comp_exact_latency++;
          else if (phase == "latency") begin
            fail($sformatf("compressor latency %0d", cycle - comp_accept_cycle_q[0]));
          end
        end
      end else if (comp_out_valid !== 1'b0) begin
        fail("compressor output valid unknown");
      end

      // Compare the taken line
      if (comp_out_valid === 1'b1 && comp_out_ready && comp_expected_q.size() > 0) begin
        automatic comp_rsp_t expected = comp_expected_q.pop_front();
        automatic data_t line = comp_line_q.pop_front();
        void'(comp_accept_enables_q.pop_front());
        void'(comp_accept_cycle_q.pop_front());
        comp_head_shown = 1'b0;
        comp_checked++;
        expected.raw = line;
        if (comp_out.raw !== line) begin
          fail($sformatf(
               "compressor passed line %h beside the encoding, expected %h", comp_out.raw, line));
        end
        if (comp_out.code !== expected.code) begin
          fail($sformatf(
               "compressor gave code %0d, expected %0d for line %h (base valid %b, base %h)",
               comp_out.code,
               expected.code,
               line,
               expected.base_valid,
               base_table[expected.base_idx]
               ));
        end else if (comp_out !== expected) begin
          fail($sformatf(
               "compressor code %0d encoded line %h as %h, expected %h",
               comp_out.code,
               line,
               comp_out.data,
               expected.data
               ));
        end
        if (comp_out.code <= RAW) code_count[comp_out.code]++;
        loop_back(comp_out, line);
      end

      // Full rate takes a line every cycle
      if (comp_full_rate && comp_valid && !comp_ready) fail("compressor stalled at full rate");

      // Take a new line
      if (comp_valid && comp_ready) begin
        if (comp_from_vectors) begin
          comp_expected_q.push_back(vector_rsp_q.pop_front());
          void'(vector_req_q.pop_front());
        end else begin
          comp_expected_q.push_back(comp_model(comp_req));
        end
        comp_line_q.push_back(comp_req.data);
        comp_accept_enables_q.push_back(enables + 1);
        comp_accept_cycle_q.push_back(cycle);
        comp_accepted = 1'b1;
        comp_sent++;
      end

      if (comp_ready) enables++;
      comp_prev_stalled = comp_out_valid && !comp_out_ready;
      comp_prev_out = comp_out;
    end
  end

  // Check the decompressor
  always @(posedge clk) begin
    if (!rst_n) begin
      if (dec_out_valid[0] !== 1'b0) fail("decompressor bypass valid during reset");
      dec_expected_id_q.delete();
      dec_expected_ctx_q.delete();
      dec_expected_data_q.delete();
      dec_expected_error_q.delete();
      dec_expected_loop_q.delete();
      dec_due_q.delete();
    end else begin
      bit bypass_error;
      bit bypass;
      bypass_error = dec_r.resp[1] || (dec_r.ctx.code > RAW);
      bypass = bypass_error || dec_r.ctx.code == RAW || dec_r.ctx.code == ZERO;

      // Bypass port in the same cycle
      if (dec_out_valid[0] !== (dec_valid && bypass)) begin
        fail("decompressor bypass valid wrong");
      end else if (dec_valid && bypass) begin
        automatic data_t expected = (!bypass_error && dec_r.ctx.code == RAW) ? dec_r.data : '0;
        if (dec_from_loop) begin
          expected = dec_loop_line;
          loop_count[dec_r.ctx.code][dec_r.ctx.gran]++;
        end
        dec_bypassed++;
        if (dec_out_id[0] !== dec_r.id || dec_out_ctx[0] !== dec_r.ctx) begin
          fail("decompressor bypass id or context wrong");
        end
        if (dec_out_error[0] !== bypass_error) begin
          fail($sformatf(
               "decompressor bypass error %b for code %0d resp %0d",
               dec_out_error[0],
               dec_r.ctx.code,
               dec_r.resp
               ));
        end
        if (dec_out_data[0] !== expected) fail("decompressor bypass data wrong");
      end

      // Expansion port two cycles later
      if (dec_due_q.size() > 0 && dec_due_q[0] == cycle) begin
        automatic id_t id = dec_expected_id_q.pop_front();
        automatic rd_ctx_t ctx = dec_expected_ctx_q.pop_front();
        automatic data_t data = dec_expected_data_q.pop_front();
        automatic bit error = dec_expected_error_q.pop_front();
        automatic bit from_loop = dec_expected_loop_q.pop_front();
        void'(dec_due_q.pop_front());
        dec_expanded++;
        if (dec_out_valid[1] !== 1'b1) begin
          fail("decompressor expansion missing");
        end else begin
          if (dec_out_id[1] !== id || dec_out_ctx[1] !== ctx) begin
            fail("decompressor expansion id or context wrong");
          end
          if (dec_out_error[1] !== error) begin
            fail($sformatf(
                 "decompressor expansion error %b for code %0d", dec_out_error[1], ctx.code));
          end
          if (dec_out_data[1] !== data) begin
            fail($sformatf(
                 "decompressor code %0d gran %0d expanded to %h, expected %h%s",
                 ctx.code,
                 ctx.gran,
                 dec_out_data[1],
                 data,
                 from_loop ? " (the compressed line)" : ""
                 ));
          end
        end
      end else if (dec_out_valid[1] !== 1'b0) begin
        fail("decompressor expansion valid unexpected");
      end

      // Predict the expansion of a new beat
      if (dec_valid && !bypass) begin
        automatic line_bytes_t block = to_bytes(dec_r.data);
        line_bytes_t slot;
        bit error;
        data_t data;
        foreach (slot[index]) begin
          automatic int from = index + dec_r.ctx.gran * GRANULE_BYTES;
          slot[index] = (from < LINE_BYTES) ? block[from] : 8'h00;
        end
        data = expand_model(dec_r.ctx.code, slot, base_table[dec_r.ctx.base_idx], error);
        if (dec_r.ctx.code >= BASE1 && dec_r.ctx.code <= BASE3 && !dec_r.ctx.base_valid) begin
          error = 1'b1;
          data  = '0;
        end
        if (dec_from_loop) begin
          if (data !== dec_loop_line) begin
            fail($sformatf(
                 "reference expansion of code %0d disagrees with the line %h",
                 dec_r.ctx.code,
                 dec_loop_line
                 ));
          end
          data  = dec_loop_line;
          error = 1'b0;
          loop_count[dec_r.ctx.code][dec_r.ctx.gran]++;
        end
        dec_expected_id_q.push_back(dec_r.id);
        dec_expected_ctx_q.push_back(dec_r.ctx);
        dec_expected_data_q.push_back(data);
        dec_expected_error_q.push_back(error);
        dec_expected_loop_q.push_back(dec_from_loop);
        dec_due_q.push_back(cycle + DECOMP_LATENCY);
      end
    end
    cycle++;
  end

  // Wait for a number of lines through the compressor
  task automatic wait_lines(int count);
    int target = comp_checked + count;
    while (comp_checked < target) @(posedge clk);
  endtask

  task automatic drain();
    comp_valid_pct = 0;
    dec_valid_pct = 0;
    comp_spaced = 1'b0;
    loop_pct = 100;
    while (comp_expected_q.size() > 0 || loop_q.size() > 0 || dec_due_q.size() > 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Read the directed vectors, and check each against the reference encoder
  task automatic load_vectors();
    int count = 0;
    foreach (vectors[index]) vectors[index] = '1;
    foreach (vector_bases[index]) vector_bases[index] = 'x;
    $readmemh(VECTOR_FILE, vectors);
    $readmemh(BASE_FILE, vector_bases);
    foreach (vector_bases[index]) begin
      if ($isunknown(vector_bases[index])) fail($sformatf("base line %0d not read", index));
    end
    foreach (base_table[index]) base_table[index] = vector_bases[index];
    foreach (vectors[index]) begin
      comp_req_t req;
      comp_rsp_t rsp;
      comp_rsp_t model;
      if (vectors[index] === '1) break;
      if ($isunknown(vectors[index])) begin
        fail($sformatf("vector %0d unreadable", index));
        break;
      end
      req.src = 1'($urandom);
      req.tag = TAG_W'($urandom);
      req.page = PAGE_W'($urandom);
      req.line = LINE_W'($urandom);
      req.base_idx = BASE_IDX_W'(vectors[index][VECTOR_W-1-:8]);
      req.base_valid = vectors[index][VECTOR_W-9-:4] != 4'd0;
      rsp.code = vectors[index][VECTOR_W-13-:4];
      req.data = vectors[index][2*DATA_W-1-:DATA_W];
      rsp.data = vectors[index][DATA_W-1:0];
      rsp.src = req.src;
      rsp.tag = req.tag;
      rsp.page = req.page;
      rsp.line = req.line;
      rsp.base_valid = req.base_valid;
      rsp.base_idx = req.base_idx;
      rsp.raw = req.data;

      // A disagreement here is between the two reference encoders, not the design
      model = comp_model(req);
      if (model !== rsp) begin
        fail($sformatf(
             "vector %0d: encoder model gives code %0d %h, reference gives code %0d %h",
             index,
             rsp.code,
             rsp.data,
             model.code,
             model.data
             ));
      end
      vector_req_q.push_back(req);
      vector_rsp_q.push_back(rsp);
      count++;
    end
    if (count < MIN_VECTORS) fail($sformatf("only %0d vectors read from %s", count, VECTOR_FILE));
  endtask

  // Every code must have been chosen, and expanded at every offset its slot allows
  task automatic check_coverage();
    for (int code = 0; code <= RAW; code++) begin
      int last_gran = (code == ZERO) ? LINE_GRANULES - 1 : LINE_GRANULES - SPEC_GRANULES[code];
      if (code_count[code] == 0) fail($sformatf("compressor never chose code %0d", code));
      for (int gran = 0; gran <= last_gran; gran++) begin
        if (loop_count[code][gran] == 0) begin
          fail($sformatf("code %0d never decompressed at granule %0d", code, gran));
        end
      end
    end
  endtask

  // Copy a base line with a few bytes changed, so it takes a BASE code
  function automatic comp_req_t base_coded_req(int base);
    comp_req_t req;
    req = random_comp_req();
    req.base_valid = 1'b1;
    req.base_idx = BASE_IDX_W'(base);
    req.data = base_table[base];
    for (int change = 0; change < 1 + $urandom_range(BASE_CAPACITY[BASE1] - 1); change++) begin
      req.data[$urandom_range(LINE_BYTES-1)*8+:8] ^= 8'($urandom_range(255, 1));
    end
    return req;
  endfunction

  // Stall the pipeline while a line's base read is in flight, with a line on
  // another base waiting at the input
  task automatic stall_during_base_read(int stall_cycles);
    comp_req_t line_req;
    comp_req_t waiting_req;
    comp_rsp_t line_rsp;
    int line_base;
    int waiting_base;

    line_base = $urandom_range(BASE_LINES - 1);
    waiting_base = (line_base + 1 + $urandom_range(BASE_LINES - 2)) % BASE_LINES;
    line_req = base_coded_req(line_base);
    waiting_req = base_coded_req(waiting_base);
    line_rsp = comp_model(line_req);
    if (!(line_rsp.code inside {BASE1, BASE2, BASE3})
        || (base_table[line_base] == base_table[waiting_base])) begin
      fail("stall case drew a line that does not depend on its base");
    end

    // Fill the three later stages, then send the line
    drivers_paused = 1'b1;
    repeat (3) begin
      @(negedge clk);
      comp_valid = 1'b1;
      comp_req = random_comp_req();
      comp_out_ready = 1'b1;
    end
    @(negedge clk);
    comp_req = line_req;

    // Hold the output while the line waits for its base, with the next line offered
    @(negedge clk);
    comp_req = waiting_req;
    comp_out_ready = 1'b0;
    repeat (stall_cycles) begin
      @(posedge clk);
      #0.1;
      if (comp_ready !== 1'b0 || comp_out_valid !== 1'b1) fail("stall case did not stall");
      if (u_comp.s1_req_r !== line_req) fail("stall case line not in the first stage");
    end
    @(negedge clk);
    comp_out_ready = 1'b1;
    @(negedge clk);
    comp_valid = 1'b0;
    drivers_paused = 1'b0;
    stalled_base_reads++;
  endtask

  // Test sequence
  initial begin
    errors = 0;
    cycle = 0;
    phase = "reset";
    comp_valid = 1'b0;
    comp_req = '0;
    comp_out_ready = 1'b0;
    dec_valid = 1'b0;
    dec_r = '0;
    comp_valid_pct = 0;
    comp_ready_pct = 100;
    dec_valid_pct = 0;
    comp_spaced = 1'b0;
    comp_full_rate = 1'b0;
    comp_sent = 0;
    comp_checked = 0;
    comp_exact_latency = 0;
    stalled_base_reads = 0;
    dec_bypassed = 0;
    dec_expanded = 0;
    enables = 0;
    comp_accepted = 1'b0;
    drivers_paused = 1'b0;
    comp_head_shown = 1'b0;
    comp_prev_stalled = 1'b0;
    coded_lines = 1'b1;
    comp_from_vectors = 1'b0;
    loop_all_offsets = 1'b0;
    loop_pct = 100;
    dec_from_loop = 1'b0;
    foreach (code_count[code]) code_count[code] = 0;
    foreach (loop_count[code, gran]) loop_count[code][gran] = 0;
    load_vectors();
    foreach (base_table[index]) base_table[index] = vector_bases[index];
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    $display("codec: %0d directed vectors, every granule offset through the decompressor",
             vector_req_q.size());
    phase = "vectors";
    comp_from_vectors = 1'b1;
    loop_all_offsets = 1'b1;
    comp_valid_pct = 90;
    comp_ready_pct = 80;
    while (vector_req_q.size() > 0) @(posedge clk);
    drain();
    comp_from_vectors = 1'b0;
    loop_all_offsets  = 1'b0;
    foreach (base_table[index]) base_table[index] = random_data();
    loop_pct = 60;

    $display("codec: latency of single lines");
    phase = "latency";
    comp_spaced = 1'b1;
    comp_full_rate = 1'b1;
    dec_valid_pct = 20;
    wait_lines(LATENCY_LINES);
    drain();

    $display("codec: random lines with random stalls");
    phase = "random";
    comp_full_rate = 1'b0;
    comp_valid_pct = 80;
    comp_ready_pct = 70;
    dec_valid_pct = 70;
    wait_lines(RANDOM_LINES);
    drain();

    $display("codec: full rate");
    phase = "full rate";
    comp_full_rate = 1'b1;
    comp_valid_pct = 100;
    dec_valid_pct = 100;
    wait_lines(FULL_RATE_LINES);
    drain();

    $display("codec: stalls while a base read is in flight");
    phase = "stalled base read";
    comp_full_rate = 1'b0;
    comp_valid_pct = 0;
    dec_valid_pct = 0;
    for (int stall_cycles = 1; stall_cycles <= 4; stall_cycles++) begin
      repeat (4) stall_during_base_read(stall_cycles);
    end
    drain();

    $display("codec: heavy stalls");
    phase = "stalls";
    comp_full_rate = 1'b0;
    comp_valid_pct = 90;
    comp_ready_pct = 20;
    dec_valid_pct = 50;
    wait_lines(STALL_LINES);

    $display("codec: reset in mid-traffic");
    phase = "reset";
    comp_ready_pct = 50;
    @(negedge clk) rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    if (comp_out_valid !== 1'b0 || dec_out_valid[1] !== 1'b0) fail("valid held through reset");
    drivers_paused = 1'b1;
    @(negedge clk) begin
      rst_n = 1'b1;
      comp_valid = 1'b1;
      comp_req = random_comp_req();
      comp_out_ready = 1'b1;
      dec_valid = 1'b1;
      dec_r = random_encoded_beat(REPEAT);
      dec_from_loop = 1'b0;
    end
    @(posedge clk);
    #0.1;
    if (!comp_accepted) fail("compressor refused a line in the first cycle after reset");
    drivers_paused = 1'b0;
    phase = "after reset";
    comp_valid_pct = 80;
    comp_ready_pct = 80;
    dec_valid_pct = 70;
    wait_lines(200);
    drain();

    // Resets of one edge, which change just after clock edges as a reset flop drives them
    $display("codec: resets of one edge in mid-traffic");
    phase = "reset of one edge";
    comp_valid_pct = 90;
    comp_ready_pct = 30;
    dec_valid_pct = 70;
    for (int trial = 0; trial < 8; trial++) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
    end
    phase = "after resets of one edge";
    comp_ready_pct = 80;
    wait_lines(200);
    drain();

    $display("codec: %0d lines compressed, %0d at latency %0d, %0d bypassed, %0d expanded",
             comp_checked, comp_exact_latency, COMP_LATENCY, dec_bypassed, dec_expanded);
    for (int code = 0; code <= RAW; code++) begin
      $display("codec: code %0d chosen for %0d lines", code, code_count[code]);
    end
    if (comp_exact_latency < LATENCY_LINES) fail("too few lines at the bare latency");
    if (stalled_base_reads != 16) fail("stall cases during a base read not all run");
    check_coverage();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
