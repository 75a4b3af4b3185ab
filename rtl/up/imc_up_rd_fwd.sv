// Forward pick of the read tracker

module imc_up_rd_fwd #(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS),
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Reads waiting to forward, each with its source write
  input logic [READ_TRACKERS-1:0] i_waiting,
  input logic [WIDX_W-1:0] i_wtag[READ_TRACKERS],
  input logic [WRITE_TRACKERS-1:0] i_w_merged,
  input logic [WRITE_TRACKERS-1:0] i_w_fail,

  // Forward request to the write buffer
  output logic o_fwd_any,
  output logic [RIDX_W-1:0] o_fwd_rtag,
  output logic [WIDX_W-1:0] o_fwd_wtag,
  input logic i_fwd_grant,

  // Read that the request takes this cycle
  output logic [READ_TRACKERS-1:0] o_taken
);

  logic [READ_TRACKERS-1:0] ready_r;
  logic [READ_TRACKERS-1:0] ready_nxt;
  logic [READ_TRACKERS-1:0] req;
  logic [READ_TRACKERS-1:0] grant;
  logic any;
  logic [RIDX_W-1:0] idx;
  logic load;
  logic pick_valid_r;
  logic [RIDX_W-1:0] pick_rtag_r;
  logic [WIDX_W-1:0] pick_wtag_r;
  logic cand_load;
  logic cand_valid_r;
  logic [READ_TRACKERS-1:0] cand_grant_r;
  logic [RIDX_W-1:0] cand_idx_r;
  logic cand_live;
  logic [WIDX_W-1:0] cand_wtag;

  // Register which sources are merged, to keep the source lookup off the pick path. An entry
  // counts only from its second cycle of waiting, when its source tag is settled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= '0;
    else ready_r <= ready_nxt;
  end

  // Arbitrate forwards whose source line is merged, leaving out the held candidate. A read
  // leaves the wait only when it is taken or its source fails, and both clear its ready flag,
  // so the request is taken from flops alone, ahead of the state decode.
  always_comb begin
    for (int r = 0; r < READ_TRACKERS; r++) begin
      ready_nxt[r] = i_waiting[r] && i_w_merged[i_wtag[r]] && !i_w_fail[i_wtag[r]] && !o_taken[r];
      req[r] = ready_r[r] && !cand_grant_r[r];
    end
  end

  imc_up_arb #(
    .N(READ_TRACKERS)
  ) u_fwd_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(req),
    .i_advance(cand_load),
    .o_any(any),
    .o_idx(idx),
    .o_grant(grant)
  );

  // Register the arbiter's winner as a candidate, and check next cycle that it still forwards.
  // Its ready flag alone says so, since the flag is cleared whenever a read leaves the wait.
  always_comb begin
    cand_live = 1'b0;
    cand_wtag = '0;
    for (int r = 0; r < READ_TRACKERS; r++) begin
      if (cand_grant_r[r]) begin
        cand_live = cand_live | ready_r[r];
        cand_wtag = cand_wtag | i_wtag[r];
      end
    end
    cand_live = cand_live && cand_valid_r;
  end

  // Hold the picked forward, so the write buffer read starts from flops. The candidate slot
  // reloads whenever it frees, with an empty grant when nothing requests, so the arbiter's
  // own result does not gate the wide register.
  assign load = cand_live && (!pick_valid_r || i_fwd_grant);
  assign cand_load = !cand_valid_r || load || !cand_live;
  assign o_taken = load ? cand_grant_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (cand_load) begin
      cand_valid_r <= any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      cand_grant_r <= grant;
      cand_idx_r   <= idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (load) begin
      pick_valid_r <= 1'b1;
    end else if (i_fwd_grant) begin
      pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      pick_rtag_r <= cand_idx_r;
      pick_wtag_r <= cand_wtag;
    end
  end

  assign o_fwd_any  = pick_valid_r;
  assign o_fwd_rtag = pick_rtag_r;
  assign o_fwd_wtag = pick_wtag_r;

`ifndef SYNTHESIS
  a_taken_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_taken & ~i_waiting) == '0)
  else $error("forward taken for a read that does not wait");
  a_ready_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready_r & ~i_waiting) == '0)
  else $error("forward request for a read that does not wait");
`endif

endmodule
