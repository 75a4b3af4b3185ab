// Base-line cache

module imc_base_cache
  import imc_pkg::*;
#(
  parameter int unsigned BASE_ENTRIES = 64,
  parameter int unsigned PAGE_BITS = 24,
  parameter int unsigned PAGE_OPERATIONS = 2,
  localparam int unsigned IDX_W = $clog2(BASE_ENTRIES)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_load_start,
  input logic [BASE_IDX_W-1:0] i_load_idx,
  input data_t i_load_data,
  output logic o_load_busy,
  output logic o_load_done,
  output logic o_load_error,
  input logic i_retire_start,
  input logic [BASE_IDX_W-1:0] i_retire_idx,
  output logic o_retire_busy,
  output logic o_retire_done,
  output logic o_retire_error,
  input logic i_comp_read,
  input logic [BASE_IDX_W-1:0] i_comp_idx,
  output data_t o_comp_data,
  input logic i_decomp_read,
  input logic [BASE_IDX_W-1:0] i_decomp_idx,
  output data_t o_decomp_data,
  input logic i_ref_inc_valid,
  input logic [BASE_IDX_W-1:0] i_ref_inc_idx,
  input logic [1:0] i_ref_dec_valid,
  input logic [1:0][BASE_IDX_W-1:0] i_ref_dec_idx,
  output logic [BASE_ENTRIES-1:0] o_usable,
  output logic [BASE_ENTRIES-1:0] o_retiring,
  output logic o_any_loaded,
  input logic [3:0] i_epoch_gen
);

  // A base is held once by every page entry that names it and once by every
  // running page operation that has selected it.
  localparam int unsigned REF_MAX = (2 ** PAGE_BITS) + PAGE_OPERATIONS;
  localparam int unsigned REF_W = $clog2(REF_MAX + 1);
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned RELEASES = 2;
  localparam logic [EPOCH_W-1:0] GRACE_EPOCHS = EPOCH_W'(2);

  typedef logic [IDX_W-1:0] entry_t;

  // Entry state
  logic [BASE_ENTRIES-1:0] valid_r;
  logic [BASE_ENTRIES-1:0] retiring_r;
  logic [REF_W-1:0] ref_count_r[BASE_ENTRIES];
  logic [BASE_ENTRIES-1:0] ref_zero;

  // Reference changes, one cycle behind the ports
  logic take_valid_r;
  logic [BASE_IDX_W-1:0] take_idx_r;
  logic [RELEASES-1:0] release_valid_r;
  logic [RELEASES-1:0][BASE_IDX_W-1:0] release_idx_r;

  // Retirement in flight
  logic retire_busy_r;
  entry_t retire_entry_r;
  logic drained_r;
  logic [EPOCH_W-1:0] stamp_r;

  // Read ports
  logic comp_hit_r;
  logic decomp_hit_r;
  data_t comp_rdata;
  data_t decomp_rdata;

  logic load_start;
  entry_t load_entry;
  logic load_free;
  logic load_accept;
  logic retire_start;
  entry_t retire_entry;
  logic retire_valid;
  logic retire_allowed;
  logic retire_accept;
  logic retire_taken;
  logic retire_zero;
  logic [EPOCH_W-1:0] grace_age;
  logic retire_complete;
  entry_t comp_entry;
  entry_t decomp_entry;
  logic comp_hit;
  logic decomp_hit;

  function automatic logic in_range(input logic [BASE_IDX_W-1:0] index);
    return 32'(index) < BASE_ENTRIES;
  endfunction

  // Flag each bit whose lower bits are all set
  function automatic logic [REF_W-1:0] below_all_set(input logic [REF_W-1:0] value);
    logic [REF_W-1:0] flags;
    flags[0] = 1'b1;
    for (int bit_index = 1; bit_index < REF_W; bit_index++) begin
      flags[bit_index] = flags[bit_index-1] && value[bit_index-1];
    end
    return flags;
  endfunction

  // Hold off every command during reset
  assign load_start = i_load_start && i_rst_n;
  assign retire_start = i_retire_start && i_rst_n;

  // Check a load against the entry's state
  assign load_entry = entry_t'(i_load_idx);
  assign load_free = in_range(i_load_idx) && !valid_r[load_entry] && !retiring_r[load_entry];
  assign load_accept = load_start && load_free;

  assign o_load_busy = load_start;
  assign o_load_done = load_accept;
  assign o_load_error = load_start && !load_free;

  // Check a retirement against the entry and the engine
  assign retire_entry = entry_t'(i_retire_idx);
  assign retire_valid = in_range(i_retire_idx) && valid_r[retire_entry];
  assign retire_allowed = retire_valid && !retiring_r[retire_entry] && !retire_busy_r;
  assign retire_accept = retire_start && retire_allowed;

  assign o_retire_error = retire_start && !retire_allowed;

  // Update the valid and retiring flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      retiring_r <= '0;
    end else begin
      if (load_accept) begin
        valid_r[load_entry] <= 1'b1;
      end
      if (retire_accept) begin
        retiring_r[retire_entry] <= 1'b1;
      end
      if (retire_complete) begin
        valid_r[retire_entry_r] <= 1'b0;
        retiring_r[retire_entry_r] <= 1'b0;
      end
    end
  end

  assign o_usable = valid_r & ~retiring_r;
  assign o_retiring = retiring_r;
  assign o_any_loaded = |(valid_r | retiring_r);

  // Register the reference changes
  // The counts take them a cycle late, so no request logic reaches the count
  // adders. Only the drain check can see the lag, and it waits for a take in
  // flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
      release_valid_r <= '0;
    end else begin
      take_valid_r <= i_ref_inc_valid;
      release_valid_r <= i_ref_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    take_idx_r <= i_ref_inc_idx;
    release_idx_r <= i_ref_dec_idx;
  end

  // Count references, one take and two releases a cycle
  for (genvar entry = 0; entry < BASE_ENTRIES; entry++) begin : g_ref
    logic take_hit;
    logic [RELEASES-1:0] release_hit;
    logic signed [STEP_W-1:0] step;
    logic [REF_W-1:0] count;
    logic [REF_W-1:0] ones_below;
    logic [REF_W-1:0] zeros_below;
    logic [REF_W-1:0] zeros_below_above_zero;
    logic [REF_W-1:0] count_up;
    logic [REF_W-1:0] count_down;
    logic [REF_W-1:0] count_down_two;
    logic [REF_W-1:0] count_nxt;

    assign take_hit = take_valid_r && (take_idx_r == BASE_IDX_W'(entry));
    for (genvar port = 0; port < RELEASES; port++) begin : g_release
      assign release_hit[port] = release_valid_r[port]
          && (release_idx_r[port] == BASE_IDX_W'(entry));
    end
    assign step = STEP_W'(take_hit) - STEP_W'(release_hit[0]) - STEP_W'(release_hit[1]);

    // Build every step from the count alone, so only the final select waits on
    // the requests
    assign count = ref_count_r[entry];

    assign ones_below = below_all_set(count);
    assign zeros_below = below_all_set(~count);
    assign zeros_below_above_zero = below_all_set(~count | REF_W'(1)) & ~REF_W'(1);

    assign count_up = count ^ ones_below;
    assign count_down = count ^ zeros_below;
    assign count_down_two = count ^ zeros_below_above_zero;

    // Select the step
    always_comb begin
      unique case (step)
        STEP_W'(1): count_nxt = count_up;
        STEP_W'(-1): count_nxt = count_down;
        STEP_W'(-2): count_nxt = count_down_two;
        default: count_nxt = count;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ref_count_r[entry] <= '0;
      end else begin
        ref_count_r[entry] <= count_nxt;
      end
    end

    assign ref_zero[entry] = (count == '0);
  end

  // Wait for the count to drain, then for two closed read epochs
  // A release in flight only delays the drain by a cycle, but a take in flight
  // on a zero count would let the entry drain under a reference.
  assign retire_taken = take_valid_r && (take_idx_r == BASE_IDX_W'(retire_entry_r));
  assign retire_zero = ref_zero[retire_entry_r] && !retire_taken;
  assign grace_age = i_epoch_gen - stamp_r;
  assign retire_complete = i_rst_n && retire_busy_r && drained_r && (grace_age >= GRACE_EPOCHS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_busy_r <= 1'b0;
      retire_entry_r <= '0;
      drained_r <= 1'b0;
      stamp_r <= '0;
    end else if (retire_accept) begin
      retire_busy_r <= 1'b1;
      retire_entry_r <= retire_entry;
      drained_r <= 1'b0;
    end else if (retire_complete) begin
      retire_busy_r <= 1'b0;
      drained_r <= 1'b0;
    end else if (retire_busy_r && !drained_r && retire_zero) begin
      drained_r <= 1'b1;
      stamp_r   <= i_epoch_gen;
    end
  end

  assign o_retire_busy = retire_busy_r;
  assign o_retire_done = retire_complete;

  // Base lines, one copy for each reader, both written by BASE_LOAD
  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(BASE_ENTRIES)
  ) u_comp_lines (
    .i_clk(i_clk),
    .i_re(i_comp_read),
    .i_raddr(comp_entry),
    .o_rdata(comp_rdata),
    .i_we(load_accept),
    .i_waddr(load_entry),
    .i_wdata(i_load_data)
  );

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(BASE_ENTRIES)
  ) u_decomp_lines (
    .i_clk(i_clk),
    .i_re(i_decomp_read),
    .i_raddr(decomp_entry),
    .o_rdata(decomp_rdata),
    .i_we(load_accept),
    .i_waddr(load_entry),
    .i_wdata(i_load_data)
  );

  // Check each read against the entry's state when it is presented
  // An entry loaded in the cycle of the read is not valid yet, so the read
  // gives zero whatever the RAM does with a read of the row it writes.
  assign comp_entry = entry_t'(i_comp_idx);
  assign comp_hit = in_range(i_comp_idx) && valid_r[comp_entry];
  assign decomp_entry = entry_t'(i_decomp_idx);
  assign decomp_hit = in_range(i_decomp_idx) && valid_r[decomp_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_hit_r   <= 1'b0;
      decomp_hit_r <= 1'b0;
    end else begin
      if (i_comp_read) comp_hit_r <= comp_hit;
      if (i_decomp_read) decomp_hit_r <= decomp_hit;
    end
  end

  // Read ports, zero for an index out of range or an empty entry
  assign o_comp_data   = comp_hit_r ? comp_rdata : '0;
  assign o_decomp_data = decomp_hit_r ? decomp_rdata : '0;

  // verilog_format: off
`ifndef SYNTHESIS
  a_take_usable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_inc_valid |-> in_range(i_ref_inc_idx) && o_usable[entry_t'(i_ref_inc_idx)])
    else $error("reference taken on base %0d, which is not usable", i_ref_inc_idx);
  a_release_in_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_dec_valid[0] |-> in_range(i_ref_dec_idx[0]))
    else $error("reference released on base %0d, past the last entry", i_ref_dec_idx[0]);
  a_release_in_range_1: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_dec_valid[1] |-> in_range(i_ref_dec_idx[1]))
    else $error("reference released on base %0d, past the last entry", i_ref_dec_idx[1]);
  a_load_over_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_accept |-> !(retire_busy_r && (retire_entry_r == load_entry)))
    else $error("load over base %0d during its retirement", load_entry);
  a_load_no_refs: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_accept |-> ref_zero[load_entry])
    else $error("base %0d loaded while its count is not zero", load_entry);
  a_retiring_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retiring_r & ~valid_r) == '0)
    else $error("base retiring without being valid");
  a_one_retirement: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(retiring_r) && (retire_busy_r == (retiring_r != '0)))
    else $error("retiring flags and the retirement in flight disagree");
  a_retire_entry: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_busy_r |-> retiring_r[retire_entry_r])
    else $error("retirement in flight on an entry that is not retiring");
  a_retire_after_grace: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retire_done |-> retire_zero && (grace_age >= GRACE_EPOCHS))
    else $error("retirement completed before its count drained and its grace passed");
  a_drained_stays_zero: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_busy_r && drained_r |-> retire_zero)
    else $error("retiring base took a reference after its count drained");
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_epoch_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |=> EPOCH_W'(i_epoch_gen - $past(i_epoch_gen)) <= EPOCH_W'(1))
    else $error("read epoch advanced by more than one in a cycle");
  a_read_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_comp_read, i_decomp_read}))
    else $error("read enable unknown");

  // Per-entry checks
  for (genvar entry = 0; entry < BASE_ENTRIES; entry++) begin : g_ref_check
    logic take_hit;
    logic [RELEASES-1:0] release_hit;
    logic [REF_W-1:0] count;

    assign take_hit = g_ref[entry].take_hit;
    assign release_hit = g_ref[entry].release_hit;
    assign count = g_ref[entry].count;

    a_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_hit != '0)
      |-> (REF_W + 1)'(count) + (REF_W + 1)'(take_hit)
          >= (REF_W + 1)'(release_hit[0]) + (REF_W + 1)'(release_hit[1]))
      else $error("reference count of base %0d goes below zero", entry);
    a_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_hit |-> 32'(count) < REF_MAX)
      else $error("reference count of base %0d past the pages and operations", entry);
    a_no_load_over_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_accept && (load_entry == entry_t'(entry)) |-> !valid_r[entry] && !retiring_r[entry])
      else $error("base %0d rewritten while valid", entry);
  end
`endif
  // verilog_format: on

endmodule
