// Region walker

module imc_mig_walker
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned REGIONS   = 8,
  parameter int unsigned PAGE_BITS = 24
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [31:0] i_page_count,

  // Commands
  input logic i_commit_start,
  input logic i_walk_start,
  input page_t i_walk_first,
  input logic [31:0] i_walk_count,
  output logic o_busy,
  output logic o_commit_done,
  output logic o_commit_error,
  output logic o_walk_done,
  output logic o_walk_error,

  // Region table before and after the commit
  input region_t [REGIONS-1:0] i_previous,
  input region_t [REGIONS-1:0] i_active,

  // Policy requests of changed regions are dropped for a few cycles after a commit
  output logic o_discard_valid,
  output logic [MAX_REGIONS-1:0] o_discard_mask,

  // Page visits
  output logic  o_valid,
  output page_t o_page,
  input  logic  i_accept,
  input  logic  i_pending,
  input  logic  i_refused
);

  localparam int unsigned RANGES = 2 * REGIONS;
  localparam int unsigned RANGE_W = $clog2(RANGES + 1);
  localparam int unsigned LAST_W = 33;
  localparam int unsigned DISCARD_CYCLES = 3;
  localparam int unsigned REGION_W = (REGIONS > 1) ? $clog2(REGIONS) : 1;

  typedef enum logic [2:0] {
    W_IDLE,
    W_NEXT,
    W_LOAD,
    W_CLIP,
    W_COUNT,
    W_VISIT,
    W_WAIT
  } walk_state_e;

  walk_state_e state_r;
  logic commit_r;
  logic [REGIONS-1:0] changed_r;
  region_t [REGIONS-1:0] old_r;
  logic [RANGE_W-1:0] range_r;
  page_t first_r;
  logic [31:0] count_r;
  logic [LAST_W-1:0] last_r;
  logic [LAST_W-1:0] limit_r;
  page_t final_r;
  page_t page_r;
  logic [1:0] discard_r;
  logic refused_r;
  logic refused;
  logic [REGIONS-1:0] changed;
  logic walk_accept;
  logic [REGION_W-1:0] range_region;
  logic range_new;
  // Only the range of a region entry is walked
  /* verilator lint_off UNUSEDSIGNAL */
  region_t range_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Regions whose range, mode or base the commit changes
  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      changed[region] = (i_previous[region] != i_active[region]);
    end
  end

  // Visits whose lock was refused, up to the end of the walk
  assign refused = refused_r || i_refused;

  // A WALK that starts with a commit is refused, the commit goes ahead
  assign walk_accept = i_walk_start && !o_busy && !i_commit_start;

  // Range under consideration: the old range of a region, then its new one
  assign range_region = REGION_W'(range_r >> 1);
  assign range_new = range_r[0];
  assign range_entry = range_new ? i_active[range_region] : old_r[range_region];

  // Pages at or above PAGE_COUNT or past the flat space are left out. Each step of a
  // range load takes one add or compare, to keep the walker off the critical paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= (i_page_count > 32'(2 ** PAGE_BITS)) ? LAST_W'(2 ** PAGE_BITS)
                                                       : LAST_W'(i_page_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
      commit_r <= 1'b0;
      changed_r <= '0;
      range_r <= '0;
      first_r <= '0;
      count_r <= '0;
      last_r <= '0;
      final_r <= '0;
      page_r <= '0;
      discard_r <= '0;
      refused_r <= 1'b0;
      o_commit_done <= 1'b0;
      o_commit_error <= 1'b0;
      o_walk_done <= 1'b0;
      o_walk_error <= 1'b0;
    end else begin
      o_commit_done <= 1'b0;
      o_commit_error <= 1'b0;
      o_walk_done <= 1'b0;
      o_walk_error <= i_walk_start && !walk_accept;
      if (discard_r != '0) discard_r <= discard_r - 1'b1;
      refused_r <= refused && (state_r != W_IDLE);

      unique case (state_r)
        W_IDLE: begin
          if (i_commit_start) begin
            state_r   <= W_NEXT;
            commit_r  <= 1'b1;
            changed_r <= changed;
            range_r   <= '0;
            discard_r <= 2'(DISCARD_CYCLES);
          end else if (walk_accept) begin
            state_r  <= W_LOAD;
            commit_r <= 1'b0;
            first_r  <= i_walk_first;
            count_r  <= i_walk_count;
          end
        end
        W_NEXT: begin
          if (range_r == RANGE_W'(RANGES)) begin
            state_r <= W_WAIT;
          end else begin
            range_r <= range_r + 1'b1;
            if (changed_r[range_region]) begin
              state_r <= W_LOAD;
              first_r <= range_entry.first;
              count_r <= 32'(range_entry.count);
            end
          end
        end
        W_LOAD: begin
          last_r  <= LAST_W'(first_r) + LAST_W'(count_r);
          state_r <= W_CLIP;
        end
        W_CLIP: begin
          if (last_r > limit_r) last_r <= limit_r;
          state_r <= W_COUNT;
        end
        W_COUNT: begin
          final_r <= PAGE_W'(last_r - 1'b1);
          page_r  <= first_r;
          if (LAST_W'(first_r) >= last_r) state_r <= commit_r ? W_NEXT : W_WAIT;
          else state_r <= W_VISIT;
        end
        W_VISIT: begin
          if (i_accept) begin
            page_r <= page_r + 1'b1;
            if (page_r == final_r) state_r <= commit_r ? W_NEXT : W_WAIT;
          end
        end
        W_WAIT: begin
          if (!i_pending) begin
            state_r <= W_IDLE;
            o_commit_done <= commit_r && !refused;
            o_walk_done <= !commit_r && !refused;
            o_commit_error <= commit_r && refused;
            if (!commit_r && refused) o_walk_error <= 1'b1;
          end
        end
        default: state_r <= W_IDLE;
      endcase

      // A commit while a walk runs is refused
      if (i_commit_start && state_r != W_IDLE) o_commit_error <= 1'b1;
    end
  end

  // Old ranges need no reset
  always_ff @(posedge i_clk) begin
    if (state_r == W_IDLE && i_commit_start) old_r <= i_previous;
  end

  assign o_busy = (state_r != W_IDLE);
  assign o_valid = (state_r == W_VISIT);
  assign o_page = page_r;
  assign o_discard_valid = (discard_r != '0);
  assign o_discard_mask = MAX_REGIONS'(changed_r);

`ifndef SYNTHESIS
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_visit_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_accept |=> o_valid && $stable(
      o_page
  ))
  else $error("walker visit changed while stalled");
  a_visit_in_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> 33'(o_page) < 33'(i_page_count))
  else $error("walker visits a page past PAGE_COUNT");
`endif

endmodule
