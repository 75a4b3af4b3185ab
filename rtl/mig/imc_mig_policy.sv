// Adaptive policy queue

module imc_mig_policy
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned REGIONS = 8,
  parameter int unsigned DEPTH   = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,
  input region_span_t [REGIONS-1:0] i_table,
  input logic [15:0] i_cold_threshold,
  input logic [DEAD_W-1:0] i_dead_threshold,

  // Events from the metadata cache
  input logic i_hot_valid,
  input page_t i_hot_page,
  input logic i_evict_valid,
  input page_t i_evict_page,
  // State, chunks and dead count are the header fields the policy reads
  /* verilator lint_off UNUSEDSIGNAL */
  input header_t i_evict_header,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [15:0] i_evict_access,

  // Requests of regions that a commit changed. The window must outlast the lookup, so
  // that a request decided on the old table is in the queue before it closes.
  input logic i_discard_valid,
  input logic [MAX_REGIONS-1:0] i_discard_mask,

  // Oldest request, which may have been discarded
  output logic o_valid,
  output logic o_live,
  output policy_req_t o_req,
  input logic i_pop
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Evicted page facts that the decision needs
  typedef struct packed {
    logic packed_page;
    logic has_chunks;
    logic dead_over;
    logic cold;
  } evict_facts_t;

  evict_facts_t evict_facts;
  logic hot_valid;
  page_t hot_page;
  // The base of a region plays no part in the policy
  /* verilator lint_off UNUSEDSIGNAL */
  region_info_t hot_info;
  logic evict_valid;
  page_t evict_page;
  evict_facts_t evict_info_facts;
  region_info_t evict_info;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] want;
  policy_req_t [1:0] want_req;
  logic [1:0] push;
  logic [PTR_W-1:0] second_ptr;

  policy_req_t entry_r[DEPTH];
  logic [DEPTH-1:0] live_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic pop;

  assign evict_facts.packed_page = (i_evict_header.state == PAGE_PACKED);
  assign evict_facts.has_chunks = (i_evict_header.chunks != '0);
  assign evict_facts.dead_over = (i_evict_header.dead > i_dead_threshold);
  assign evict_facts.cold = (i_evict_access < i_cold_threshold);

  // Region of each event, through two registered stages
  imc_mig_region #(
    .REGIONS  (REGIONS),
    .PAYLOAD_W(1)
  ) u_hot_region (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_clear),
    .i_table(i_table),
    .i_valid(i_hot_valid),
    .i_page(i_hot_page),
    .i_payload(1'b0),
    .o_valid(hot_valid),
    .o_page(hot_page),
    // The hot lane carries no facts
    /* verilator lint_off PINCONNECTEMPTY */
    .o_payload(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_info(hot_info)
  );

  imc_mig_region #(
    .REGIONS  (REGIONS),
    .PAYLOAD_W($bits(evict_facts_t))
  ) u_evict_region (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_clear),
    .i_table(i_table),
    .i_valid(i_evict_valid),
    .i_page(i_evict_page),
    .i_payload(evict_facts),
    .o_valid(evict_valid),
    .o_page(evict_page),
    .o_payload(evict_info_facts),
    .o_info(evict_info)
  );

  // Hot: a packed page of an adaptive region goes back to UNPACKED
  always_comb begin
    want_req[0].page = hot_page;
    want_req[0].kind = OP_UNPACK;
    want_req[0].region = hot_info.index;
    want[0] = hot_valid && hot_info.hit && (hot_info.mode == MODE_ADAPTIVE);
  end

  // Eviction: pack cold or compressed pages, unpack packed pages of uncompressed
  // regions, repack pages with too many dead granules
  always_comb begin
    want_req[1].page   = evict_page;
    want_req[1].kind   = OP_NONE;
    want_req[1].region = evict_info.index;
    if (evict_info_facts.packed_page) begin
      if (evict_info.mode == MODE_UNCOMPRESSED) begin
        if (evict_info_facts.has_chunks) want_req[1].kind = OP_UNPACK;
      end else if (evict_info_facts.dead_over) begin
        want_req[1].kind = OP_REPACK;
      end
    end else if ((evict_info.mode == MODE_COMPRESSED)
                 || (evict_info.mode == MODE_ADAPTIVE && evict_info_facts.cold)) begin
      want_req[1].kind = OP_PACK;
    end
    want[1] = evict_valid && evict_info.hit && (want_req[1].kind != OP_NONE);
  end

  // Push what fits and drop the rest
  always_comb begin
    push = want;
    if (32'(count_r) >= DEPTH) push[0] = 1'b0;
    if (32'(count_r) + 32'(push[0]) >= DEPTH) push[1] = 1'b0;
  end

  assign second_ptr = push[0] ? tail_r + 1'b1 : tail_r;
  assign pop = i_pop && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else if (i_clear) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (i_discard_valid && i_discard_mask[entry_r[entry].region]) live_r[entry] <= 1'b0;
      end
      if (pop) begin
        live_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (push[0]) live_r[tail_r] <= 1'b1;
      if (push[1]) live_r[second_ptr] <= 1'b1;
      tail_r  <= tail_r + PTR_W'(push[0]) + PTR_W'(push[1]);
      count_r <= count_r + CNT_W'(push[0]) + CNT_W'(push[1]) - CNT_W'(pop);
    end
  end

  // Entries need no reset
  always_ff @(posedge i_clk) begin
    if (push[0]) entry_r[tail_r] <= want_req[0];
    if (push[1]) entry_r[second_ptr] <= want_req[1];
  end

  assign o_valid = (count_r != '0);
  assign o_live  = live_r[head_r];
  assign o_req   = entry_r[head_r];

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "policy queue depth must be a power of two");
  end

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(push[0]) + 32'(push[1]) <= DEPTH)
  else $error("push into a full policy queue");
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop from an empty policy queue");
`endif

endmodule
