// Onehunga-IMC top level

module imc_top
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  parameter int unsigned READ_TRACKERS = 96,
  parameter int unsigned WRITE_TRACKERS = 48,
  parameter int unsigned BASE_ENTRIES = 64,
  parameter int unsigned REGIONS = 8,
  parameter int unsigned PAGE_BITS = 24,
  parameter int unsigned DN_QUIET_CYCLES = 512
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Upstream AXI4 slave
  input  logic [ID_W-1:0] i_up_awid,
  input  logic [ADDR_W-1:0] i_up_awaddr,
  input  logic [7:0] i_up_awlen,
  input  logic [2:0] i_up_awsize,
  input  logic [1:0] i_up_awburst,
  input  logic i_up_awlock,
  input  logic [3:0] i_up_awcache,
  input  logic [2:0] i_up_awprot,
  input  logic [3:0] i_up_awqos,
  input  logic i_up_awvalid,
  output logic o_up_awready,
  input  logic [DATA_W-1:0] i_up_wdata,
  input  logic [STRB_W-1:0] i_up_wstrb,
  input  logic i_up_wlast,
  input  logic i_up_wvalid,
  output logic o_up_wready,
  output logic [ID_W-1:0] o_up_bid,
  output logic [1:0] o_up_bresp,
  output logic o_up_bvalid,
  input  logic i_up_bready,
  input  logic [ID_W-1:0] i_up_arid,
  input  logic [ADDR_W-1:0] i_up_araddr,
  input  logic [7:0] i_up_arlen,
  input  logic [2:0] i_up_arsize,
  input  logic [1:0] i_up_arburst,
  input  logic i_up_arlock,
  input  logic [3:0] i_up_arcache,
  input  logic [2:0] i_up_arprot,
  input  logic [3:0] i_up_arqos,
  input  logic i_up_arvalid,
  output logic o_up_arready,
  output logic [ID_W-1:0] o_up_rid,
  output logic [DATA_W-1:0] o_up_rdata,
  output logic [1:0] o_up_rresp,
  output logic o_up_rlast,
  output logic o_up_rvalid,
  input  logic i_up_rready,

  // Downstream AXI4 master
  output logic [ID_W-1:0] o_dn_awid,
  output logic [ADDR_W-1:0] o_dn_awaddr,
  output logic [7:0] o_dn_awlen,
  output logic [2:0] o_dn_awsize,
  output logic [1:0] o_dn_awburst,
  output logic o_dn_awlock,
  output logic [3:0] o_dn_awcache,
  output logic [2:0] o_dn_awprot,
  output logic [3:0] o_dn_awqos,
  output logic o_dn_awvalid,
  input  logic i_dn_awready,
  output logic [DATA_W-1:0] o_dn_wdata,
  output logic [STRB_W-1:0] o_dn_wstrb,
  output logic o_dn_wlast,
  output logic o_dn_wvalid,
  input  logic i_dn_wready,
  input  logic [ID_W-1:0] i_dn_bid,
  input  logic [1:0] i_dn_bresp,
  input  logic i_dn_bvalid,
  output logic o_dn_bready,
  output logic [ID_W-1:0] o_dn_arid,
  output logic [ADDR_W-1:0] o_dn_araddr,
  output logic [7:0] o_dn_arlen,
  output logic [2:0] o_dn_arsize,
  output logic [1:0] o_dn_arburst,
  output logic o_dn_arlock,
  output logic [3:0] o_dn_arcache,
  output logic [2:0] o_dn_arprot,
  output logic [3:0] o_dn_arqos,
  output logic o_dn_arvalid,
  input  logic i_dn_arready,
  input  logic [ID_W-1:0] i_dn_rid,
  input  logic [DATA_W-1:0] i_dn_rdata,
  input  logic [1:0] i_dn_rresp,
  input  logic i_dn_rlast,
  input  logic i_dn_rvalid,
  output logic o_dn_rready,

  // APB4 registers
  input  logic i_apb_psel,
  input  logic i_apb_penable,
  input  logic i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
  input  logic [2:0] i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic o_apb_pready,
  output logic o_apb_pslverr,

  output logic o_irq
);

  // Configuration and commands
  cfg_t cfg;
  cmd_args_t cmd_args;
  region_t [REGIONS-1:0] active_regions;
  logic [CMD_COUNT-1:0] cmd_start;
  logic [CMD_COUNT-1:0] cmd_busy;
  logic [CMD_COUNT-1:0] cmd_done;
  logic [CMD_COUNT-1:0] cmd_error;
  logic [DN_ERR_REPORTS-1:0] dn_dropped;

  // Error reports of each unit, one element per report, gathered for the registers
  err_report_t [META_ERR_REPORTS-1:0] meta_err;
  err_report_t [ALLOC_ERR_REPORTS-1:0] alloc_err;
  err_report_t mig_err;
  err_report_t [DN_ERR_REPORTS-1:0] dn_err;
  err_report_t [1:0] decomp_err;
  localparam int unsigned ERR_REPORT_W = $bits(err_report_t);
  localparam int unsigned ERR_SOURCES = ($bits(meta_err) + $bits(alloc_err) + $bits(mig_err)
                                         + $bits(dn_err) + $bits(decomp_err)) / ERR_REPORT_W;
  err_report_t [ERR_SOURCES-1:0] err_report;
  logic [CNT_COUNT-1:0] cnt_pulse;
  logic [31:0] free_chunks;
  logic [31:0] pool_chunks;
  logic [31:0] ring_head;
  logic [31:0] ring_tail;
  logic pool_low;
  logic dn_quiet;

  // Tracker and metadata cache
  logic lk_valid;
  logic lk_ready;
  meta_rd_req_t lk;
  logic mrsp_valid;
  meta_rsp_t mrsp;
  logic wdone_valid;
  meta_wdone_t wdone;
  wake_t meta_wake;
  wake_t wake;
  page_t probe_page;
  logic probe_base_valid;
  logic [BASE_IDX_W-1:0] probe_base_idx;

  // Compressor
  logic up_comp_valid;
  logic up_comp_ready;
  comp_req_t up_comp;
  logic mig_comp_valid;
  logic mig_comp_ready;
  comp_req_t mig_comp;
  logic comp_in_valid;
  logic comp_in_ready;
  comp_req_t comp_in;
  logic comp_out_valid;
  logic comp_out_ready;
  comp_rsp_t comp_out;
  logic meta_wr_valid;
  logic meta_wr_ready;
  logic mig_comp_rsp_valid;
  logic mig_comp_rsp_ready;
  logic comp_base_read;
  logic [BASE_IDX_W-1:0] comp_base_idx;
  data_t comp_base_data;

  // Base-line cache
  logic [63:0] base_usable;
  logic [63:0] base_retiring;
  logic base_loaded;
  logic ref_inc_valid;
  logic [BASE_IDX_W-1:0] ref_inc_idx;
  logic [1:0] ref_dec_valid;
  logic [1:0][BASE_IDX_W-1:0] ref_dec_idx;

  // Decompressor
  logic dec_in_valid;
  dn_r_t dec_in;
  // Port 0 is the bypass for RAW, ZERO and failed lines, port 1 the expansion pipeline
  logic [1:0] dec_out_valid;
  id_t [1:0] dec_out_id;
  data_t [1:0] dec_out_data;
  logic [1:0] dec_out_error;
  rd_ctx_t [1:0] dec_out_ctx;
  logic dec_base_read;
  logic [BASE_IDX_W-1:0] dec_base_idx;
  data_t dec_base_data;
  logic [1:0] up_rd_valid;
  logic [1:0] up_rmw_valid;
  logic [1:0] mig_rd_valid;
  logic [1:0] epoch_dec;
  logic [1:0] epoch_dec_epoch;
  logic [1:0] code_error;
  logic [1:0][RTAG_W-1:0] dec_rtag;
  logic [1:0][WTAG_W-1:0] dec_wtag;

  // Downstream requesters
  logic fg_ar_valid;
  logic fg_ar_ready;
  dn_ar_t fg_ar;
  logic fill_ar_valid;
  logic fill_ar_ready;
  dn_ar_t fill_ar;
  logic ring_ar_valid;
  logic ring_ar_ready;
  dn_ar_t ring_ar;
  logic mig_ar_valid;
  logic mig_ar_ready;
  dn_ar_t mig_ar;
  logic fg_w_valid;
  logic fg_w_ready;
  dn_w_t fg_w;
  logic wb_w_valid;
  logic wb_w_ready;
  dn_w_t wb_w;
  logic ring_w_valid;
  logic ring_w_ready;
  dn_w_t ring_w;
  logic mig_w_valid;
  logic mig_w_ready;
  dn_w_t mig_w;
  logic fill_r_valid;
  dn_r_t fill_r;
  logic ring_r_valid;
  dn_r_t ring_r;
  logic meta_b_valid;
  dn_b_t meta_b;
  logic ring_b_valid;
  dn_b_t ring_b;
  logic mig_b_valid;
  dn_b_t mig_b;
  logic epoch;
  logic [3:0] epoch_gen;
  logic epoch_inc;

  // Allocator
  logic fg_chunk_avail;
  chunk_t fg_chunk;
  logic fg_chunk_take;
  logic claim_valid;
  logic [COUNT_W-1:0] claim_count;
  logic [COUNT_W-1:0] claim_present;
  logic claim_full;
  logic claim_gnt;
  logic claim_take;
  logic claim_take_valid;
  chunk_t claim_chunk;
  logic release_valid;
  logic [COUNT_W-1:0] release_count;
  logic free_valid;
  logic free_ready;
  chunk_t free_chunk;
  logic chunk_refill;
  logic alloc_flush_done;
  logic meta_flush_done;
  logic meta_flush_error;

  // Migration engine and metadata cache
  logic lock_req_valid;
  logic lock_req_ready;
  logic lock_req_slot;
  page_t lock_req_page;
  logic lock_gnt_valid;
  logic lock_gnt_error;
  logic lock_gnt_slot;
  entry_t lock_gnt_entry;
  logic unlock_valid;
  logic unlock_ready;
  logic unlock_slot;
  page_t unlock_page;
  logic unlock_write;
  entry_t unlock_entry;
  logic unpack_valid;
  logic unpack_ready;
  page_t unpack_page;
  logic evict_valid;
  page_t evict_page;
  header_t evict_header;
  logic [15:0] evict_access;
  logic hot_valid;
  page_t hot_page;
  logic inval_req;
  logic inval_done;

  // Registers
  imc_regs #(
    .META_ENTRIES(META_ENTRIES),
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .BASE_ENTRIES(BASE_ENTRIES),
    .REGIONS(REGIONS),
    .PAGE_BITS(PAGE_BITS),
    .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_apb_psel(i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite(i_apb_pwrite),
    .i_apb_paddr(i_apb_paddr),
    .i_apb_pwdata(i_apb_pwdata),
    .i_apb_pstrb(i_apb_pstrb),
    .i_apb_pprot(i_apb_pprot),
    .o_apb_prdata(o_apb_prdata),
    .o_apb_pready(o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .o_cfg(cfg),
    .o_cmd_args(cmd_args),
    .o_active_regions(active_regions),
    .o_cmd_start(cmd_start),
    .i_cmd_busy(cmd_busy),
    .i_cmd_done(cmd_done),
    .i_cmd_error(cmd_error),
    .i_err(err_report),
    .i_cnt_pulse(cnt_pulse),
    .i_dn_dropped(dn_dropped),
    .i_free_chunks(free_chunks),
    .i_pool_chunks(pool_chunks),
    .i_ring_head(ring_head),
    .i_ring_tail(ring_tail),
    .i_pool_low(pool_low),
    .i_dn_quiet(dn_quiet),
    .o_irq(o_irq)
  );

  // Upstream slave and transaction tracker
  imc_up_axi #(
    .READ_TRACKERS(READ_TRACKERS),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .PAGE_BITS(PAGE_BITS)
  ) u_up (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_awid(i_up_awid),
    .i_awaddr(i_up_awaddr),
    .i_awlen(i_up_awlen),
    .i_awsize(i_up_awsize),
    .i_awburst(i_up_awburst),
    .i_awvalid(i_up_awvalid),
    .o_awready(o_up_awready),
    .i_wdata(i_up_wdata),
    .i_wstrb(i_up_wstrb),
    .i_wlast(i_up_wlast),
    .i_wvalid(i_up_wvalid),
    .o_wready(o_up_wready),
    .o_bid(o_up_bid),
    .o_bresp(o_up_bresp),
    .o_bvalid(o_up_bvalid),
    .i_bready(i_up_bready),
    .i_arid(i_up_arid),
    .i_araddr(i_up_araddr),
    .i_arlen(i_up_arlen),
    .i_arsize(i_up_arsize),
    .i_arburst(i_up_arburst),
    .i_arvalid(i_up_arvalid),
    .o_arready(o_up_arready),
    .o_rid(o_up_rid),
    .o_rdata(o_up_rdata),
    .o_rresp(o_up_rresp),
    .o_rlast(o_up_rlast),
    .o_rvalid(o_up_rvalid),
    .i_rready(i_up_rready),
    .i_enable(cfg.enable),
    .i_page_count(cfg.page_count),
    .o_lk_valid(lk_valid),
    .o_lk(lk),
    .i_lk_ready(lk_ready),
    .i_mrsp_valid(mrsp_valid),
    .i_mrsp(mrsp),
    .i_wdone_valid(wdone_valid),
    .i_wdone(wdone),
    .i_wake(wake),
    .o_probe_page(probe_page),
    .i_probe_base_valid(probe_base_valid),
    .i_probe_base_idx(probe_base_idx),
    .o_comp_valid(up_comp_valid),
    .o_comp(up_comp),
    .i_comp_ready(up_comp_ready),
    .i_rd_valid(up_rd_valid),
    .i_rd_tag(dec_rtag),
    .i_rd_data(dec_out_data),
    .i_rd_error(dec_out_error),
    .i_rmw_valid(up_rmw_valid),
    .i_rmw_wtag(dec_wtag),
    .i_rmw_data(dec_out_data),
    .i_rmw_error(dec_out_error),
    .o_rd_line(cnt_pulse[CNT_RD_LINES]),
    .o_wr_line(cnt_pulse[CNT_WR_LINES])
  );

  // Wake events from the metadata cache and the allocator
  always_comb begin
    wake = meta_wake;
    wake.chunk_refill = chunk_refill;
  end

  // Metadata cache
  imc_meta_cache #(
    .META_ENTRIES(META_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_meta (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_meta_base(cfg.meta_base),
    .i_enable(cfg.enable),
    .i_lk_valid(lk_valid),
    .i_lk(lk),
    .o_lk_ready(lk_ready),
    .i_wr_valid(meta_wr_valid),
    .i_wr(comp_out),
    .o_wr_ready(meta_wr_ready),
    .i_probe_page(probe_page),
    .o_probe_base_valid(probe_base_valid),
    .o_probe_base_idx(probe_base_idx),
    .o_mrsp_valid(mrsp_valid),
    .o_mrsp(mrsp),
    .o_wdone_valid(wdone_valid),
    .o_wdone(wdone),
    .o_wake(meta_wake),
    .o_fg_ar_valid(fg_ar_valid),
    .o_fg_ar(fg_ar),
    .i_fg_ar_ready(fg_ar_ready),
    .o_fg_w_valid(fg_w_valid),
    .o_fg_w(fg_w),
    .i_fg_w_ready(fg_w_ready),
    .o_fill_ar_valid(fill_ar_valid),
    .o_fill_ar(fill_ar),
    .i_fill_ar_ready(fill_ar_ready),
    .i_fill_r_valid(fill_r_valid),
    .i_fill_r(fill_r),
    .o_wb_w_valid(wb_w_valid),
    .o_wb_w(wb_w),
    .i_wb_w_ready(wb_w_ready),
    .i_b_valid(meta_b_valid),
    .i_b(meta_b),
    .i_epoch(epoch),
    .o_epoch_inc(epoch_inc),
    .i_chunk_avail(fg_chunk_avail),
    .i_chunk(fg_chunk),
    .o_chunk_take(fg_chunk_take),
    .i_lock_req_valid(lock_req_valid),
    .i_lock_req_slot(lock_req_slot),
    .i_lock_req_page(lock_req_page),
    .o_lock_req_ready(lock_req_ready),
    .o_lock_gnt_valid(lock_gnt_valid),
    .o_lock_gnt_slot(lock_gnt_slot),
    .o_lock_gnt_error(lock_gnt_error),
    .o_lock_gnt_entry(lock_gnt_entry),
    .i_unlock_valid(unlock_valid),
    .i_unlock_slot(unlock_slot),
    .i_unlock_page(unlock_page),
    .i_unlock_write(unlock_write),
    .i_unlock_entry(unlock_entry),
    .o_unlock_ready(unlock_ready),
    .o_unpack_valid(unpack_valid),
    .o_unpack_page(unpack_page),
    .i_unpack_ready(unpack_ready),
    .o_evict_valid(evict_valid),
    .o_evict_page(evict_page),
    .o_evict_header(evict_header),
    .o_evict_access(evict_access),
    .o_hot_valid(hot_valid),
    .o_hot_page(hot_page),
    .i_hot_threshold(cfg.hot_threshold),
    .i_inval_req(inval_req),
    .o_inval_done(inval_done),
    .i_flush_req(cmd_start[CMD_FLUSH]),
    .o_flush_done(meta_flush_done),
    .o_flush_error(meta_flush_error),
    .o_err(meta_err),
    .o_hit(cnt_pulse[CNT_META_HIT]),
    .o_miss(cnt_pulse[CNT_META_MISS]),
    .o_grow(cnt_pulse[CNT_GROW])
  );

  // Compressor input: page operations take turns with foreground writes
  imc_comp_arb u_comp_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_fg_valid(up_comp_valid),
    .i_fg(up_comp),
    .o_fg_ready(up_comp_ready),
    .i_mig_valid(mig_comp_valid),
    .i_mig(mig_comp),
    .o_mig_ready(mig_comp_ready),
    .o_valid(comp_in_valid),
    .o_req(comp_in),
    .i_ready(comp_in_ready)
  );

  // Compressor
  imc_comp u_comp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(comp_in_valid),
    .i_req(comp_in),
    .o_ready(comp_in_ready),
    .o_base_read(comp_base_read),
    .o_base_idx(comp_base_idx),
    .i_base_data(comp_base_data),
    .o_valid(comp_out_valid),
    .o_rsp(comp_out),
    .i_ready(comp_out_ready)
  );

  // Steer compressed lines by source
  assign meta_wr_valid = comp_out_valid && (comp_out.src == SRC_FG);
  assign mig_comp_rsp_valid = comp_out_valid && (comp_out.src == SRC_MIG);
  assign comp_out_ready = (comp_out.src == SRC_FG) ? meta_wr_ready : mig_comp_rsp_ready;

  // Base-line cache
  imc_base_cache #(
    .BASE_ENTRIES(BASE_ENTRIES),
    .PAGE_BITS(PAGE_BITS)
  ) u_base (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_load_start(cmd_start[CMD_BASE_LOAD]),
    .i_load_idx(cmd_args.base_index),
    .i_load_data(cmd_args.base_data),
    .o_load_busy(cmd_busy[CMD_BASE_LOAD]),
    .o_load_done(cmd_done[CMD_BASE_LOAD]),
    .o_load_error(cmd_error[CMD_BASE_LOAD]),
    .i_retire_start(cmd_start[CMD_BASE_RETIRE]),
    .i_retire_idx(cmd_args.base_index),
    .o_retire_busy(cmd_busy[CMD_BASE_RETIRE]),
    .o_retire_done(cmd_done[CMD_BASE_RETIRE]),
    .o_retire_error(cmd_error[CMD_BASE_RETIRE]),
    .i_comp_read(comp_base_read),
    .i_comp_idx(comp_base_idx),
    .o_comp_data(comp_base_data),
    .i_decomp_read(dec_base_read),
    .i_decomp_idx(dec_base_idx),
    .o_decomp_data(dec_base_data),
    .i_ref_inc_valid(ref_inc_valid),
    .i_ref_inc_idx(ref_inc_idx),
    .i_ref_dec_valid(ref_dec_valid),
    .i_ref_dec_idx(ref_dec_idx),
    .o_usable(base_usable[BASE_ENTRIES-1:0]),
    .o_retiring(base_retiring[BASE_ENTRIES-1:0]),
    .o_any_loaded(base_loaded),
    .i_epoch_gen(epoch_gen)
  );

  // Entries past BASE_ENTRIES are never usable
  if (BASE_ENTRIES < 64) begin : g_base_pad
    assign base_usable[63:BASE_ENTRIES] = '0;
    assign base_retiring[63:BASE_ENTRIES] = '0;
  end

  // Decompressor
  imc_decomp u_decomp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(dec_in_valid),
    .i_r(dec_in),
    .o_base_read(dec_base_read),
    .o_base_idx(dec_base_idx),
    .i_base_data(dec_base_data),
    .o_valid(dec_out_valid),
    .o_id(dec_out_id),
    .o_data(dec_out_data),
    .o_error(dec_out_error),
    .o_ctx(dec_out_ctx)
  );

  // Steer expanded lines by downstream ID
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      up_rd_valid[port] = 1'b0;
      up_rmw_valid[port] = 1'b0;
      mig_rd_valid[port] = 1'b0;
      dec_rtag[port] = dec_out_id[port][RTAG_W-1:0];
      dec_wtag[port] = dec_out_id[port][WTAG_W-1:0];
      epoch_dec[port] = dec_out_valid[port] && dec_out_ctx[port].counted;
      epoch_dec_epoch[port] = dec_out_ctx[port].epoch;
      code_error[port] = dec_out_valid[port] && dec_out_error[port]
                         && !code_is_valid(dec_out_ctx[port].code);
      unique case (dn_rd_class(dec_out_id[port]))
        DNC_FG_READ:  up_rd_valid[port] = dec_out_valid[port];
        DNC_RMW_READ: up_rmw_valid[port] = dec_out_valid[port];
        DNC_MIG:      mig_rd_valid[port] = dec_out_valid[port];
        default:      ;
      endcase
    end
  end

  // Chunk allocator
  imc_alloc u_alloc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ring_base(cfg.ring_base),
    .i_ring_entries(cfg.ring_entries),
    .i_reserve(cfg.reserve),
    .o_fg_avail(fg_chunk_avail),
    .o_fg_chunk(fg_chunk),
    .i_fg_take(fg_chunk_take),
    .i_claim_valid(claim_valid),
    .i_claim_count(claim_count),
    .i_claim_present(claim_present),
    .i_claim_full(claim_full),
    .o_claim_gnt(claim_gnt),
    .i_take(claim_take),
    .o_take_valid(claim_take_valid),
    .o_take_chunk(claim_chunk),
    .i_release_valid(release_valid),
    .i_release_count(release_count),
    .i_free_valid(free_valid),
    .i_free_chunk(free_chunk),
    .o_free_ready(free_ready),
    .i_pool_add_start(cmd_start[CMD_POOL_ADD]),
    .i_pool_base(cmd_args.pool_base),
    .i_pool_count(cmd_args.pool_count),
    .o_pool_add_busy(cmd_busy[CMD_POOL_ADD]),
    .o_pool_add_done(cmd_done[CMD_POOL_ADD]),
    .o_pool_add_error(cmd_error[CMD_POOL_ADD]),
    .i_flush_req(cmd_start[CMD_FLUSH]),
    .o_flush_done(alloc_flush_done),
    .i_epoch_gen(epoch_gen),
    .o_ar_valid(ring_ar_valid),
    .o_ar(ring_ar),
    .i_ar_ready(ring_ar_ready),
    .i_r_valid(ring_r_valid),
    .i_r(ring_r),
    .o_w_valid(ring_w_valid),
    .o_w(ring_w),
    .i_w_ready(ring_w_ready),
    .i_b_valid(ring_b_valid),
    .i_b(ring_b),
    .o_free_count(free_chunks),
    .o_pool_count(pool_chunks),
    .o_ring_head(ring_head),
    .o_ring_tail(ring_tail),
    .o_pool_low(pool_low),
    .o_refill(chunk_refill),
    .o_err(alloc_err)
  );

  // Migration and compaction engine
  imc_mig #(
    .REGIONS(REGIONS),
    .PAGE_BITS(PAGE_BITS)
  ) u_mig (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_cmd_args(cmd_args),
    .i_active_regions(active_regions),
    .i_init_start(cmd_start[CMD_INIT]),
    .o_init_busy(cmd_busy[CMD_INIT]),
    .o_init_done(cmd_done[CMD_INIT]),
    .o_init_error(cmd_error[CMD_INIT]),
    .i_walk_start(cmd_start[CMD_WALK]),
    .o_walk_busy(cmd_busy[CMD_WALK]),
    .o_walk_done(cmd_done[CMD_WALK]),
    .o_walk_error(cmd_error[CMD_WALK]),
    .i_commit_start(cmd_start[CMD_REGION_COMMIT]),
    .o_commit_busy(cmd_busy[CMD_REGION_COMMIT]),
    .o_commit_done(cmd_done[CMD_REGION_COMMIT]),
    .o_commit_error(cmd_error[CMD_REGION_COMMIT]),
    .i_page_op_start(cmd_start[CMD_PAGE_OP]),
    .o_page_op_busy(cmd_busy[CMD_PAGE_OP]),
    .o_page_op_done(cmd_done[CMD_PAGE_OP]),
    .o_page_op_error(cmd_error[CMD_PAGE_OP]),
    .i_unpack_valid(unpack_valid),
    .i_unpack_page(unpack_page),
    .o_unpack_ready(unpack_ready),
    .i_evict_valid(evict_valid),
    .i_evict_page(evict_page),
    .i_evict_header(evict_header),
    .i_evict_access(evict_access),
    .i_hot_valid(hot_valid),
    .i_hot_page(hot_page),
    .o_lock_req_valid(lock_req_valid),
    .o_lock_req_slot(lock_req_slot),
    .o_lock_req_page(lock_req_page),
    .i_lock_req_ready(lock_req_ready),
    .i_lock_gnt_valid(lock_gnt_valid),
    .i_lock_gnt_error(lock_gnt_error),
    .i_lock_gnt_slot(lock_gnt_slot),
    .i_lock_gnt_entry(lock_gnt_entry),
    .o_unlock_valid(unlock_valid),
    .o_unlock_slot(unlock_slot),
    .o_unlock_page(unlock_page),
    .o_unlock_write(unlock_write),
    .o_unlock_entry(unlock_entry),
    .i_unlock_ready(unlock_ready),
    .o_inval_req(inval_req),
    .i_inval_done(inval_done),
    .o_claim_valid(claim_valid),
    .o_claim_count(claim_count),
    .o_claim_present(claim_present),
    .o_claim_full(claim_full),
    .i_claim_gnt(claim_gnt),
    .o_take(claim_take),
    .i_take_valid(claim_take_valid),
    .i_take_chunk(claim_chunk),
    .o_release_valid(release_valid),
    .o_release_count(release_count),
    .o_free_valid(free_valid),
    .o_free_chunk(free_chunk),
    .i_free_ready(free_ready),
    .o_comp_valid(mig_comp_valid),
    .o_comp(mig_comp),
    .i_comp_ready(mig_comp_ready),
    .i_comp_rsp_valid(mig_comp_rsp_valid),
    .i_comp_rsp(comp_out),
    .o_comp_rsp_ready(mig_comp_rsp_ready),
    .o_ar_valid(mig_ar_valid),
    .o_ar(mig_ar),
    .i_ar_ready(mig_ar_ready),
    .i_r_valid(mig_rd_valid),
    .i_r_id(dec_out_id),
    .i_r_data(dec_out_data),
    .i_r_error(dec_out_error),
    .o_w_valid(mig_w_valid),
    .o_w(mig_w),
    .i_w_ready(mig_w_ready),
    .i_b_valid(mig_b_valid),
    .i_b(mig_b),
    .o_err(mig_err),
    .o_unpack(cnt_pulse[CNT_UNPACK]),
    .o_pack(cnt_pulse[CNT_PACK]),
    .o_repack(cnt_pulse[CNT_REPACK]),
    .i_base_usable(base_usable),
    .i_base_retiring(base_retiring),
    .i_base_loaded(base_loaded),
    .o_ref_inc_valid(ref_inc_valid),
    .o_ref_inc_idx(ref_inc_idx),
    .o_ref_dec_valid(ref_dec_valid),
    .o_ref_dec_idx(ref_dec_idx)
  );

  // Downstream master
  imc_dn_axi #(
    .DN_QUIET_CYCLES(DN_QUIET_CYCLES)
  ) u_dn (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mig_share(cfg.mig_share),
    .i_fg_ar_valid(fg_ar_valid),
    .i_fg_ar(fg_ar),
    .o_fg_ar_ready(fg_ar_ready),
    .i_fill_ar_valid(fill_ar_valid),
    .i_fill_ar(fill_ar),
    .o_fill_ar_ready(fill_ar_ready),
    .i_ring_ar_valid(ring_ar_valid),
    .i_ring_ar(ring_ar),
    .o_ring_ar_ready(ring_ar_ready),
    .i_mig_ar_valid(mig_ar_valid),
    .i_mig_ar(mig_ar),
    .o_mig_ar_ready(mig_ar_ready),
    .i_fg_w_valid(fg_w_valid),
    .i_fg_w(fg_w),
    .o_fg_w_ready(fg_w_ready),
    .i_wb_w_valid(wb_w_valid),
    .i_wb_w(wb_w),
    .o_wb_w_ready(wb_w_ready),
    .i_ring_w_valid(ring_w_valid),
    .i_ring_w(ring_w),
    .o_ring_w_ready(ring_w_ready),
    .i_mig_w_valid(mig_w_valid),
    .i_mig_w(mig_w),
    .o_mig_w_ready(mig_w_ready),
    .o_dec_valid(dec_in_valid),
    .o_dec(dec_in),
    .o_fill_r_valid(fill_r_valid),
    .o_fill_r(fill_r),
    .o_ring_r_valid(ring_r_valid),
    .o_ring_r(ring_r),
    .o_meta_b_valid(meta_b_valid),
    .o_meta_b(meta_b),
    .o_ring_b_valid(ring_b_valid),
    .o_ring_b(ring_b),
    .o_mig_b_valid(mig_b_valid),
    .o_mig_b(mig_b),
    .i_epoch_inc(epoch_inc),
    .i_epoch_dec(epoch_dec),
    .i_epoch_dec_epoch(epoch_dec_epoch),
    .o_epoch(epoch),
    .o_epoch_gen(epoch_gen),
    .o_quiet(dn_quiet),
    .o_dropped(dn_dropped),
    .o_err(dn_err),
    .o_awid(o_dn_awid),
    .o_awaddr(o_dn_awaddr),
    .o_awlen(o_dn_awlen),
    .o_awsize(o_dn_awsize),
    .o_awburst(o_dn_awburst),
    .o_awlock(o_dn_awlock),
    .o_awcache(o_dn_awcache),
    .o_awprot(o_dn_awprot),
    .o_awqos(o_dn_awqos),
    .o_awvalid(o_dn_awvalid),
    .i_awready(i_dn_awready),
    .o_wdata(o_dn_wdata),
    .o_wstrb(o_dn_wstrb),
    .o_wlast(o_dn_wlast),
    .o_wvalid(o_dn_wvalid),
    .i_wready(i_dn_wready),
    .i_bid(i_dn_bid),
    .i_bresp(i_dn_bresp),
    .i_bvalid(i_dn_bvalid),
    .o_bready(o_dn_bready),
    .o_arid(o_dn_arid),
    .o_araddr(o_dn_araddr),
    .o_arlen(o_dn_arlen),
    .o_arsize(o_dn_arsize),
    .o_arburst(o_dn_arburst),
    .o_arlock(o_dn_arlock),
    .o_arcache(o_dn_arcache),
    .o_arprot(o_dn_arprot),
    .o_arqos(o_dn_arqos),
    .o_arvalid(o_dn_arvalid),
    .i_arready(i_dn_arready),
    .i_rid(i_dn_rid),
    .i_rdata(i_dn_rdata),
    .i_rresp(i_dn_rresp),
    .i_rlast(i_dn_rlast),
    .i_rvalid(i_dn_rvalid),
    .o_rready(o_dn_rready)
  );

  // Invalid codes, one report for each decompressor port
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      decomp_err[port] = '{valid: code_error[port], kind: ERR_CODE, addr: '0};
    end
  end

  assign err_report = {decomp_err, dn_err, mig_err, alloc_err, meta_err};

  // FLUSH settles when both the metadata cache and the allocator have written back
  imc_flush_seq u_flush_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(cmd_start[CMD_FLUSH]),
    .i_meta_done(meta_flush_done),
    .i_meta_error(meta_flush_error),
    .i_alloc_done(alloc_flush_done),
    .o_busy(cmd_busy[CMD_FLUSH]),
    .o_done(cmd_done[CMD_FLUSH]),
    .o_error(cmd_error[CMD_FLUSH])
  );

  // Counters driven elsewhere
  assign cnt_pulse[CNT_FREE_CHUNKS] = 1'b0;
  assign cnt_pulse[CNT_POOL_CHUNKS] = 1'b0;
  assign cnt_pulse[CNT_RING_HEAD] = 1'b0;
  assign cnt_pulse[CNT_RING_TAIL] = 1'b0;
  assign cnt_pulse[CNT_DN_DROPPED] = 1'b0;

endmodule
