// Park and wake matching of a tracker table

module imc_up_park
  import imc_pkg::*;
#(
  parameter int unsigned N = 8,
  parameter int unsigned PAGE_BITS = 24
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

  // Wake events of this cycle and the last
  input wake_t i_wake,
  input wake_t i_wake_prev,

  // Parked entries woken now
  output logic [N-1:0] o_wake_hit,
  output logic [N-1:0] o_wake_fail,

  // Answer that is woken as it arrives, by the entry it would park
  output logic [N-1:0] o_park_hit,
  output logic o_park_fail
);

  logic [N-1:0] unlock_now;
  logic [N-1:0] unlock_prev_r;
  logic park_lock;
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

  // Check an answer against this cycle's and last cycle's events. Events that name no page
  // are matched once for the answer. A page unlock is matched per entry, from the entry's own
  // compare, so no select by the answer's tag comes before the wide fan-out to the entries.
  imc_up_wake u_park_now (
    .i_reason(i_mrsp_reason),
    .i_mshr(i_mrsp_mshr),
    .i_unlock_match(1'b0),
    .i_wake(i_wake),
    .o_hit(park_hit_now),
    .o_fail(park_fail_now)
  );

  imc_up_wake u_park_prev (
    .i_reason(i_mrsp_reason),
    .i_mshr(i_mrsp_mshr),
    .i_unlock_match(1'b0),
    .i_wake(i_wake_prev),
    .o_hit(park_hit_prev),
    .o_fail(park_fail_prev)
  );

  assign park_lock = (i_mrsp_reason == 3'(PARK_LOCK));

  always_comb begin
    for (int e = 0; e < N; e++) begin
      o_park_hit[e] = park_hit_now || park_hit_prev
                      || park_lock && (unlock_now[e] || unlock_prev_r[e]);
    end
  end

  // Take the earlier of two matching events, since it is the one that woke the entry. An
  // unlock never fails, so the page match plays no part here.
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
