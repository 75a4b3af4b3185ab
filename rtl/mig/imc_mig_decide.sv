// Page operation decision

module imc_mig_decide
  import imc_pkg::*;
  import imc_mig_pkg::*;
(
  // Request and the page's header under the lock
  input logic [2:0] i_kind,
  input logic i_full,
  input logic i_cmd,
  // The bump and dead count play no part in the decision
  /* verilator lint_off UNUSEDSIGNAL */
  input header_t i_header,
  /* verilator lint_on UNUSEDSIGNAL */

  // Region of the page and state of the base lines
  // The region index serves the policy queue only
  /* verilator lint_off UNUSEDSIGNAL */
  input region_info_t i_region,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [BASE_SLOTS-1:0] i_base_usable,
  input logic [BASE_SLOTS-1:0] i_base_retiring,

  // Operation to run, and whether it compresses against the region's base
  output logic [2:0] o_op,
  output logic o_run,
  output logic o_select_base
);

  logic packed_page;
  logic full_page;
  logic has_chunks;
  logic base_retiring;
  logic usable_base;
  logic target_base;
  logic base_differs;
  logic unpack_target;

  // Page state and the region's target
  assign packed_page = (i_header.state == PAGE_PACKED);
  assign has_chunks = (i_header.chunks != '0);
  assign full_page = (i_header.chunks == COUNT_W'(PAGE_CHUNKS));
  assign base_retiring = i_header.base_valid && i_base_retiring[i_header.base_idx];
  assign usable_base = i_region.hit && i_region.base_enable && i_base_usable[i_region.base_idx];
  assign target_base = usable_base && has_chunks;
  assign base_differs = (i_header.base_valid != target_base)
                        || (target_base && (i_header.base_idx != i_region.base_idx));

  assign unpack_target = i_region.hit && ((i_region.mode == MODE_ADAPTIVE)
                         || ((i_region.mode == MODE_UNCOMPRESSED) && has_chunks));

  always_comb begin
    o_op  = i_kind;
    o_run = 1'b0;
    unique case (i_kind)
      OP_UNPACK: begin
        // A write's unpack is needed only while the page still holds eight chunks
        o_run = packed_page && ((i_full && full_page) || i_cmd || unpack_target);
      end
      OP_PACK: begin
        o_run = !packed_page && (i_cmd || (i_region.hit && (i_region.mode != MODE_UNCOMPRESSED)));
      end
      OP_REPACK: begin
        o_run = packed_page && (i_cmd || base_retiring || (i_region.hit
            && (i_region.mode != MODE_UNCOMPRESSED) && has_chunks));
      end
      default: begin
        if (i_region.hit && (i_region.mode == MODE_COMPRESSED)) begin
          o_op  = packed_page ? OP_REPACK : OP_PACK;
          o_run = !packed_page || base_differs || base_retiring;
        end else if (i_region.hit && (i_region.mode == MODE_UNCOMPRESSED) && has_chunks) begin
          o_op  = OP_UNPACK;
          o_run = packed_page;
        end else begin
          o_op  = OP_REPACK;
          o_run = packed_page && base_retiring;
        end
      end
    endcase
  end

  // A pack or repack takes the region's base when it is usable
  assign o_select_base = o_run && usable_base && ((o_op == OP_PACK) || (o_op == OP_REPACK));

endmodule
