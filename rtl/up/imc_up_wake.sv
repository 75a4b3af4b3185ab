// Park reason against a wake event

module imc_up_wake
  import imc_pkg::*;
#(
  parameter int unsigned PAGE_BITS = 24
) (
  input logic [2:0] i_reason,
  input logic [2:0] i_mshr,
  input logic [PAGE_BITS-1:0] i_page,
  input wake_t i_wake,
  output logic o_hit,
  output logic o_fail
);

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
      PARK_LOCK: o_hit = i_wake.unlock && (i_wake.unlock_page == PAGE_W'(i_page));
      PARK_CHUNK: o_hit = i_wake.chunk_refill;
      default: o_hit = 1'b1;
    endcase
  end

endmodule
