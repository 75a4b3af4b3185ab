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

  // Codes and sizes as the specification lists them
  localparam logic [3:0] ZERO = 4'd0;
  localparam logic [3:0] REPEAT = 4'd1;
  localparam logic [3:0] FIRST_DELTA = 4'd2;
  localparam logic [3:0] LAST_DELTA = 4'd7;
  localparam logic [3:0] BASE1 = 4'd8;
  localparam logic [3:0] BASE3 = 4'd10;
  localparam logic [3:0] RAW = 4'd11;
  localparam logic [3:0] POISON = 4'd15;
  localparam int SPEC_BYTES[12] = '{0, 8, 17, 25, 41, 22, 38, 38, 16, 32, 48, 64};
  localparam int SPEC_GRANULES[12] = '{0, 1, 2, 2, 3, 2, 3, 3, 1, 2, 3, 4};
  localparam int DELTA_BASE_BYTES[2:7] = '{8, 8, 8, 4, 4, 2};
  localparam int DELTA_BYTES[2:7] = '{1, 2, 4, 1, 2, 1};
  localparam int BASE_CAPACITY[8:10] = '{8, 24, 40};

  typedef byte unsigned line_bytes_t[LINE_BYTES];

  logic clk;
  logic rst_n;

  // Compressor ports
  logic comp_valid;
  comp_req_t comp_req;
  logic comp_ready;
  logic [BASE_IDX_W-1:0] comp_base_idx;
  data_t comp_base_data;
  logic comp_out_valid;
  comp_rsp_t comp_out;
  logic comp_out_ready;

  // Decompressor ports
  logic dec_valid;
  dn_r_t dec_r;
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

  // Compressor scoreboard
  comp_rsp_t comp_expected_q[$];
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
  int dec_due_q[$];

  imc_comp u_comp (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_valid(comp_valid),
    .i_req(comp_req),
    .o_ready(comp_ready),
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
    .o_base_idx(dec_base_idx),
    .i_base_data(dec_base_data),
    .o_valid(dec_out_valid),
    .o_id(dec_out_id),
    .o_data(dec_out_data),
    .o_error(dec_out_error),
    .o_ctx(dec_out_ctx)
  );

  // Base-line store read by both units
  assign comp_base_data = base_table[comp_base_idx];
  assign dec_base_data  = base_table[dec_base_idx];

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

  function automatic comp_req_t random_comp_req();
    comp_req_t req;
    req.src = 1'($urandom);
    req.tag = TAG_W'($urandom);
    req.page = PAGE_W'($urandom);
    req.line = LINE_W'($urandom);
    req.data = random_line();
    req.base_valid = 1'($urandom);
    req.base_idx = BASE_IDX_W'($urandom);
    return req;
  endfunction

  // Reference compressor: ZERO for an all-zero line, else RAW
  function automatic comp_rsp_t comp_model(comp_req_t req);
    comp_rsp_t rsp;
    rsp.src = req.src;
    rsp.tag = req.tag;
    rsp.page = req.page;
    rsp.line = req.line;
    rsp.base_valid = req.base_valid;
    rsp.base_idx = req.base_idx;
    if (req.data == '0) begin
      rsp.code = ZERO;
      rsp.data = '0;
    end else begin
      rsp.code = RAW;
      rsp.data = req.data;
    end
    return rsp;
  endfunction

  // Read a little-endian value of some bytes
  function automatic longint unsigned read_le(line_bytes_t line, int at, int count);
    longint unsigned value = 0;
    for (int index = count - 1; index >= 0; index--) value = (value << 8) | 64'(line[at+index]);
    return value;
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
      comp_req = random_comp_req();
    end
    if (!drivers_paused) comp_out_ready = comp_full_rate || chance(comp_ready_pct);
  end

  // Drive the decompressor
  always @(negedge clk) begin
    if (!drivers_paused) begin
      dec_valid = chance(dec_valid_pct);
      dec_r = random_beat();
    end
  end

  // Check the compressor
  always @(posedge clk) begin
    comp_accepted = 1'b0;
    if (!rst_n) begin
      if (comp_ready !== 1'b0) fail("compressor ready during reset");
      comp_expected_q.delete();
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
        void'(comp_accept_enables_q.pop_front());
        void'(comp_accept_cycle_q.pop_front());
        comp_head_shown = 1'b0;
        comp_checked++;
        if (comp_out !== expected) begin
          fail($sformatf(
               "compressor gave code %0d, expected %0d for line %h",
               comp_out.code,
               expected.code,
               expected.data
               ));
        end
      end

      // Full rate takes a line every cycle
      if (comp_full_rate && comp_valid && !comp_ready) fail("compressor stalled at full rate");

      // Take a new line
      if (comp_valid && comp_ready) begin
        comp_expected_q.push_back(comp_model(comp_req));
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
                 "decompressor code %0d gran %0d expanded to %h, expected %h",
                 ctx.code,
                 ctx.gran,
                 dec_out_data[1],
                 data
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
        dec_expected_id_q.push_back(dec_r.id);
        dec_expected_ctx_q.push_back(dec_r.ctx);
        dec_expected_data_q.push_back(data);
        dec_expected_error_q.push_back(error);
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
    while (comp_expected_q.size() > 0 || dec_due_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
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
    dec_bypassed = 0;
    dec_expanded = 0;
    enables = 0;
    comp_accepted = 1'b0;
    drivers_paused = 1'b0;
    comp_head_shown = 1'b0;
    comp_prev_stalled = 1'b0;
    foreach (base_table[index]) base_table[index] = random_data();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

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

    $display("codec: %0d lines compressed, %0d at latency %0d, %0d bypassed, %0d expanded",
             comp_checked, comp_exact_latency, COMP_LATENCY, dec_bypassed, dec_expanded);
    if (comp_exact_latency < LATENCY_LINES) fail("too few lines at the bare latency");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
