// Base-line cache test at one size

module tb_base_body
  import imc_pkg::*;
#(
  parameter int unsigned BASE_ENTRIES  = 64,
  parameter int unsigned PAGE_BITS     = 24,
  parameter int unsigned RANDOM_CYCLES = 50000
) (
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned GRACE_EPOCHS = 2;
  localparam int unsigned INDEX_COUNT = 2 ** BASE_IDX_W;
  localparam longint COUNT_MAX = (longint'(1) << PAGE_BITS) + 2;

  typedef enum logic [1:0] {
    FREE,
    LIVE,
    DRAINING,
    GRACE
  } state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic load_start = 1'b0;
  logic [BASE_IDX_W-1:0] load_idx = '0;
  data_t load_data = '0;
  logic load_busy;
  logic load_done;
  logic load_error;
  logic retire_start = 1'b0;
  logic [BASE_IDX_W-1:0] retire_idx = '0;
  logic retire_busy;
  logic retire_done;
  logic retire_error;
  logic comp_read = 1'b0;
  logic [BASE_IDX_W-1:0] comp_idx = '0;
  data_t comp_data;
  logic decomp_read = 1'b0;
  logic [BASE_IDX_W-1:0] decomp_idx = '0;
  data_t decomp_data;
  logic inc_valid = 1'b0;
  logic [BASE_IDX_W-1:0] inc_idx = '0;
  logic [1:0] dec_valid = '0;
  logic [1:0][BASE_IDX_W-1:0] dec_idx = '0;
  logic [BASE_ENTRIES-1:0] usable;
  logic any_loaded;
  logic [3:0] epoch = '0;

  imc_base_cache #(
    .BASE_ENTRIES(BASE_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_load_start(load_start),
    .i_load_idx(load_idx),
    .i_load_data(load_data),
    .o_load_busy(load_busy),
    .o_load_done(load_done),
    .o_load_error(load_error),
    .i_retire_start(retire_start),
    .i_retire_idx(retire_idx),
    .o_retire_busy(retire_busy),
    .o_retire_done(retire_done),
    .o_retire_error(retire_error),
    .i_comp_read(comp_read),
    .i_comp_idx(comp_idx),
    .o_comp_data(comp_data),
    .i_decomp_read(decomp_read),
    .i_decomp_idx(decomp_idx),
    .o_decomp_data(decomp_data),
    .i_ref_inc_valid(inc_valid),
    .i_ref_inc_idx(inc_idx),
    .i_ref_dec_valid(dec_valid),
    .i_ref_dec_idx(dec_idx),
    .o_usable(usable),
    .o_any_loaded(any_loaded),
    .i_epoch_gen(epoch)
  );

  always #1 clk = !clk;

  // Reference model, stepped at every rising edge
  state_e model_state[BASE_ENTRIES];
  longint model_count[BASE_ENTRIES];
  data_t model_data[BASE_ENTRIES];
  logic [3:0] model_stamp[BASE_ENTRIES];
  logic [BASE_ENTRIES-1:0] model_retired;

  // Counts as the cache holds them, a cycle behind the requests
  longint model_lagged[BASE_ENTRIES];
  bit take_prev;
  int take_prev_idx;

  // Reads presented in the last cycle, answered in this one
  bit comp_pending;
  data_t comp_expected;
  bit decomp_pending;
  data_t decomp_expected;

  longint cycle = 0;
  int errors = 0;
  bit epoch_auto = 1'b0;
  realtime cycle_start = 0.0;

  // Events the run must have seen
  int seen_load_ok;
  int seen_load_refused_live;
  int seen_load_refused_draining;
  int seen_load_refused_grace;
  int seen_load_refused_range;
  int seen_reload;
  int seen_retire_ok;
  int seen_retire_refused_free;
  int seen_retire_refused_retiring;
  int seen_retire_refused_busy;
  int seen_retire_refused_range;
  int seen_retire_done;
  int seen_retire_done_wrapped;
  int seen_retire_with_refs;
  int seen_inc_dec_draining;
  int seen_double_dec;
  int seen_double_dec_same;
  int seen_read_retiring;
  int seen_read_in_load;
  int seen_read_after_load;
  int seen_read_other_in_load;
  int seen_reset_busy;

  assign o_errors = errors;

  // Report a mismatch, and stop a run that has gone wrong
  function automatic void fail(string message);
    $error("%0d entries, cycle %0d: %s", BASE_ENTRIES, cycle, message);
    errors++;
    if (errors >= ERROR_LIMIT) $fatal(1, "%0d entries: too many mismatches", BASE_ENTRIES);
  endfunction

  function automatic bit in_range(input int index);
    return index < BASE_ENTRIES;
  endfunction

  function automatic bit retirement_open();
    for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
      if (model_state[entry] inside {DRAINING, GRACE}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit grace_over(input int entry);
    return (model_state[entry] == GRACE) && (4'(epoch - model_stamp[entry]) >= GRACE_EPOCHS);
  endfunction

  function automatic data_t expected_read(input int index);
    if (!in_range(index)) return '0;
    if (model_state[index] == FREE) return '0;
    return model_data[index];
  endfunction

  function automatic void model_reset();
    for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
      model_state[entry]  = FREE;
      model_count[entry]  = 0;
      model_lagged[entry] = 0;
      model_stamp[entry]  = '0;
    end
    take_prev = 1'b0;
    comp_pending = 1'b0;
    decomp_pending = 1'b0;
  endfunction

  // Compare outputs and step the model
  always @(posedge clk) begin
    bit load_ok;
    bit retire_ok;
    bit done_expected;
    logic [BASE_ENTRIES-1:0] usable_expected;
    bit loaded_expected;
    int done_entry;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%0d entries: watchdog expired", BASE_ENTRIES);

    if (!rst_n) begin
      // Check that nothing is answered during reset
      if (load_done || load_error || retire_done || retire_error) begin
        fail("command answered during reset");
      end
      if (retirement_open()) seen_reset_busy++;
      model_reset();
    end else begin
      // Check every reference count inside the cache, which takes requests a cycle late
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        if (longint'(u_dut.ref_count_r[entry]) != model_lagged[entry]) begin
          fail($sformatf(
               "reference count of base %0d is %0d, expected %0d",
               entry,
               u_dut.ref_count_r[entry],
               model_lagged[entry]
               ));
        end
      end

      // Check the load
      load_ok = in_range(load_idx) && (model_state[load_idx] == FREE);
      if (load_done !== (load_start && load_ok)) begin
        fail($sformatf(
             "load done %b for base %0d, expected %b", load_done, load_idx, load_start && load_ok));
      end
      if (load_error !== (load_start && !load_ok)) begin
        fail($sformatf(
             "load error %b for base %0d, expected %b", load_error, load_idx, load_start && !load_ok
             ));
      end
      if (load_busy && !load_start) fail("load busy without a start");
      if (load_start) begin
        if (load_ok) seen_load_ok++;
        else if (!in_range(load_idx)) seen_load_refused_range++;
        else if (model_state[load_idx] == LIVE) seen_load_refused_live++;
        else if (model_state[load_idx] == DRAINING) seen_load_refused_draining++;
        else seen_load_refused_grace++;
        if (load_ok && model_retired[load_idx]) seen_reload++;
      end

      // Check the retirement start
      retire_ok = in_range(retire_idx) && (model_state[retire_idx] == LIVE) && !retirement_open();
      if (retire_error !== (retire_start && !retire_ok)) begin
        fail($sformatf(
             "retire error %b for base %0d, expected %b",
             retire_error,
             retire_idx,
             retire_start && !retire_ok
             ));
      end
      if (retire_busy !== retirement_open()) begin
        fail($sformatf("retire busy %b, expected %b", retire_busy, retirement_open()));
      end
      if (retire_start) begin
        if (retire_ok) seen_retire_ok++;
        else if (!in_range(retire_idx)) seen_retire_refused_range++;
        else if (model_state[retire_idx] == FREE) seen_retire_refused_free++;
        else if (model_state[retire_idx] != LIVE) seen_retire_refused_retiring++;
        else seen_retire_refused_busy++;
        if (retire_ok && (model_count[retire_idx] != 0)) seen_retire_with_refs++;
      end

      // Check the completion after the grace
      done_expected = 1'b0;
      done_entry = 0;
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        if (grace_over(entry)) begin
          done_expected = 1'b1;
          done_entry = entry;
        end
      end
      if (retire_done !== done_expected) begin
        fail($sformatf("retire done %b, expected %b", retire_done, done_expected));
      end

      // Check the usable flags and the read ports
      loaded_expected = 1'b0;
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        usable_expected[entry] = (model_state[entry] == LIVE);
        if (model_state[entry] != FREE) loaded_expected = 1'b1;
      end
      if (usable !== usable_expected) begin
        fail($sformatf("usable %h, expected %h", usable, usable_expected));
      end
      if (any_loaded !== loaded_expected) begin
        fail($sformatf("any loaded %b, expected %b", any_loaded, loaded_expected));
      end
      // Check the reads of the last cycle, and take the reads of this one
      if (comp_pending && (comp_data !== comp_expected)) begin
        fail("compressor read wrong");
      end
      if (decomp_pending && (decomp_data !== decomp_expected)) begin
        fail("decompressor read wrong");
      end
      comp_pending = comp_read;
      comp_expected = expected_read(comp_idx);
      decomp_pending = decomp_read;
      decomp_expected = expected_read(decomp_idx);
      if (decomp_read && in_range(
              decomp_idx
          ) && (model_state[decomp_idx] inside {DRAINING, GRACE})) begin
        seen_read_retiring++;
      end
      if (load_start && load_ok && ((comp_read && (comp_idx == load_idx))
          || (decomp_read && (decomp_idx == load_idx)))) begin
        seen_read_in_load++;
      end

      // Free the entry whose grace has passed
      if (done_expected) begin
        if (model_count[done_entry] != 0) fail("model retired a base with references");
        if (epoch < model_stamp[done_entry]) seen_retire_done_wrapped++;
        model_state[done_entry]   = FREE;
        model_retired[done_entry] = 1'b1;
        seen_retire_done++;
      end

      // Stamp a retiring entry in the first cycle its held count is zero with no take in flight
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        if ((model_state[entry] == DRAINING) && (model_lagged[entry] == 0)
            && !(take_prev && (take_prev_idx == entry))) begin
          model_state[entry] = GRACE;
          model_stamp[entry] = epoch;
        end
      end

      // Hold this cycle's counts for the cache's lag
      for (int entry = 0; entry < BASE_ENTRIES; entry++) model_lagged[entry] = model_count[entry];
      take_prev = inc_valid;
      take_prev_idx = inc_idx;

      // Apply the reference changes
      if (inc_valid) begin
        if (!in_range(inc_idx) || (model_state[inc_idx] != LIVE)) begin
          $fatal(1, "testbench took a reference on base %0d, which is not usable", inc_idx);
        end
        model_count[inc_idx]++;
      end
      for (int port = 0; port < 2; port++) begin
        if (dec_valid[port]) begin
          if (!in_range(dec_idx[port])) $fatal(1, "testbench released base %0d", dec_idx[port]);
          model_count[dec_idx[port]]--;
          if (model_state[dec_idx[port]] inside {DRAINING, GRACE} && inc_valid) begin
            seen_inc_dec_draining++;
          end
        end
      end
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        if (model_count[entry] < 0) $fatal(1, "testbench released base %0d below zero", entry);
      end
      if (dec_valid == 2'b11) begin
        seen_double_dec++;
        if (dec_idx[0] == dec_idx[1]) seen_double_dec_same++;
      end

      // Apply the commands
      if (load_start && load_ok) begin
        model_state[load_idx] = LIVE;
        model_data[load_idx]  = load_data;
      end
      if (retire_start && retire_ok) model_state[retire_idx] = DRAINING;
    end
  end

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DATA_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Move to the next falling edge and drop every pulse
  task automatic next_cycle();
    @(negedge clk);
    cycle_start = $realtime;
    load_start = 1'b0;
    retire_start = 1'b0;
    inc_valid = 1'b0;
    dec_valid = 2'b00;
    if (epoch_auto && ($urandom_range(9) == 0)) epoch = epoch + 4'd1;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) next_cycle();
  endtask

  // Close one read epoch
  task automatic advance_epoch();
    epoch = epoch + 4'd1;
    next_cycle();
  endtask

  // Sample the outputs of the current cycle before its rising edge. A second
  // sample in the same cycle waits a little longer, so new inputs have settled.
  task automatic settle();
    realtime target;
    target = cycle_start + 0.5;
    if (target < $realtime + 0.1) target = $realtime + 0.1;
    if (target > cycle_start + 0.9) $fatal(1, "testbench sampled too late in a cycle");
    while ($realtime < target) #0.1;
  endtask

  task automatic load(input int index, input data_t data, input bit expect_ok);
    load_start = 1'b1;
    load_idx   = BASE_IDX_W'(index);
    load_data  = data;
    settle();
    if ((load_done !== expect_ok) || (load_error !== !expect_ok)) begin
      fail($sformatf(
           "load of base %0d gave done %b error %b, expected %s",
           index,
           load_done,
           load_error,
           expect_ok ? "done" : "error"
           ));
    end
    next_cycle();
  endtask

  task automatic retire(input int index, input bit expect_ok);
    retire_start = 1'b1;
    retire_idx   = BASE_IDX_W'(index);
    settle();
    if (retire_error !== !expect_ok) begin
      fail($sformatf(
           "retire of base %0d gave error %b, expected %b", index, retire_error, !expect_ok));
    end
    next_cycle();
  endtask

  task automatic take(input int index);
    inc_valid = 1'b1;
    inc_idx   = BASE_IDX_W'(index);
  endtask

  task automatic release_ref(input int port, input int index);
    dec_valid[port] = 1'b1;
    dec_idx[port]   = BASE_IDX_W'(index);
  endtask

  // Present an index on both read ports and check the answer in the next cycle
  task automatic expect_read(input int index, input data_t expected);
    comp_read = 1'b1;
    decomp_read = 1'b1;
    comp_idx = BASE_IDX_W'(index);
    decomp_idx = BASE_IDX_W'(index);
    next_cycle();
    settle();
    if (comp_data !== expected) fail($sformatf("compressor port reads base %0d wrong", index));
    if (decomp_data !== expected) fail($sformatf("decompressor port reads base %0d wrong", index));
    comp_read   = 1'b0;
    decomp_read = 1'b0;
  endtask

  // Hold the epoch for a while and check that the retirement stays open
  task automatic expect_no_completion(input int cycles, input int index);
    repeat (cycles) begin
      settle();
      if (retire_done) fail($sformatf("base %0d retired early", index));
      if (!retire_busy) fail($sformatf("retirement of base %0d not busy", index));
      if (usable[index]) fail($sformatf("retiring base %0d still usable", index));
      next_cycle();
    end
  endtask

  // Advance the epoch until the retirement completes
  task automatic wait_completion(input int index, input int max_epochs);
    int epochs;
    epochs = 0;
    forever begin
      settle();
      if (retire_done) break;
      if (epochs == max_epochs) begin
        fail($sformatf("base %0d did not retire after %0d epochs", index, max_epochs));
        break;
      end
      next_cycle();
      epoch = epoch + 4'd1;
      epochs++;
    end
    if (epochs != max_epochs) begin
      fail($sformatf("base %0d retired after %0d epochs, expected %0d", index, epochs, max_epochs));
    end
    next_cycle();
    settle();
    if (usable[index] || retire_busy)
      fail($sformatf("base %0d still held after its retirement", index));
  endtask

  // Load, then every refusal of a load and of a retirement
  task automatic test_refusals();
    data_t first;
    data_t second;
    int entry;
    int other;

    $display("%0d entries: load and retire refusals", BASE_ENTRIES);
    entry  = 1;
    other  = BASE_ENTRIES - 1;
    first  = random_data();
    second = random_data();

    load(entry, first, 1'b1);
    expect_read(entry, first);
    load(entry, second, 1'b0);
    expect_read(entry, first);
    load(other, second, 1'b1);
    retire(2, 1'b0);
    if (BASE_ENTRIES < INDEX_COUNT) begin
      load(BASE_ENTRIES, first, 1'b0);
      load(INDEX_COUNT - 1, first, 1'b0);
      retire(BASE_ENTRIES, 1'b0);
      expect_read(BASE_ENTRIES, '0);
      next_cycle();
    end

    // Retire with no references, and try loads in each phase
    retire(entry, 1'b1);
    retire(entry, 1'b0);
    retire(other, 1'b0);
    load(entry, second, 1'b0);
    expect_read(entry, first);
    expect_no_completion(8, entry);
    load(entry, second, 1'b0);
    advance_epoch();
    expect_no_completion(6, entry);
    load(entry, second, 1'b0);
    wait_completion(entry, 1);
    expect_read(entry, '0);
    load(entry, second, 1'b1);
    expect_read(entry, second);
    next_cycle();
  endtask

  // A page operation selects the base just before the retirement
  task automatic test_review_case();
    data_t old_bytes;
    data_t new_bytes;
    int entry;

    $display("%0d entries: reference taken at selection, then retirement", BASE_ENTRIES);
    entry = 3;
    old_bytes = random_data();
    new_bytes = random_data();
    load(entry, old_bytes, 1'b1);

    // Take the reference in the selection cycle, retire in the next
    settle();
    if (!usable[entry]) fail("loaded base not usable");
    take(entry);
    next_cycle();
    retire(entry, 1'b1);

    // Many epochs pass while the page operation is outstanding
    repeat (6) begin
      expect_no_completion(3, entry);
      advance_epoch();
      load(entry, new_bytes, 1'b0);
    end
    expect_read(entry, old_bytes);

    // The finished page does not use the base and releases it
    release_ref(0, entry);
    next_cycle();
    expect_no_completion(4, entry);
    advance_epoch();
    wait_completion(entry, 1);
    load(entry, new_bytes, 1'b1);
    expect_read(entry, new_bytes);
    next_cycle();

    // Take and retire in one cycle
    settle();
    if (!usable[entry]) fail("reloaded base not usable");
    take(entry);
    retire(entry, 1'b1);
    expect_no_completion(5, entry);
    release_ref(1, entry);
    next_cycle();
    next_cycle();
    wait_completion(entry, 2);
  endtask

  // References drain with takes and releases in the same cycles
  task automatic test_draining();
    int first;
    int second;

    $display("%0d entries: draining with takes and releases together", BASE_ENTRIES);
    first  = 4;
    second = 5;
    load(first, random_data(), 1'b1);
    load(second, random_data(), 1'b1);
    repeat (3) begin
      take(first);
      next_cycle();
    end

    // Retire, take and release the same base in one cycle
    take(first);
    release_ref(0, first);
    retire(first, 1'b1);

    // Two releases of the retiring base, a take of another
    take(second);
    release_ref(0, first);
    release_ref(1, first);
    next_cycle();
    expect_no_completion(3, first);

    // Take and release the other base together, then two releases of different bases
    take(second);
    release_ref(0, second);
    next_cycle();
    take(second);
    next_cycle();
    release_ref(0, first);
    release_ref(1, second);
    next_cycle();
    expect_no_completion(2, first);
    wait_completion(first, 2);

    // Two releases of one base while it takes another reference
    take(second);
    next_cycle();
    take(second);
    release_ref(0, second);
    release_ref(1, second);
    next_cycle();
    settle();
    if (!usable[second]) fail("base with references not usable");
    release_ref(1, second);
    retire(second, 1'b1);
    next_cycle();
    wait_completion(second, 2);
  endtask

  // Reset during a retirement and a load, then a load in the first cycle after it
  task automatic test_reset();
    int entry;

    $display("%0d entries: reset in mid-operation", BASE_ENTRIES);
    entry = 6;
    load(entry, random_data(), 1'b1);
    load(entry + 1, random_data(), 1'b1);
    take(entry);
    next_cycle();
    retire(entry, 1'b1);
    expect_no_completion(2, entry);

    // Hold commands on through the reset
    rst_n = 1'b0;
    load_start = 1'b1;
    load_idx = BASE_IDX_W'(entry + 2);
    load_data = random_data();
    retire_start = 1'b1;
    retire_idx = BASE_IDX_W'(entry + 1);
    repeat (3) begin
      settle();
      if (load_done || load_error || retire_done || retire_error) begin
        fail("command answered during reset");
      end
      @(negedge clk);
      cycle_start = $realtime;
    end
    rst_n = 1'b1;
    load_start = 1'b0;
    retire_start = 1'b0;

    // Check the cleared state, and take a load in the first cycle
    settle();
    if (any_loaded || (usable != '0) || retire_busy) fail("state left after reset");
    if ((comp_data !== '0) || (decomp_data !== '0)) fail("read after reset not zero");
    load(entry, random_data(), 1'b1);
    retire(entry, 1'b1);
    wait_completion(entry, 2);
  endtask

  // Resets of one clock edge during a retirement with a reference held. The reset and the epoch
  // generation change just after clock edges, as the flops that drive them do, and the generation
  // starts again at zero.
  task automatic test_short_reset();
    $display("%0d entries: resets of one edge", BASE_ENTRIES);
    for (int trial = 0; trial < 4; trial++) begin
      int entry;
      entry = 2 * trial;
      load(entry, random_data(), 1'b1);
      take(entry);
      next_cycle();
      retire(entry, 1'b1);
      repeat (2 + trial) advance_epoch();
      @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      epoch <= '0;
      next_cycle();
      settle();
      if (any_loaded || (usable != '0) || retire_busy) fail("state left after a reset of one edge");
      load(entry, random_data(), 1'b1);
      retire(entry, 1'b1);
      wait_completion(entry, 2);
    end
  endtask

  // Place a count in the cache and in the model, between clock edges with no request in flight
  task automatic place_count(input int entry, input longint value);
    u_dut.ref_count_r[entry] = value;
    model_count[entry] = value;
    model_lagged[entry] = value;
  endtask

  task automatic expect_count(input int entry, input longint value);
    settle();
    if (longint'(u_dut.ref_count_r[entry]) != value) begin
      fail($sformatf(
           "count of base %0d ends at %0h, expected %0h", entry, u_dut.ref_count_r[entry], value));
    end
  endtask

  // Carry and borrow into every bit of a count, and reach the largest count
  task automatic test_wide_counts();
    int entry;
    int count_bits;
    longint start;

    $display("%0d entries: carries and borrows across the count", BASE_ENTRIES);
    entry = 7;
    count_bits = $bits(u_dut.ref_count_r[entry]);
    if (count_bits != $clog2(COUNT_MAX + 1)) begin
      fail($sformatf("count of %0d bits, expected %0d", count_bits, $clog2(COUNT_MAX + 1)));
    end
    load(entry, random_data(), 1'b1);
    for (int bit_index = 1; bit_index < count_bits; bit_index++) begin
      start = (longint'(1) << bit_index) - 1;
      place_count(entry, start);
      take(entry);
      next_cycle();
      release_ref(0, entry);
      next_cycle();
      take(entry);
      next_cycle();
      release_ref(0, entry);
      release_ref(1, entry);
      next_cycle();
      take(entry);
      next_cycle();
      take(entry);
      next_cycle();
      take(entry);
      next_cycle();
      release_ref(1, entry);
      release_ref(0, entry);
      next_cycle();
      next_cycle();
      expect_count(entry, start);
    end

    // Every page and both page operations hold the base
    place_count(entry, COUNT_MAX - 1);
    take(entry);
    next_cycle();
    next_cycle();
    expect_count(entry, COUNT_MAX);
    release_ref(0, entry);
    release_ref(1, entry);
    next_cycle();
    next_cycle();
    expect_count(entry, COUNT_MAX - 2);
    place_count(entry, 0);
    next_cycle();
    retire(entry, 1'b1);
    wait_completion(entry, 2);
  endtask

  // A reader presents an index in the cycle BASE_LOAD writes that entry
  task automatic test_read_in_load_cycle();
    data_t first;
    data_t second;
    data_t other_bytes;
    data_t expected;
    int entry;
    int other;

    $display("%0d entries: reads in the cycle of a load", BASE_ENTRIES);
    entry = 8;
    other = 9;
    first = random_data();
    second = random_data();
    other_bytes = random_data();
    load(other, other_bytes, 1'b1);

    // Read the entry on both ports while it is loaded, then in the next cycle
    settle();
    expected = expected_read(entry);
    comp_read = 1'b1;
    decomp_read = 1'b1;
    comp_idx = BASE_IDX_W'(entry);
    decomp_idx = BASE_IDX_W'(entry);
    load(entry, first, 1'b1);
    settle();
    if ((comp_data !== expected) || (decomp_data !== expected)) begin
      fail($sformatf("read of base %0d in its load cycle wrong", entry));
    end
    next_cycle();
    settle();
    if ((comp_data !== first) || (decomp_data !== first)) begin
      fail($sformatf("read of base %0d after its load wrong", entry));
    end
    seen_read_after_load++;

    // Reload after a retirement, one port in the load cycle and one just after
    comp_read   = 1'b0;
    decomp_read = 1'b0;
    retire(entry, 1'b1);
    wait_completion(entry, 2);
    settle();
    expected = expected_read(entry);
    comp_read = 1'b1;
    comp_idx = BASE_IDX_W'(entry);
    decomp_read = 1'b1;
    decomp_idx = BASE_IDX_W'(other);
    load(entry, second, 1'b1);
    settle();
    if (comp_data !== expected)
      fail($sformatf("read of base %0d in its reload cycle wrong", entry));
    if (decomp_data !== other_bytes) fail("read of another base during a load wrong");
    seen_read_other_in_load++;
    comp_read  = 1'b0;
    decomp_idx = BASE_IDX_W'(entry);
    next_cycle();
    settle();
    if (decomp_data !== second) fail($sformatf("read of base %0d after its reload wrong", entry));
    seen_read_after_load++;
    decomp_read = 1'b0;
    next_cycle();
  endtask

  // Random commands, references, reads and epochs against the model
  task automatic test_random();
    int hot[$];
    int pick;
    longint left[BASE_ENTRIES];
    int draining;

    $display("%0d entries: %0d random cycles", BASE_ENTRIES, RANDOM_CYCLES);
    hot = {0, 1, 2, 3, BASE_ENTRIES / 2, BASE_ENTRIES - 1};
    epoch_auto = 1'b1;
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      // Reset now and then
      if ($urandom_range(2999) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(
            4, 1
        )) begin
          load_start = $urandom_range(1);
          load_idx = BASE_IDX_W'($urandom());
          retire_start = $urandom_range(1);
          retire_idx = BASE_IDX_W'($urandom());
          @(negedge clk);
          cycle_start = $realtime;
        end
        rst_n = 1'b1;
        load_start = 1'b0;
        retire_start = 1'b0;
      end

      // Loads and retirements, mostly on a few entries
      if ($urandom_range(5) == 0) begin
        load_start = 1'b1;
        load_idx = BASE_IDX_W'(($urandom_range(9) < 7) ? hot[$urandom_range(hot.size()-1)] :
                               $urandom_range(INDEX_COUNT - 1));
        load_data = random_data();
      end
      if ($urandom_range(11) == 0) begin
        retire_start = 1'b1;
        retire_idx = BASE_IDX_W'(($urandom_range(9) < 8) ? hot[$urandom_range(hot.size()-1)] :
                                 $urandom_range(INDEX_COUNT - 1));
      end

      // Take a reference on a usable entry
      if ($urandom_range(2) == 0) begin
        pick = ($urandom_range(3) == 0) ? $urandom_range(BASE_ENTRIES - 1) :
            hot[$urandom_range(hot.size()-1)];
        if (model_state[pick] == LIVE) take(pick);
      end

      // Release references held, favouring the retiring entry
      draining = -1;
      for (int entry = 0; entry < BASE_ENTRIES; entry++) begin
        left[entry] = model_count[entry];
        if (model_state[entry] == DRAINING) draining = entry;
      end
      for (int port = 0; port < 2; port++) begin
        if ($urandom_range(2) == 0) begin
          pick = ((draining >= 0) && ($urandom_range(1) == 0)) ? draining :
              hot[$urandom_range(hot.size()-1)];
          if (left[pick] > 0) begin
            release_ref(port, pick);
            left[pick]--;
          end
        end
      end

      // Read both ports anywhere in the index space, mostly every cycle
      comp_read = ($urandom_range(3) != 0);
      decomp_read = ($urandom_range(3) != 0);
      comp_idx = BASE_IDX_W'($urandom());
      decomp_idx = ($urandom_range(1) == 0) ? BASE_IDX_W'(hot[$urandom_range(hot.size()-1)]) :
          BASE_IDX_W'($urandom());
      if ((load_start == 1'b1) && ($urandom_range(3) == 0)) begin
        comp_read = 1'b1;
        comp_idx  = load_idx;
      end
      next_cycle();
    end
    epoch_auto  = 1'b0;
    comp_read   = 1'b0;
    decomp_read = 1'b0;
  endtask

  task automatic check_seen(input string name, input int count);
    $display("%0d entries: %-28s %0d", BASE_ENTRIES, name, count);
    if (count == 0) fail($sformatf("never seen: %s", name));
  endtask

  initial begin
    o_done = 1'b0;
    model_retired = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    next_cycle();

    test_refusals();
    test_review_case();
    test_draining();
    test_reset();
    test_short_reset();
    test_wide_counts();
    test_read_in_load_cycle();
    test_random();

    // Report the events seen
    check_seen("loads", seen_load_ok);
    check_seen("loads refused, valid", seen_load_refused_live);
    check_seen("loads refused, draining", seen_load_refused_draining);
    check_seen("loads refused, grace", seen_load_refused_grace);
    if (BASE_ENTRIES < INDEX_COUNT) check_seen("loads refused, range", seen_load_refused_range);
    check_seen("reloads after retirement", seen_reload);
    check_seen("retirements", seen_retire_ok);
    check_seen("retirements with references", seen_retire_with_refs);
    check_seen("retires refused, free", seen_retire_refused_free);
    check_seen("retires refused, retiring", seen_retire_refused_retiring);
    check_seen("retires refused, busy", seen_retire_refused_busy);
    if (BASE_ENTRIES < INDEX_COUNT) check_seen("retires refused, range", seen_retire_refused_range);
    check_seen("retirements completed", seen_retire_done);
    check_seen("completions across the wrap", seen_retire_done_wrapped);
    check_seen("take with a draining release", seen_inc_dec_draining);
    check_seen("two releases in a cycle", seen_double_dec);
    check_seen("two releases of one base", seen_double_dec_same);
    check_seen("reads of a retiring base", seen_read_retiring);
    check_seen("reads in the cycle of their load", seen_read_in_load);
    check_seen("reads just after their load", seen_read_after_load);
    check_seen("reads of another base in a load", seen_read_other_in_load);
    check_seen("resets during a retirement", seen_reset_busy);
    $display("%0d entries: %0d mismatches", BASE_ENTRIES, errors);
    o_done = 1'b1;
  end

endmodule
