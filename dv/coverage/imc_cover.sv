// Cover points of the test plan

module imc_cover
  import imc_pkg::*;
#(
  parameter int unsigned REGIONS = 8,
  parameter int unsigned ERR_SOURCES = 7
) (
  input logic i_clk,
  input logic i_rst_n,

  // Upstream handshakes
  input logic i_up_awvalid,
  input logic i_up_awready,
  input logic i_up_wvalid,
  input logic i_up_wready,
  input logic i_up_wlast,
  input logic i_up_bvalid,
  input logic i_up_bready,
  input logic [1:0] i_up_bresp,
  input logic i_up_arvalid,
  input logic i_up_arready,
  input logic i_up_rvalid,
  input logic i_up_rready,
  input logic i_up_rlast,
  input logic [1:0] i_up_rresp,

  // Downstream handshakes
  input logic i_dn_awvalid,
  input logic i_dn_awready,
  input logic i_dn_wvalid,
  input logic i_dn_wready,
  input logic i_dn_wlast,
  input logic i_dn_bvalid,
  input logic i_dn_bready,
  input logic i_dn_arvalid,
  input logic i_dn_arready,
  input logic i_dn_rvalid,
  input logic i_dn_rready,
  input logic i_dn_rlast,

  // APB
  input logic i_apb_psel,
  input logic i_apb_penable,
  input logic i_apb_pready,
  input logic i_apb_pslverr,

  // Commands, errors and counters
  input logic [CMD_COUNT-1:0] i_cmd_start,
  input logic [CMD_COUNT-1:0] i_cmd_busy,
  input logic [CMD_COUNT-1:0] i_cmd_done,
  input logic [CMD_COUNT-1:0] i_cmd_error,
  input logic [CMD_COUNT-1:0] i_cmd_refuse,
  input cmd_args_t i_cmd_args,
  input err_report_t [ERR_SOURCES-1:0] i_err_report,
  input logic [CNT_COUNT-1:0] i_cnt_pulse,
  input logic [31:0] i_ring_head,
  input logic [31:0] i_ring_tail,
  input logic i_dn_quiet,
  input addr_t i_meta_base,
  input logic [31:0] i_page_count,
  input region_t [REGIONS-1:0] i_active_regions,

  // Tracker and metadata cache
  input logic i_lk_valid,
  input logic i_lk_ready,
  input meta_rd_req_t i_lk,
  input logic i_mrsp_valid,
  input meta_rsp_t i_mrsp,
  input logic i_wdone_valid,
  input meta_wdone_t i_wdone,
  input logic i_meta_kept_off,
  input logic i_place_fire,
  input logic [2:0] i_place,
  input header_t i_place_hdr,

  // Compressor, decompressor and base lines
  input logic i_comp_out_valid,
  input logic i_comp_out_ready,
  input comp_rsp_t i_comp_out,
  input logic i_meta_wr_valid,
  input logic i_meta_wr_ready,
  input logic i_dec_in_valid,
  input dn_r_t i_dec_in,
  input logic [1:0] i_up_rd_valid,
  input logic [1:0] i_up_rmw_valid,
  input logic [1:0][RTAG_W-1:0] i_dec_rtag,
  input logic [1:0] i_dec_out_error,
  input logic [63:0] i_base_retiring,
  input logic i_ref_inc_valid,
  input logic [BASE_IDX_W-1:0] i_ref_inc_idx,
  input logic [1:0] i_ref_dec_valid,
  input logic [1:0][BASE_IDX_W-1:0] i_ref_dec_idx,
  input logic [BASE_IDX_W-1:0] i_comp_base_idx,
  input logic [BASE_IDX_W-1:0] i_dec_base_idx,

  // Allocator
  input logic i_claim_valid,
  input logic i_claim_full,
  input logic i_claim_gnt,
  input logic i_gather_pop,

  // Page operations
  input logic   i_lock_req_valid,
  input logic   i_lock_req_ready,
  input logic   i_lock_req_slot,
  input page_t  i_lock_req_page,
  input logic   i_lock_gnt_valid,
  input logic   i_lock_gnt_slot,
  input logic   i_unlock_valid,
  input logic   i_unlock_ready,
  input logic   i_unlock_slot,
  input logic   i_unlock_write,
  input entry_t i_unlock_entry,
  input logic   i_unpack_valid,
  input logic   i_unpack_ready,
  input page_t  i_unpack_page,
  input logic   i_evict_valid,
  input page_t  i_evict_page,
  input logic   i_mig_w_valid,
  input logic   i_mig_w_ready,
  input dn_w_t  i_mig_w,
  input logic   i_policy_valid
);

  localparam int unsigned COUNT_BITS = 16;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned RTAGS = 2 ** RTAG_W;
  localparam int unsigned WTAGS = 2 ** WTAG_W;

  // Handshakes
  logic up_aw;
  logic up_w_last;
  logic up_b;
  logic up_ar;
  logic up_r_last;
  logic dn_aw;
  logic dn_w_last;
  logic dn_b;
  logic dn_ar;
  logic dn_r_last;
  logic lk_fire;
  logic comp_fire;
  logic unlock_fire;

  assign up_aw = i_up_awvalid && i_up_awready;
  assign up_w_last = i_up_wvalid && i_up_wready && i_up_wlast;
  assign up_b = i_up_bvalid && i_up_bready;
  assign up_ar = i_up_arvalid && i_up_arready;
  assign up_r_last = i_up_rvalid && i_up_rready && i_up_rlast;
  assign dn_aw = i_dn_awvalid && i_dn_awready;
  assign dn_w_last = i_dn_wvalid && i_dn_wready && i_dn_wlast;
  assign dn_b = i_dn_bvalid && i_dn_bready;
  assign dn_ar = i_dn_arvalid && i_dn_arready;
  assign dn_r_last = i_dn_rvalid && i_dn_rready && i_dn_rlast;
  assign lk_fire = i_lk_valid && i_lk_ready;
  assign comp_fire = i_comp_out_valid && i_comp_out_ready;
  assign unlock_fire = i_unlock_valid && i_unlock_ready;

  // Outstanding transfers on each port
  logic [COUNT_BITS-1:0] up_reads_r;
  logic [COUNT_BITS-1:0] up_writes_r;
  logic [COUNT_BITS-1:0] up_w_owed_r;
  logic [COUNT_BITS-1:0] dn_reads_r;
  logic [COUNT_BITS-1:0] dn_writes_r;
  logic [COUNT_BITS-1:0] dn_w_owed_r;
  logic traffic;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_reads_r  <= '0;
      up_writes_r <= '0;
      up_w_owed_r <= '0;
      dn_reads_r  <= '0;
      dn_writes_r <= '0;
      dn_w_owed_r <= '0;
    end else begin
      up_reads_r  <= up_reads_r + COUNT_BITS'(up_ar) - COUNT_BITS'(up_r_last);
      up_writes_r <= up_writes_r + COUNT_BITS'(up_aw) - COUNT_BITS'(up_b);
      up_w_owed_r <= up_w_owed_r + COUNT_BITS'(up_aw) - COUNT_BITS'(up_w_last);
      dn_reads_r  <= dn_reads_r + COUNT_BITS'(dn_ar) - COUNT_BITS'(dn_r_last);
      dn_writes_r <= dn_writes_r + COUNT_BITS'(dn_aw) - COUNT_BITS'(dn_b);
      dn_w_owed_r <= dn_w_owed_r + COUNT_BITS'(dn_aw) - COUNT_BITS'(dn_w_last);
    end
  end

  assign traffic = (up_reads_r != '0) || (up_writes_r != '0);

  // Reset edges, and the first cycle after each reset
  logic rst_n_r;
  logic first_cycle;
  logic reset_falls;

  logic rst_n_r2;

  always_ff @(posedge i_clk) begin
    rst_n_r  <= i_rst_n;
    rst_n_r2 <= rst_n_r;
  end

  assign first_cycle = i_rst_n && !rst_n_r;
  assign reset_falls = !i_rst_n && rst_n_r;

  // Remember a reset that cut into traffic until INIT completes after it
  logic reset_in_traffic_r;

  always_ff @(posedge i_clk) begin
    if (reset_falls && traffic) reset_in_traffic_r <= 1'b1;
    else if (i_rst_n && i_cmd_done[CMD_INIT]) reset_in_traffic_r <= 1'b0;
  end

  // Pages of the lookups of each tag
  page_t rd_page_r[RTAGS];
  page_t wr_page_r[WTAGS];
  logic [RTAGS-1:0] rd_issued_r;

  always_ff @(posedge i_clk) begin
    if (lk_fire && (i_lk.kind == 2'(LK_READ))) rd_page_r[i_lk.tag] <= i_lk.page;
    if (lk_fire && (i_lk.kind != 2'(LK_READ))) wr_page_r[WTAG_W'(i_lk.tag)] <= i_lk.page;
  end

  // Reads issued downstream and not yet returned, by tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_issued_r <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (i_up_rd_valid[port]) rd_issued_r[i_dec_rtag[port]] <= 1'b0;
      end
      if (i_mrsp_valid && (i_mrsp.kind == 2'(LK_READ)) && (i_mrsp.status == 3'(MRSP_ISSUED))) begin
        rd_issued_r[i_mrsp.tag] <= 1'b1;
      end
    end
  end

  // Find reads in flight to the page being evicted
  logic victim_has_reads;

  always_comb begin
    victim_has_reads = 1'b0;
    for (int tag = 0; tag < RTAGS; tag++) begin
      if (rd_issued_r[tag] && (rd_page_r[tag] == i_evict_page)) victim_has_reads = 1'b1;
    end
  end

  // Follow partial writes over ZERO lines that the compressor turns RAW
  logic [WTAGS-1:0] zero_rmw_r;
  logic [WTAGS-1:0] zero_to_raw_r;
  logic zero_to_raw_unpack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_rmw_r <= '0;
      zero_to_raw_r <= '0;
    end else begin
      if (i_mrsp_valid && (i_mrsp.kind == 2'(LK_RMW)) && (i_mrsp.status == 3'(MRSP_ZERO))) begin
        zero_rmw_r[WTAG_W'(i_mrsp.tag)] <= 1'b1;
      end
      if (comp_fire && (i_comp_out.src == SRC_FG) && zero_rmw_r[WTAG_W'(i_comp_out.tag)]) begin
        zero_to_raw_r[WTAG_W'(i_comp_out.tag)] <= (i_comp_out.code == 4'(CODE_RAW));
      end
      if (i_wdone_valid) begin
        zero_rmw_r[i_wdone.wtag] <= 1'b0;
        zero_to_raw_r[i_wdone.wtag] <= 1'b0;
      end
    end
  end

  always_comb begin
    zero_to_raw_unpack = 1'b0;
    for (int tag = 0; tag < WTAGS; tag++) begin
      if (zero_to_raw_r[tag] && (wr_page_r[tag] == i_unpack_page)) zero_to_raw_unpack = 1'b1;
    end
  end

  // Pages locked by each operation slot, and writes that met the lock
  page_t lock_page_r[SLOTS];
  logic [SLOTS-1:0] lock_held_r;
  logic [SLOTS-1:0] write_met_lock_r;
  logic write_lookup;

  assign write_lookup = lk_fire && (i_lk.kind != 2'(LK_READ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_held_r <= '0;
      write_met_lock_r <= '0;
    end else begin
      if (i_lock_req_valid && i_lock_req_ready) lock_page_r[i_lock_req_slot] <= i_lock_req_page;
      if (i_lock_gnt_valid) begin
        lock_held_r[i_lock_gnt_slot] <= 1'b1;
        write_met_lock_r[i_lock_gnt_slot] <= 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (write_lookup && lock_held_r[slot] && (lock_page_r[slot] == i_lk.page)) begin
          write_met_lock_r[slot] <= 1'b1;
        end
      end
      if (unlock_fire) lock_held_r[i_unlock_slot] <= 1'b0;
    end
  end

  // Regions whose range shrinks at a commit
  region_t [REGIONS-1:0] regions_r;
  logic region_shrinks;

  always_ff @(posedge i_clk) regions_r <= i_active_regions;

  always_comb begin
    region_shrinks = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      if (i_active_regions[region].count < regions_r[region].count) region_shrinks = 1'b1;
    end
  end

  // Error kinds reported in this cycle
  logic [ERR_KINDS-1:0] err_kinds;
  logic uncompressed_region;

  always_comb begin
    err_kinds = '0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (i_err_report[source].valid) err_kinds[i_err_report[source].kind] = 1'b1;
    end
    uncompressed_region = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      if ((i_active_regions[region].count != '0)
          && (i_active_regions[region].mode == 2'(MODE_UNCOMPRESSED))) begin
        uncompressed_region = 1'b1;
      end
    end
  end

  // Line writes of page operations, which lie outside the metadata table
  logic  mig_line_write;
  addr_t meta_end;

  assign meta_end = i_meta_base + (addr_t'(i_page_count) << $clog2(ENTRY_BYTES));
  assign mig_line_write = i_mig_w_valid && i_mig_w_ready && (i_mig_w.len == 1'b0)
                          && ((i_mig_w.addr < i_meta_base) || (i_mig_w.addr >= meta_end));

  // Commands that end with CMD_ERROR, failed by their unit or refused by the registers while busy
  logic [CMD_COUNT-1:0] cmd_failed;

  assign cmd_failed = i_cmd_error | i_cmd_refuse;

  // Line events
  logic code_written;
  logic code_read;
  logic read_hit;
  logic slot_locked;

  assign code_written = comp_fire;
  assign code_read = i_dec_in_valid && (i_dec_in.resp == RESP_OKAY);
  assign read_hit = i_mrsp_valid && (i_mrsp.kind == 2'(LK_READ));
  assign slot_locked = |lock_held_r;

  // Encodings written by the compressor
  c_code_written_zero :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_ZERO)));
  c_code_written_repeat :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_REPEAT)));
  c_code_written_b8d1 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B8D1)));
  c_code_written_b8d2 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B8D2)));
  c_code_written_b8d4 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B8D4)));
  c_code_written_b4d1 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B4D1)));
  c_code_written_b4d2 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B4D2)));
  c_code_written_b2d1 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_B2D1)));
  c_code_written_base1 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_BASE1)));
  c_code_written_base2 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_BASE2)));
  c_code_written_base3 :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_BASE3)));
  c_code_written_raw :
  cover property (@(posedge i_clk) code_written && (i_comp_out.code == 4'(CODE_RAW)));

  // Encodings read back, ZERO and POISON from the metadata alone
  c_code_read_zero :
  cover property (@(posedge i_clk) read_hit && (i_mrsp.status == 3'(MRSP_ZERO)));
  c_code_read_repeat :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_REPEAT)));
  c_code_read_b8d1 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B8D1)));
  c_code_read_b8d2 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B8D2)));
  c_code_read_b8d4 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B8D4)));
  c_code_read_b4d1 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B4D1)));
  c_code_read_b4d2 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B4D2)));
  c_code_read_b2d1 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_B2D1)));
  c_code_read_base1 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_BASE1)));
  c_code_read_base2 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_BASE2)));
  c_code_read_base3 :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_BASE3)));
  c_code_read_raw :
  cover property (@(posedge i_clk) code_read && (i_dec_in.ctx.code == 4'(CODE_RAW)));
  c_code_read_poison :
  cover property (@(posedge i_clk) read_hit && (i_mrsp.status == 3'(MRSP_ERROR))
                                   && (i_mrsp.code == 4'(CODE_POISON)));

  // Commands completing under traffic; FLUSH must be issued without traffic
  c_cmd_done_init :
  cover property (@(posedge i_clk) i_cmd_done[CMD_INIT] && !cmd_failed[CMD_INIT] && traffic);
  c_cmd_done_pool_add :
  cover property (@(posedge i_clk) i_cmd_done[CMD_POOL_ADD] && !cmd_failed[CMD_POOL_ADD] && traffic);
  c_cmd_done_flush :
  cover property (@(posedge i_clk) i_cmd_done[CMD_FLUSH] && !cmd_failed[CMD_FLUSH]);
  c_cmd_done_region_commit :
  cover property (@(posedge i_clk) i_cmd_done[CMD_REGION_COMMIT] && !cmd_failed[CMD_REGION_COMMIT]
                                   && traffic);
  c_cmd_done_walk :
  cover property (@(posedge i_clk) i_cmd_done[CMD_WALK] && !cmd_failed[CMD_WALK] && traffic);
  c_cmd_done_page_op :
  cover property (@(posedge i_clk) i_cmd_done[CMD_PAGE_OP] && !cmd_failed[CMD_PAGE_OP] && traffic);
  c_cmd_done_base_load :
  cover property (@(posedge i_clk) i_cmd_done[CMD_BASE_LOAD] && !cmd_failed[CMD_BASE_LOAD] && traffic);
  c_cmd_done_base_retire :
  cover property (@(posedge i_clk) i_cmd_done[CMD_BASE_RETIRE] && !cmd_failed[CMD_BASE_RETIRE]
                                   && traffic);

  // Commands refused or failed under traffic
  c_cmd_error_init :
  cover property (@(posedge i_clk) cmd_failed[CMD_INIT] && traffic);
  c_cmd_error_pool_add :
  cover property (@(posedge i_clk) cmd_failed[CMD_POOL_ADD] && traffic);
  c_cmd_error_flush :
  cover property (@(posedge i_clk) cmd_failed[CMD_FLUSH]);
  c_cmd_error_region_commit :
  cover property (@(posedge i_clk) cmd_failed[CMD_REGION_COMMIT] && traffic);
  c_cmd_error_walk :
  cover property (@(posedge i_clk) cmd_failed[CMD_WALK] && traffic);
  c_cmd_error_page_op :
  cover property (@(posedge i_clk) cmd_failed[CMD_PAGE_OP] && traffic);
  c_cmd_error_base_load :
  cover property (@(posedge i_clk) cmd_failed[CMD_BASE_LOAD] && traffic);
  c_cmd_error_base_retire :
  cover property (@(posedge i_clk) cmd_failed[CMD_BASE_RETIRE] && traffic);

  // Corner cases of the requirements
  c_corner_zero_line_raw_inflates :
  cover property (@(posedge i_clk) i_unpack_valid && i_unpack_ready && zero_to_raw_unpack);
  c_corner_write_during_compaction :
  cover property (@(posedge i_clk) unlock_fire && i_unlock_write && write_met_lock_r[i_unlock_slot]
                                   && (i_unlock_entry.header.state == PAGE_PACKED));
  c_corner_empty_ring_inflation :
  cover property (@(posedge i_clk) i_claim_valid && i_claim_full && !i_claim_gnt
                                   && (i_ring_head == i_ring_tail));
  c_corner_victim_reads_in_flight :
  cover property (@(posedge i_clk) i_evict_valid && victim_has_reads);
  c_corner_retire_referenced_base :
  cover property (@(posedge i_clk) (i_ref_dec_valid[0] && i_base_retiring[i_ref_dec_idx[0]])
                                   || (i_ref_dec_valid[1] && i_base_retiring[i_ref_dec_idx[1]]));

  // Rows of the design review
  c_review01_raw_read_beside_field_update :
  cover property (@(posedge i_clk) read_hit && (i_mrsp.status == 3'(MRSP_ISSUED))
                                   && (i_mrsp.code == 4'(CODE_RAW)) && i_meta_wr_valid && i_meta_wr_ready);
  c_review02_zero_line_written_by_operation :
  cover property (@(posedge i_clk) mig_line_write && (i_mig_w.data == '0) && (&i_mig_w.strb));
  c_review03_refill_from_gather_line :
  cover property (@(posedge i_clk) i_gather_pop);
  c_review04_claim_waits_beside_operation :
  cover property (@(posedge i_clk) i_claim_valid && !i_claim_gnt && slot_locked);
  c_review05_park_mshr_free :
  cover property (@(posedge i_clk) i_mrsp_valid && (i_mrsp.status == 3'(MRSP_PARK))
                                   && (i_mrsp.reason == 3'(PARK_MSHR_FREE)));
  c_review05_park_way_free :
  cover property (@(posedge i_clk) i_mrsp_valid && (i_mrsp.status == 3'(MRSP_PARK))
                                   && (i_mrsp.reason == 3'(PARK_WAY_FREE)));
  c_review06_operation_read_error :
  cover property (@(posedge i_clk) err_kinds[ERR_MIG_READ]);
  c_review07_partial_write_read_error :
  cover property (@(posedge i_clk) (i_up_rmw_valid[0] && i_dec_out_error[0])
                                   || (i_up_rmw_valid[1] && i_dec_out_error[1]));
  c_review08_init_after_reset_in_traffic :
  cover property (@(posedge i_clk) i_cmd_done[CMD_INIT] && reset_in_traffic_r);
  c_review09_response_dropped_when_quiet :
  cover property (@(posedge i_clk) i_rst_n && i_dn_quiet
                                   && ((i_dn_rvalid && i_dn_rready) || (i_dn_bvalid && i_dn_bready)));
  c_review10_commit_with_policy_queued :
  cover property (@(posedge i_clk) i_cmd_start[CMD_REGION_COMMIT] && i_policy_valid);
  c_review11_packed_write_during_commit :
  cover property (@(posedge i_clk) i_place_fire && (i_place == 3'(imc_meta_pkg::PL_ISSUE))
                                   && (i_place_hdr.state == PAGE_PACKED) && i_cmd_busy[CMD_REGION_COMMIT]);
  c_review12_pack_under_traffic :
  cover property (@(posedge i_clk) i_cnt_pulse[CNT_PACK] && traffic);
  c_review13_retire_with_uncompressed_region :
  cover property (@(posedge i_clk) i_cmd_done[CMD_BASE_RETIRE] && uncompressed_region);
  c_review14_commit_shrinks_region :
  cover property (@(posedge i_clk) i_rst_n && rst_n_r && region_shrinks);
  c_review15_reference_taken_while_retiring :
  cover property (@(posedge i_clk) i_ref_inc_valid && i_cmd_busy[CMD_BASE_RETIRE]);
  c_review16_reset_with_dn_w_owed :
  cover property (@(posedge i_clk) reset_falls && (dn_w_owed_r != '0));
  c_review17_full_unpack_claim_waits :
  cover property (@(posedge i_clk) i_claim_valid && i_claim_full && !i_claim_gnt);
  c_review18_foreground_write_error :
  cover property (@(posedge i_clk) err_kinds[ERR_FG_WRITE]);
  c_review19_pool_add_refused :
  cover property (@(posedge i_clk) cmd_failed[CMD_POOL_ADD]);
  c_review20_reset_with_dn_reads_held :
  cover property (@(posedge i_clk) reset_falls && (dn_reads_r != '0));
  c_review21_reset_with_up_w_owed :
  cover property (@(posedge i_clk) reset_falls && (up_w_owed_r != '0));
  c_review22_reset_with_two_up_w_owed :
  cover property (@(posedge i_clk) reset_falls && (up_w_owed_r > COUNT_BITS'(1)));
  c_review23_base_load_beside_reader :
  cover property (@(posedge i_clk) i_cmd_done[CMD_BASE_LOAD] && !cmd_failed[CMD_BASE_LOAD]
                                   && ((i_comp_base_idx == i_cmd_args.base_index)
                                       || (i_dec_base_idx == i_cmd_args.base_index)));
  c_review45_miss_kept_off_served_set :
  cover property (@(posedge i_clk) i_meta_kept_off);

  // Error responses
  c_up_read_slverr :
  cover property (@(posedge i_clk) i_up_rvalid && i_up_rready && (i_up_rresp == RESP_SLVERR));
  c_up_read_decerr :
  cover property (@(posedge i_clk) i_up_rvalid && i_up_rready && (i_up_rresp == RESP_DECERR));
  c_up_write_slverr :
  cover property (@(posedge i_clk) up_b && (i_up_bresp == RESP_SLVERR));
  c_up_write_decerr :
  cover property (@(posedge i_clk) up_b && (i_up_bresp == RESP_DECERR));
  c_apb_slverr :
  cover property (@(posedge i_clk) i_apb_psel && i_apb_penable && i_apb_pready && i_apb_pslverr);
  c_err_fg_read :
  cover property (@(posedge i_clk) err_kinds[ERR_FG_READ]);
  c_err_fg_write :
  cover property (@(posedge i_clk) err_kinds[ERR_FG_WRITE]);
  c_err_fill :
  cover property (@(posedge i_clk) err_kinds[ERR_FILL]);
  c_err_code :
  cover property (@(posedge i_clk) err_kinds[ERR_CODE]);
  c_err_unmatched :
  cover property (@(posedge i_clk) err_kinds[ERR_UNMATCHED]);
  c_err_mig_read :
  cover property (@(posedge i_clk) err_kinds[ERR_MIG_READ]);
  c_err_mig_write :
  cover property (@(posedge i_clk) err_kinds[ERR_MIG_WRITE]);
  c_err_writeback :
  cover property (@(posedge i_clk) err_kinds[ERR_WRITEBACK]);
  c_err_ring :
  cover property (@(posedge i_clk) err_kinds[ERR_RING]);

  // Resets in mid-traffic
  c_reset_up_reads_outstanding :
  cover property (@(posedge i_clk) reset_falls && (up_reads_r != '0));
  c_reset_up_writes_outstanding :
  cover property (@(posedge i_clk) reset_falls && (up_writes_r != '0));
  c_reset_dn_writes_outstanding :
  cover property (@(posedge i_clk) reset_falls && (dn_writes_r != '0));
  c_reset_command_busy :
  cover property (@(posedge i_clk) reset_falls && (i_cmd_busy != '0));
  c_reset_apb_transfer :
  cover property (@(posedge i_clk) reset_falls && i_apb_psel);
  c_reset_one_edge :
  cover property (@(posedge i_clk) first_cycle && rst_n_r2 && reset_in_traffic_r);

  // Accesses in the first cycle after a reset
  c_first_cycle_up_read :
  cover property (@(posedge i_clk) first_cycle && up_ar);
  c_first_cycle_up_write :
  cover property (@(posedge i_clk) first_cycle && up_aw);
  c_first_cycle_apb :
  cover property (@(posedge i_clk) first_cycle && i_apb_psel);
  c_first_cycle_dn_ready :
  cover property (@(posedge i_clk) first_cycle && i_dn_rready && i_dn_bready);

endmodule
