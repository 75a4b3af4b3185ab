// Round-robin one-hot grant with its payload

module imc_mee_up_grant #(
  parameter int unsigned WIDTH  = 8,
  parameter int unsigned DATA_W = 1
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [WIDTH-1:0] i_req,
  input logic [DATA_W-1:0] i_data[WIDTH],

  // One more request at a position known from registers, whose last condition comes late
  input logic i_late_valid,
  input logic [WIDTH-1:0] i_late_onehot,
  input logic [WIDTH-1:0] i_late_below,
  input logic i_late_ok,

  input logic i_take,
  output logic o_valid,
  output logic [WIDTH-1:0] o_grant,
  output logic [DATA_W-1:0] o_data
);

  // Requests are searched in groups, and the payload of each group's first request is
  // selected while the first group is still being found
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int unsigned PAD = GROUPS * GROUP;

  // Tiers in priority order: at or above the pointer, then all
  localparam int unsigned TIERS = 2;

  logic [WIDTH-1:0] last_grant_r;
  logic [WIDTH-1:0] held_grant_r;
  logic [WIDTH-1:0] upper;
  logic [WIDTH-1:0] held_req;
  logic held_any;
  logic [DATA_W-1:0] held_data;
  logic [TIERS-1:0][PAD-1:0] tier_req;
  logic [TIERS-1:0][PAD-1:0] tier_first;
  logic [TIERS*GROUPS-1:0] group_any;
  logic [TIERS*GROUPS-1:0] group_first;
  logic [DATA_W-1:0] group_data[TIERS*GROUPS];
  logic [DATA_W-1:0] data_pad[PAD];
  logic [WIDTH-1:0] early_grant;
  logic [DATA_W-1:0] early_data;
  logic late_upper;
  logic [WIDTH-1:0] late_ahead;
  logic late_win;
  logic late_sel;
  logic [DATA_W-1:0] late_data;

  // Lowest set bit as a one-hot vector, by a prefix OR of doubling spans
  function automatic logic [GROUP-1:0] lowest_group(logic [GROUP-1:0] bits);
    logic [GROUP-1:0] below;
    below = bits << 1;
    for (int span = 1; span < GROUP; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [TIERS*GROUPS-1:0] lowest_tier(logic [TIERS*GROUPS-1:0] bits);
    logic [TIERS*GROUPS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < TIERS * GROUPS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // Point above the last grant. Past the last position the set is empty, which picks the
  // lowest request as a pointer at zero would.
  imc_mee_up_below #(
    .WIDTH(WIDTH)
  ) u_upper (
    .i_bits (last_grant_r),
    .o_below(upper)
  );

  for (genvar i = 0; i < PAD; i++) begin : g_data_pad
    if (i < WIDTH) begin : g_used
      assign data_pad[i] = i_data[i];
    end else begin : g_spare
      assign data_pad[i] = '0;
    end
  end

  // Take a stalled choice first while it still requests; its payload comes from registers
  assign held_req = i_req & held_grant_r;
  assign held_any = |held_req;

  always_comb begin
    held_data = '0;
    for (int i = 0; i < WIDTH; i++) begin
      held_data = held_data | (i_data[i] & {DATA_W{held_grant_r[i]}});
    end
  end

  // Find the first request of each group in each tier, with its payload
  assign tier_req[0] = PAD'(i_req & upper);
  assign tier_req[1] = PAD'(i_req);

  for (genvar t = 0; t < TIERS; t++) begin : g_tier
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign tier_first[t][g*GROUP+:GROUP] = lowest_group(tier_req[t][g*GROUP+:GROUP]);
      assign group_any[t*GROUPS+g] = |tier_req[t][g*GROUP+:GROUP];

      logic [DATA_W-1:0] data_sum;

      always_comb begin
        data_sum = '0;
        for (int k = 0; k < GROUP; k++) begin
          data_sum = data_sum | (data_pad[g*GROUP+k] & {DATA_W{tier_first[t][g*GROUP+k]}});
        end
      end

      assign group_data[t*GROUPS+g] = data_sum;
    end
  end

  // Find the first group over both tiers and combine
  assign group_first = lowest_tier(group_any);

  always_comb begin
    logic [PAD-1:0] grant_pad;
    grant_pad  = '0;
    early_data = '0;
    for (int t = 0; t < TIERS; t++) begin
      for (int g = 0; g < GROUPS; g++) begin
        grant_pad = grant_pad
                    | (tier_first[t] & (PAD'({GROUP{group_first[t*GROUPS+g]}}) << (g * GROUP)));
        early_data = early_data | (group_data[t*GROUPS+g] & {DATA_W{group_first[t*GROUPS+g]}});
      end
    end
    early_grant = held_any ? held_req : grant_pad[WIDTH-1:0];
    if (held_any) early_data = held_data;
  end

  // Find the requests ahead of the late position in round-robin order
  assign late_upper = |(last_grant_r & i_late_below);
  assign late_ahead = late_upper ? (upper & i_late_below) : (upper | i_late_below);

  // Let the late request win only when no held or earlier request stands in its way, and
  // apply its late condition last
  assign late_win   = i_late_valid && !held_any && !(|(i_req & late_ahead));
  assign late_sel   = late_win && i_late_ok;

  always_comb begin
    late_data = '0;
    for (int i = 0; i < WIDTH; i++) begin
      late_data = late_data | (i_data[i] & {DATA_W{i_late_onehot[i]}});
    end
  end

  assign o_valid = (|i_req) || (i_late_valid && i_late_ok);
  assign o_grant = late_sel ? i_late_onehot : early_grant;
  assign o_data  = late_sel ? late_data : early_data;

  // Keep offering a stalled choice while it still requests, so the channel holds steady
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
      held_grant_r <= '0;
    end else begin
      held_grant_r <= (o_valid && !i_take) ? o_grant : '0;
      if (o_valid && i_take) last_grant_r <= o_grant;
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("grant taken with no request");
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant))
  else $error("grant not one-hot");
  a_grant_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_grant & (i_req | (i_late_onehot & {WIDTH{i_late_valid && i_late_ok}}))) != '0)
  else $error("granted position does not request");
  a_late_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_late_valid |-> (i_req & i_late_onehot) == '0 && (held_grant_r & i_late_onehot) == '0)
  else $error("late request also offered as an early one");
`endif

endmodule
