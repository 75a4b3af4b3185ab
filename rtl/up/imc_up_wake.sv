// Park reason against a wake event

module imc_up_wake
  import imc_pkg::*;
(
  input logic [2:0] i_reason,
  input logic [2:0] i_mshr,
  input logic i_unlock_match,
  input wake_t i_wake,
  output logic o_hit,
  output logic o_fail
);

  logic [PAGE_W:0] unused_unlock;

  // Take the page match from the caller, which compares once per entry
  assign unused_unlock = {i_wake.unlock, i_wake.unlock_page};

  always_comb begin
    o_hit  = 1'b0;
    o_fail = 1'b0;
    unique case (i_reason)
      PARK_MSHR_FILL: begin
        o_hit  = i_wake.fill && (i_wake.fill_mshr == i_mshr);
        o_fail = o_hit && i_wake.fill_error;
      end
      PARK_MSHR_FREE: o_hit = i_wake.mshr_free;
      PARK_WAY_FREE: o_hit = i_wake.way_free;
      PARK_LOCK: o_hit = i_unlock_match;
      PARK_CHUNK: o_hit = i_wake.chunk_refill;
      default: o_hit = 1'b1;
    endcase
  end

endmodule
