// Write buffer and merge pipeline

module imc_up_wbuf
  import imc_pkg::*;
#(
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned PAGE_BITS = 24,
  localparam int unsigned LINE_ADDR_W = PAGE_BITS + LINE_W,
  localparam int unsigned RIDX_W = $clog2(READ_TRACKERS),
  localparam int unsigned WIDX_W = $clog2(WRITE_TRACKERS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // New write data
  input logic i_wr_en,
  input logic [WIDX_W-1:0] i_wr_tag,
  input logic [DATA_W-1:0] i_wdata,
  input logic [STRB_W-1:0] i_wstrb,

  // Old lines of partial writes
  input logic [1:0] i_rmw_valid,
  input logic [1:0][WTAG_W-1:0] i_rmw_wtag,
  input data_t [1:0] i_rmw_data,
  input logic [1:0] i_rmw_error,

  // Requests
  input logic i_comp_any,
  input logic [WIDX_W-1:0] i_comp_wtag,
  input logic [LINE_ADDR_W-1:0] i_comp_line_addr,
  output logic o_comp_grant,
  input logic i_fwd_any,
  input logic [RIDX_W-1:0] i_fwd_rtag,
  input logic [WIDX_W-1:0] i_fwd_wtag,
  output logic o_fwd_grant,
  input logic [WRITE_TRACKERS-1:0] i_old_zero,
  input logic [WRITE_TRACKERS-1:0] i_old_bank,

  // Compressor
  output logic o_comp_valid,
  output comp_req_t o_comp,
  input logic i_comp_ready,
  output page_t o_probe_page,
  input logic i_probe_base_valid,
  input logic [BASE_IDX_W-1:0] i_probe_base_idx,

  // Forwarded line into the read data buffer
  input logic i_bank_busy,
  output logic o_fwd_valid,
  output logic [RIDX_W-1:0] o_fwd_rtag,
  output logic [WIDX_W-1:0] o_fwd_wtag,
  output logic [DATA_W-1:0] o_fwd_data
);

  localparam int unsigned ROW_W = DATA_W + STRB_W;

  logic s1_valid_r;
  logic s1_fwd_r;
  logic [WIDX_W-1:0] s1_wtag_r;
  logic [RIDX_W-1:0] s1_rtag_r;
  logic [LINE_ADDR_W-1:0] s1_line_addr_r;
  logic s1_old_zero_r;
  logic s1_old_bank_r;
  logic s1_advance;
  logic s2_valid_r;
  logic base_held_r;
  logic held_base_valid_r;
  logic [BASE_IDX_W-1:0] held_base_idx_r;
  logic comp_base_valid;
  logic [BASE_IDX_W-1:0] comp_base_idx;
  logic [WIDX_W-1:0] s2_wtag_r;
  logic [LINE_ADDR_W-1:0] s2_line_addr_r;
  logic [DATA_W-1:0] s2_data_r;
  logic spare_valid_r;
  logic [WIDX_W-1:0] spare_wtag_r;
  logic [LINE_ADDR_W-1:0] spare_line_addr_r;
  logic [DATA_W-1:0] spare_data_r;
  logic s2_load;
  logic s2_refill;
  logic issue;
  logic ram_read;
  logic [WIDX_W-1:0] issue_wtag;
  logic [ROW_W-1:0] new_row;
  logic [DATA_W-1:0] old0_row;
  logic [DATA_W-1:0] old1_row;
  logic [DATA_W-1:0] new_data;
  logic [STRB_W-1:0] new_strb;
  logic [DATA_W-1:0] old_data;
  logic [DATA_W-1:0] merged;

  // Store new data with its strobes
  imc_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_new_ram (
    .i_clk(i_clk),
    .i_re(ram_read),
    .i_raddr(issue_wtag),
    .o_rdata(new_row),
    .i_we(i_wr_en),
    .i_waddr(i_wr_tag),
    .i_wdata({i_wstrb, i_wdata})
  );

  // Store old lines, one RAM per return port since both can arrive together
  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_old0_ram (
    .i_clk(i_clk),
    .i_re(ram_read),
    .i_raddr(issue_wtag),
    .o_rdata(old0_row),
    .i_we(i_rmw_valid[0] && !i_rmw_error[0]),
    .i_waddr(i_rmw_wtag[0][WIDX_W-1:0]),
    .i_wdata(i_rmw_data[0])
  );

  imc_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(WRITE_TRACKERS)
  ) u_old1_ram (
    .i_clk(i_clk),
    .i_re(ram_read),
    .i_raddr(issue_wtag),
    .o_rdata(old1_row),
    .i_we(i_rmw_valid[1] && !i_rmw_error[1]),
    .i_waddr(i_rmw_wtag[1][WIDX_W-1:0]),
    .i_wdata(i_rmw_data[1])
  );

  // Issue forwards first; the RAM output holds while the merge stage waits. A forward waits
  // for a free bank port, which the decompressor's late output tells, so nothing issues
  // behind a forward and the grants follow flops alone.
  assign s1_advance = s1_valid_r && (s1_fwd_r ? !i_bank_busy : !spare_valid_r);
  assign issue = (!s1_valid_r || (!s1_fwd_r && !spare_valid_r)) && (i_fwd_any || i_comp_any);
  // Keep the reset on the RAM read enable alone, where it is off the grant paths
  assign ram_read = i_rst_n && issue;
  assign o_fwd_grant = issue && i_fwd_any;
  assign o_comp_grant = issue && !i_fwd_any;
  assign issue_wtag = i_fwd_any ? i_fwd_wtag : i_comp_wtag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (issue) begin
      s1_valid_r <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_fwd_r <= i_fwd_any;
      s1_wtag_r <= issue_wtag;
      s1_rtag_r <= i_fwd_rtag;
      s1_line_addr_r <= i_comp_line_addr;
      s1_old_zero_r <= i_old_zero[issue_wtag];
      s1_old_bank_r <= i_old_bank[issue_wtag];
    end
  end

  // Merge strobed bytes over the old line
  assign new_data = new_row[DATA_W-1:0];
  assign new_strb = new_row[ROW_W-1:DATA_W];
  assign old_data = s1_old_zero_r ? '0 : (s1_old_bank_r ? old1_row : old0_row);

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = new_strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
  end

  // Hold a stalled compressor request aside, so forwards can pass it. A second request waits
  // in a spare slot, so a merged line moves on while the slots have room, and the grants do
  // not wait for the compressor's ready, which comes late from the cache.
  assign s2_load   = s1_advance && !s1_fwd_r;
  assign s2_refill = !s2_valid_r || i_comp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (s2_refill) begin
      s2_valid_r <= spare_valid_r || s2_load;
      spare_valid_r <= 1'b0;
    end else if (s2_load) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_refill && spare_valid_r) begin
      s2_wtag_r <= spare_wtag_r;
      s2_line_addr_r <= spare_line_addr_r;
      s2_data_r <= spare_data_r;
    end else if (s2_refill && s2_load) begin
      s2_wtag_r <= s1_wtag_r;
      s2_line_addr_r <= s1_line_addr_r;
      s2_data_r <= merged;
    end
    if (!s2_refill && s2_load) begin
      spare_wtag_r <= s1_wtag_r;
      spare_line_addr_r <= s1_line_addr_r;
      spare_data_r <= merged;
    end
  end

  // Send the compressor request with the page's base from the header probe
  assign o_probe_page = page_t'(s2_line_addr_r[LINE_ADDR_W-1:LINE_W]);
  assign o_comp_valid = i_rst_n && s2_valid_r;

  // Hold the base a stalled request was shown with. A page operation can change the
  // header meanwhile, and the cache replays a write whose base went stale.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_held_r <= 1'b0;
    end else if (s2_refill) begin
      base_held_r <= 1'b0;
    end else if (o_comp_valid && !i_comp_ready) begin
      base_held_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_comp_valid && !i_comp_ready && !base_held_r) begin
      held_base_valid_r <= i_probe_base_valid;
      held_base_idx_r   <= i_probe_base_idx;
    end
  end

  assign comp_base_valid = base_held_r ? held_base_valid_r : i_probe_base_valid;
  assign comp_base_idx   = base_held_r ? held_base_idx_r : i_probe_base_idx;

  always_comb begin
    o_comp = '0;
    o_comp.src = SRC_FG;
    o_comp.tag = tag_t'(s2_wtag_r);
    o_comp.page = o_probe_page;
    o_comp.line = s2_line_addr_r[LINE_W-1:0];
    o_comp.data = s2_data_r;
    o_comp.base_valid = comp_base_valid;
    o_comp.base_idx = comp_base_idx;
  end

  // Pass the forwarded line on
  assign o_fwd_valid = i_rst_n && s1_valid_r && s1_fwd_r && !i_bank_busy;
  assign o_fwd_rtag  = s1_rtag_r;
  assign o_fwd_wtag  = s1_wtag_r;
  assign o_fwd_data  = merged;

`ifndef SYNTHESIS
  a_comp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_comp_valid && !i_comp_ready |=> o_comp_valid && $stable(
      o_comp.data
  ) && $stable(
      o_comp.tag
  ) && $stable(
      o_comp.base_valid
  ) && $stable(
      o_comp.base_idx
  ))
  else $error("compressor request changed while stalled");
  a_spare_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> s2_valid_r)
  else $error("spare compressor request held with the request slot empty");
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_comp_grant && o_fwd_grant))
  else $error("two grants for one buffer read");
`endif

endmodule
