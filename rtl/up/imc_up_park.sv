// Park and wake matching of a tracker table

module imc_up_park
  import imc_pkg::*;
#(
  parameter int unsigned N = 8,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Entries
  input logic [PAGE_BITS-1:0] i_page[N],
  input logic [2:0] i_reason[N],
  input logic [2:0] i_mshr[N],

  // Metadata answer that parks an entry
  input logic [2:0] i_mrsp_reason,
  input logic [2:0] i_mrsp_mshr,
  input logic [IDX_W-1:0] i_mrsp_tag,

  // Wake events of this cycle and the last
  input wake_t i_wake,
  input wake_t i_wake_prev,

  // Parked entries woken now
  output logic [N-1:0] o_wake_hit,
  output logic [N-1:0] o_wake_fail,

  // Answer that is woken as it arrives
  output logic o_park_hit,
  output logic o_park_fail
);

  logic [N-1:0] unlock_now;
  logic [N-1:0] unlock_prev_r;
  logic [PAGE_BITS-1:0] mrsp_page;
  logic mrsp_unlock_now;
  logic park_hit_now;
  logic park_fail_now;
  logic park_hit_prev;
  logic park_fail_prev;

  // Match the unlocked page against every entry, and keep last cycle's match
  always_comb begin
    for (int e = 0; e < N; e++) begin
      unlock_now[e] = i_wake.unlock && (i_wake.unlock_page == PAGE_W'(i_page[e]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unlock_prev_r <= '0;
    else unlock_prev_r <= unlock_now;
  end

  // Check an answer against this cycle's and last cycle's events. The answer's page is
  // selected from flops and compared on its own, because the unlocked page comes late and
  // a select among the entries' matches would follow it.
  assign mrsp_page = i_page[i_mrsp_tag];
  assign mrsp_unlock_now = i_wake.unlock && (i_wake.unlock_page == PAGE_W'(mrsp_page));

  imc_up_wake u_park_now (
    .i_reason(i_mrsp_reason),
    .i_mshr(i_mrsp_mshr),
    .i_unlock_match(mrsp_unlock_now),
    .i_wake(i_wake),
    .o_hit(park_hit_now),
    .o_fail(park_fail_now)
  );

  imc_up_wake u_park_prev (
    .i_reason(i_mrsp_reason),
    .i_mshr(i_mrsp_mshr),
    .i_unlock_match(unlock_prev_r[i_mrsp_tag]),
    .i_wake(i_wake_prev),
    .o_hit(park_hit_prev),
    .o_fail(park_fail_prev)
  );

  assign o_park_hit  = park_hit_now || park_hit_prev;

  // Take the earlier of two matching events, since it is the one that woke the entry
  assign o_park_fail = park_hit_prev ? park_fail_prev : park_fail_now;

  // Match parked entries against this cycle's events
  for (genvar e = 0; e < N; e++) begin : g_wake
    imc_up_wake u_wake (
      .i_reason(i_reason[e]),
      .i_mshr(i_mshr[e]),
      .i_unlock_match(unlock_now[e]),
      .i_wake(i_wake),
      .o_hit(o_wake_hit[e]),
      .o_fail(o_wake_fail[e])
    );
  end

endmodule
