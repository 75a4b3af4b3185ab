// Migration and compaction engine

module imc_mig
  import imc_pkg::*;
  import imc_mig_pkg::*;
#(
  parameter int unsigned REGIONS   = 8,
  parameter int unsigned PAGE_BITS = 24
) (
  input logic i_clk,
  input logic i_rst_n,
  // Only some configuration fields and command arguments concern page operations
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t i_cfg,
  input cmd_args_t i_cmd_args,
  /* verilator lint_on UNUSEDSIGNAL */
  input region_t [REGIONS-1:0] i_active_regions,

  // Commands
  input  logic i_init_start,
  output logic o_init_busy,
  output logic o_init_done,
  output logic o_init_error,
  input  logic i_walk_start,
  output logic o_walk_busy,
  output logic o_walk_done,
  output logic o_walk_error,
  input  logic i_commit_start,
  output logic o_commit_busy,
  output logic o_commit_done,
  output logic o_commit_error,
  input  logic i_page_op_start,
  output logic o_page_op_busy,
  output logic o_page_op_done,
  output logic o_page_op_error,

  // Requests from the metadata cache
  input logic i_unpack_valid,
  input page_t i_unpack_page,
  output logic o_unpack_ready,
  input logic i_evict_valid,
  input page_t i_evict_page,
  input header_t i_evict_header,
  input logic [15:0] i_evict_access,
  input logic i_hot_valid,
  input page_t i_hot_page,

  // Page locks
  output logic   o_lock_req_valid,
  output logic   o_lock_req_slot,
  output page_t  o_lock_req_page,
  input  logic   i_lock_req_ready,
  input  logic   i_lock_gnt_valid,
  input  logic   i_lock_gnt_error,
  input  logic   i_lock_gnt_slot,
  input  entry_t i_lock_gnt_entry,
  output logic   o_unlock_valid,
  output logic   o_unlock_slot,
  output page_t  o_unlock_page,
  output logic   o_unlock_write,
  output entry_t o_unlock_entry,
  input  logic   i_unlock_ready,
  output logic   o_inval_req,
  input  logic   i_inval_done,

  // Chunk allocator
  output logic o_claim_valid,
  output logic [COUNT_W-1:0] o_claim_count,
  output logic [COUNT_W-1:0] o_claim_present,
  output logic o_claim_full,
  input logic i_claim_gnt,
  output logic o_take,
  input logic i_take_valid,
  input chunk_t i_take_chunk,
  output logic o_release_valid,
  output logic [COUNT_W-1:0] o_release_count,
  output logic o_free_valid,
  output chunk_t o_free_chunk,
  input logic i_free_ready,

  // Compressor
  output logic o_comp_valid,
  output comp_req_t o_comp,
  input logic i_comp_ready,
  input logic i_comp_rsp_valid,
  input comp_rsp_t i_comp_rsp,
  output logic o_comp_rsp_ready,

  // Downstream
  output logic o_ar_valid,
  output dn_ar_t o_ar,
  input logic i_ar_ready,
  input logic [1:0] i_r_valid,
  input id_t [1:0] i_r_id,
  input data_t [1:0] i_r_data,
  input logic [1:0] i_r_error,
  output logic o_w_valid,
  output dn_w_t o_w,
  input logic i_w_ready,
  input logic i_b_valid,
  input dn_b_t i_b,

  // Reports
  output err_report_t o_err,
  output logic o_unpack,
  output logic o_pack,
  output logic o_repack,

  // Base lines
  input logic [63:0] i_base_usable,
  input logic [63:0] i_base_retiring,
  input logic i_base_loaded,
  output logic o_ref_inc_valid,
  output logic [BASE_IDX_W-1:0] o_ref_inc_idx,
  output logic [1:0] o_ref_dec_valid,
  output logic [1:0][BASE_IDX_W-1:0] o_ref_dec_idx
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned POLICY_DEPTH = 8;

  // Slot signals
  logic [SLOTS-1:0] slot_start;
  mig_req_t start_req;
  logic [SLOTS-1:0] slot_merge_full;
  logic [SLOTS-1:0] slot_merge_cmd;
  logic [SLOTS-1:0] slot_merge_walk;
  logic [SLOTS-1:0] slot_active;
  logic [SLOTS-1:0] slot_mergeable;
  mig_req_t [SLOTS-1:0] slot_req;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0] slot_refused;
  logic visit_refused;
  logic [SLOTS-1:0] slot_unpacked;
  logic [SLOTS-1:0] slot_packed;
  logic [SLOTS-1:0] slot_repacked;
  logic [SLOTS-1:0] slot_region_valid;
  region_info_t [SLOTS-1:0] slot_region;
  logic [SLOTS-1:0] slot_claim_req;
  logic [SLOTS-1:0] slot_claim_turn;
  logic [SLOTS-1:0] slot_claim_gnt;
  logic [SLOTS-1:0] slot_claim_valid;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_claim_count;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_claim_present;
  logic [SLOTS-1:0] slot_claim_full;
  logic [SLOTS-1:0] slot_unpack_wait;
  logic [SLOTS-1:0] claim_full;
  logic [SLOTS-1:0] slot_take;
  logic [SLOTS-1:0] slot_take_gnt;
  logic [SLOTS-1:0] slot_release_valid;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_release_count;
  logic [SLOTS-1:0] slot_release_gnt;
  logic [SLOTS-1:0] slot_lock_req;
  logic [SLOTS-1:0] slot_lock_ready;
  logic [SLOTS-1:0] slot_lock_gnt;
  logic [SLOTS-1:0] slot_unlock_valid;
  logic [SLOTS-1:0] slot_unlock_write;
  entry_t [SLOTS-1:0] slot_unlock_entry;
  logic [SLOTS-1:0] slot_unlock_ready;
  logic [SLOTS-1:0] slot_ar_valid;
  dn_ar_t [SLOTS-1:0] slot_ar;
  logic [SLOTS-1:0] slot_ar_ready;
  logic [SLOTS-1:0][READ_ID_W-1:0] slot_next_id;
  logic [SLOTS-1:0] slot_taken;
  logic [READ_ID_W-1:0] ret_id;
  logic [SLOTS-1:0] slot_ret_pack;
  logic [SLOTS-1:0] slot_code_err;
  logic [SLOTS-1:0] slot_code_taken;
  line_t [SLOTS-1:0] slot_ret_line;
  addr_t [SLOTS-1:0] slot_ret_addr;
  logic [SLOTS-1:0] slot_ret_write;
  logic [SLOTS-1:0] slot_ret_comp;
  logic [SLOTS-1:0] slot_ret_drop;
  logic [SLOTS-1:0] slot_base_valid;
  logic [SLOTS-1:0][BASE_IDX_W-1:0] slot_base_idx;
  logic [SLOTS-1:0] slot_rsp_valid;
  mig_rsp_t rsp;
  logic [SLOTS-1:0] slot_rsp_ready;
  logic [SLOTS-1:0] slot_zero_valid;
  addr_t [SLOTS-1:0] slot_zero_addr;
  logic [SLOTS-1:0] slot_zero_ready;
  logic [SLOTS-1:0] slot_blk_valid;
  addr_t [SLOTS-1:0] slot_blk_addr;
  data_t [SLOTS-1:0] slot_blk_data;
  strb_t [SLOTS-1:0] slot_blk_strb;
  logic [SLOTS-1:0] slot_blk_ready;
  logic [SLOTS-1:0] slot_b_valid;
  logic b_error;
  line_t [SLOTS-1:0] slot_b_line;
  logic [SLOTS-1:0] slot_free_valid;
  chunk_t [SLOTS-1:0] slot_free_chunk;
  logic [SLOTS-1:0] slot_free_ready;

  // Region table copies
  region_t [REGIONS-1:0] previous_r;
  region_span_t [REGIONS-1:0] span_r;

  // Base references of each slot
  logic [SLOTS-1:0] slot_ref_inc;
  logic [SLOTS-1:0][BASE_IDX_W-1:0] slot_ref_inc_idx;
  logic [SLOTS-1:0][1:0] slot_ref_dec;
  logic [SLOTS-1:0][1:0][BASE_IDX_W-1:0] slot_ref_dec_idx;

  // Request queue
  logic queue_empty;
  logic op_taken;
  logic walk_taken;

  // Policy queue
  logic policy_valid;
  logic policy_live;
  // The region of a policy request matters only inside the policy queue
  /* verilator lint_off UNUSEDSIGNAL */
  policy_req_t policy_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic policy_pop;

  // Walker
  logic walk_busy;
  logic walk_valid;
  page_t walk_page;
  logic walk_pending;
  logic discard_valid;
  logic [MAX_REGIONS-1:0] discard_mask;

  // Commands
  logic op_pending_r;
  logic op_busy_r;
  page_t op_page_r;
  logic [2:0] op_kind_r;
  logic op_done_r;
  logic op_error_r;
  logic op_refuse;
  logic init_error_r;
  logic engine_idle;
  logic init_start;
  logic init_busy;
  logic init_w_valid;
  addr_t init_w_addr;
  logic init_w_ready;
  logic init_b_valid;
  logic init_err_valid;
  addr_t init_err_addr;

  // Completion counts
  logic [1:0] unpack_count_r;
  logic [1:0] pack_count_r;
  logic [1:0] repack_count_r;

  // Keep the previous active table for commits, and the end page of every region
  // a cycle ahead of the range compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_r <= '0;
      span_r <= '0;
    end else begin
      previous_r <= i_active_regions;
      for (int region = 0; region < REGIONS; region++) begin
        span_r[region].first <= i_active_regions[region].first;
        span_r[region].last <= {1'b0, i_active_regions[region].first}
                               + {1'b0, i_active_regions[region].count};
        span_r[region].mode <= i_active_regions[region].mode;
        span_r[region].base_enable <= i_active_regions[region].base_enable;
        span_r[region].base_idx <= i_active_regions[region].base_idx;
      end
    end
  end


  // Request queue, ahead of the policy requests
  imc_mig_queue #(
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hold(init_busy),
    .i_unpack_valid(i_unpack_valid),
    .i_unpack_page(i_unpack_page),
    .o_unpack_ready(o_unpack_ready),
    .i_op_valid(op_pending_r),
    .i_op_page(op_page_r),
    .i_op_kind(op_kind_r),
    .o_op_taken(op_taken),
    .i_walk_valid(walk_valid),
    .i_walk_page(walk_page),
    .o_walk_taken(walk_taken),
    .i_policy_valid(policy_valid),
    .i_policy_live(policy_live),
    .i_policy_req(policy_req),
    .o_policy_pop(policy_pop),
    .i_slot_active(slot_active),
    .i_slot_mergeable(slot_mergeable),
    .i_slot_claim_wait(slot_claim_req & ~claim_full),
    .i_slot_req(slot_req),
    .i_written_valid(o_unlock_valid && i_unlock_ready && o_unlock_write),
    .i_written_page(o_unlock_page),
    .o_unpack_wait(slot_unpack_wait),
    .o_start(slot_start),
    .o_start_req(start_req),
    .o_merge_full(slot_merge_full),
    .o_merge_cmd(slot_merge_cmd),
    .o_merge_walk(slot_merge_walk),
    .o_empty(queue_empty),
    .o_walk_pending(walk_pending)
  );

  // A slot whose page a write's unpack waits for claims as that unpack does
  assign claim_full = slot_claim_full | slot_unpack_wait;

  // Policy requests from hot and evicted pages
  imc_mig_policy #(
    .REGIONS(REGIONS),
    .DEPTH  (POLICY_DEPTH)
  ) u_policy (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(init_start),
    .i_table(span_r),
    .i_cold_threshold(i_cfg.cold_threshold),
    .i_dead_threshold(i_cfg.dead_threshold),
    .i_hot_valid(i_hot_valid),
    .i_hot_page(i_hot_page),
    .i_evict_valid(i_evict_valid),
    .i_evict_page(i_evict_page),
    .i_evict_header(i_evict_header),
    .i_evict_access(i_evict_access),
    .i_discard_valid(discard_valid),
    .i_discard_mask(discard_mask),
    .o_valid(policy_valid),
    .o_live(policy_live),
    .o_req(policy_req),
    .i_pop(policy_pop)
  );

  // Region walks for REGION_COMMIT and WALK
  imc_mig_walker #(
    .REGIONS  (REGIONS),
    .PAGE_BITS(PAGE_BITS)
  ) u_walker (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_page_count(i_cfg.page_count),
    .i_commit_start(i_commit_start),
    .i_walk_start(i_walk_start),
    .i_walk_first(i_cmd_args.walk_first),
    .i_walk_count(i_cmd_args.walk_count),
    .o_busy(walk_busy),
    .o_commit_done(o_commit_done),
    .o_commit_error(o_commit_error),
    .o_walk_done(o_walk_done),
    .o_walk_error(o_walk_error),
    .i_previous(previous_r),
    .i_active(i_active_regions),
    .o_discard_valid(discard_valid),
    .o_discard_mask(discard_mask),
    .o_valid(walk_valid),
    .o_page(walk_page),
    .i_accept(walk_taken),
    .i_pending(walk_pending),
    .i_refused(visit_refused)
  );

  // A visit whose lock was refused turns the walk's completion into an error
  always_comb begin
    visit_refused = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_done[slot] && slot_refused[slot] && slot_req[slot].walk) visit_refused = 1'b1;
    end
  end

  // Either command keeps both busy, so the register block refuses each during a walk
  assign o_walk_busy = walk_busy;
  assign o_commit_busy = walk_busy;

  // PAGE_OP takes one page at a time
  assign op_refuse = op_busy_r || init_busy || !kind_supported(
      i_cmd_args.op_kind
  ) || (32'(i_cmd_args.op_page) >= i_cfg.page_count) ||
      ((33'(i_cmd_args.op_page) >> PAGE_BITS) != '0);

  assign engine_idle = (slot_active == '0) && queue_empty && !op_busy_r && !init_busy && !walk_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_pending_r <= 1'b0;
      op_busy_r <= 1'b0;
      op_page_r <= '0;
      op_kind_r <= '0;
      op_done_r <= 1'b0;
      op_error_r <= 1'b0;
      init_error_r <= 1'b0;
    end else begin
      op_done_r <= 1'b0;
      op_error_r <= 1'b0;
      init_error_r <= 1'b0;
      if (i_page_op_start) begin
        if (op_refuse) begin
          op_error_r <= 1'b1;
        end else begin
          op_pending_r <= 1'b1;
          op_busy_r <= 1'b1;
          op_page_r <= i_cmd_args.op_page;
          op_kind_r <= i_cmd_args.op_kind;
        end
      end else if (op_taken) begin
        op_pending_r <= 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_done[slot] && slot_req[slot].cmd) begin
          op_busy_r  <= 1'b0;
          op_done_r  <= !slot_refused[slot];
          op_error_r <= slot_refused[slot];
        end
      end
      if (i_init_start && (i_cfg.enable || i_base_loaded || !engine_idle)) init_error_r <= 1'b1;
    end
  end

  assign o_page_op_busy = op_busy_r;
  assign o_page_op_done = op_done_r;
  assign o_page_op_error = op_error_r;

  // INIT runs alone, while the block is disabled and holds no base line, and drops queued
  // policy requests
  assign init_start = i_init_start && !i_cfg.enable && !i_base_loaded && engine_idle;

  imc_mig_init u_init (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(init_start),
    .i_meta_base(i_cfg.meta_base),
    .i_first(i_cmd_args.init_first),
    .i_count(i_cmd_args.init_count),
    .o_busy(init_busy),
    .o_done(o_init_done),
    .o_inval_req(o_inval_req),
    .i_inval_done(i_inval_done),
    .o_w_valid(init_w_valid),
    .o_w_addr(init_w_addr),
    .i_w_ready(init_w_ready),
    .i_b_valid(init_b_valid),
    .i_b_error(b_error),
    .o_err_valid(init_err_valid),
    .o_err_addr(init_err_addr)
  );

  assign o_init_busy  = init_busy;
  assign o_init_error = init_error_r;

  // Operation slots, each with the region of its page
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    imc_mig_region #(
      .REGIONS  (REGIONS),
      .PAYLOAD_W(1)
    ) u_region (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(slot_start[slot]),
      .i_table(span_r),
      .i_valid(slot_active[slot]),
      .i_page(slot_req[slot].page),
      .i_payload(1'b0),
      .o_valid(slot_region_valid[slot]),
      // Page and payload are the slot's own
      /* verilator lint_off PINCONNECTEMPTY */
      .o_page(),
      .o_payload(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_info(slot_region[slot])
    );

    imc_mig_slot #(
      .SLOT(1'(slot))
    ) u_slot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(slot_start[slot]),
      .i_req(start_req),
      .i_merge_full(slot_merge_full[slot]),
      .i_merge_cmd(slot_merge_cmd[slot]),
      .i_merge_walk(slot_merge_walk[slot]),
      .o_active(slot_active[slot]),
      .o_mergeable(slot_mergeable[slot]),
      .o_req(slot_req[slot]),
      .o_done(slot_done[slot]),
      .o_refused(slot_refused[slot]),
      .o_unpacked(slot_unpacked[slot]),
      .o_packed(slot_packed[slot]),
      .o_repacked(slot_repacked[slot]),
      .i_region_valid(slot_region_valid[slot]),
      .i_region(slot_region[slot]),
      .i_base_usable(i_base_usable),
      .i_base_retiring(i_base_retiring),
      .o_ref_inc_valid(slot_ref_inc[slot]),
      .o_ref_inc_idx(slot_ref_inc_idx[slot]),
      .o_ref_dec_valid(slot_ref_dec[slot]),
      .o_ref_dec_idx(slot_ref_dec_idx[slot]),
      .o_claim_req(slot_claim_req[slot]),
      .i_claim_turn(slot_claim_turn[slot]),
      .o_claim_valid(slot_claim_valid[slot]),
      .o_claim_count(slot_claim_count[slot]),
      .o_claim_present(slot_claim_present[slot]),
      .o_claim_full(slot_claim_full[slot]),
      .i_claim_gnt(slot_claim_gnt[slot]),
      .o_take(slot_take[slot]),
      .i_take_gnt(slot_take_gnt[slot]),
      .i_take_chunk(i_take_chunk),
      .o_release_valid(slot_release_valid[slot]),
      .o_release_count(slot_release_count[slot]),
      .i_release_gnt(slot_release_gnt[slot]),
      .o_lock_req_valid(slot_lock_req[slot]),
      .i_lock_req_ready(slot_lock_ready[slot]),
      .i_lock_gnt_valid(slot_lock_gnt[slot]),
      .i_lock_gnt_error(i_lock_gnt_error),
      .i_lock_gnt_entry(i_lock_gnt_entry),
      .o_unlock_valid(slot_unlock_valid[slot]),
      .o_unlock_write(slot_unlock_write[slot]),
      .o_unlock_entry(slot_unlock_entry[slot]),
      .i_unlock_ready(slot_unlock_ready[slot]),
      .o_ar_valid(slot_ar_valid[slot]),
      .o_ar(slot_ar[slot]),
      .i_ar_ready(slot_ar_ready[slot]),
      .o_next_id(slot_next_id[slot]),
      .i_taken(slot_taken[slot]),
      .i_ret_id(ret_id),
      .o_ret_pack(slot_ret_pack[slot]),
      .o_ret_line(slot_ret_line[slot]),
      .o_ret_addr(slot_ret_addr[slot]),
      .i_ret_write(slot_ret_write[slot]),
      .i_ret_comp(slot_ret_comp[slot]),
      .i_ret_drop(slot_ret_drop[slot]),
      .o_base_valid(slot_base_valid[slot]),
      .o_base_idx(slot_base_idx[slot]),
      .i_rsp_valid(slot_rsp_valid[slot]),
      .i_rsp(rsp),
      .o_rsp_ready(slot_rsp_ready[slot]),
      .o_zero_valid(slot_zero_valid[slot]),
      .o_zero_addr(slot_zero_addr[slot]),
      .i_zero_ready(slot_zero_ready[slot]),
      .o_blk_valid(slot_blk_valid[slot]),
      .o_blk_addr(slot_blk_addr[slot]),
      .o_blk_data(slot_blk_data[slot]),
      .o_blk_strb(slot_blk_strb[slot]),
      .i_blk_ready(slot_blk_ready[slot]),
      .i_b_valid(slot_b_valid[slot]),
      .i_b_error(b_error),
      .o_b_line(slot_b_line[slot]),
      .o_free_valid(slot_free_valid[slot]),
      .o_free_chunk(slot_free_chunk[slot]),
      .i_free_ready(slot_free_ready[slot]),
      .o_code_err(slot_code_err[slot]),
      .i_code_err_taken(slot_code_taken[slot])
    );
  end

  // Shared allocator, lock, unlock and free ports
  imc_mig_arbiter u_arbiter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_slot_req(slot_req),
    .i_slot_claim_req(slot_claim_req),
    .i_slot_claim_valid(slot_claim_valid),
    .i_slot_claim_count(slot_claim_count),
    .i_slot_claim_present(slot_claim_present),
    .i_slot_claim_full(claim_full),
    .o_slot_claim_turn(slot_claim_turn),
    .o_slot_claim_gnt(slot_claim_gnt),
    .i_slot_take(slot_take),
    .o_slot_take_gnt(slot_take_gnt),
    .i_slot_release_valid(slot_release_valid),
    .i_slot_release_count(slot_release_count),
    .o_slot_release_gnt(slot_release_gnt),
    .o_claim_valid(o_claim_valid),
    .o_claim_count(o_claim_count),
    .o_claim_present(o_claim_present),
    .o_claim_full(o_claim_full),
    .i_claim_gnt(i_claim_gnt),
    .o_take(o_take),
    .i_take_valid(i_take_valid),
    .o_release_valid(o_release_valid),
    .o_release_count(o_release_count),
    .i_slot_lock_req(slot_lock_req),
    .o_slot_lock_ready(slot_lock_ready),
    .o_slot_lock_gnt(slot_lock_gnt),
    .i_slot_unlock_valid(slot_unlock_valid),
    .i_slot_unlock_write(slot_unlock_write),
    .i_slot_unlock_entry(slot_unlock_entry),
    .o_slot_unlock_ready(slot_unlock_ready),
    .o_lock_req_valid(o_lock_req_valid),
    .o_lock_req_slot(o_lock_req_slot),
    .o_lock_req_page(o_lock_req_page),
    .i_lock_req_ready(i_lock_req_ready),
    .i_lock_gnt_valid(i_lock_gnt_valid),
    .i_lock_gnt_slot(i_lock_gnt_slot),
    .o_unlock_valid(o_unlock_valid),
    .o_unlock_slot(o_unlock_slot),
    .o_unlock_page(o_unlock_page),
    .o_unlock_write(o_unlock_write),
    .o_unlock_entry(o_unlock_entry),
    .i_unlock_ready(i_unlock_ready),
    .i_slot_free_valid(slot_free_valid),
    .i_slot_free_chunk(slot_free_chunk),
    .o_slot_free_ready(slot_free_ready),
    .o_free_valid(o_free_valid),
    .o_free_chunk(o_free_chunk),
    .i_free_ready(i_free_ready),
    .i_slot_ref_inc(slot_ref_inc),
    .i_slot_ref_inc_idx(slot_ref_inc_idx),
    .i_slot_ref_dec(slot_ref_dec),
    .i_slot_ref_dec_idx(slot_ref_dec_idx),
    .o_ref_inc_valid(o_ref_inc_valid),
    .o_ref_inc_idx(o_ref_inc_idx),
    .o_ref_dec_valid(o_ref_dec_valid),
    .o_ref_dec_idx(o_ref_dec_idx)
  );

  // Downstream reads and writes, compressor traffic and error reports
  imc_mig_lines u_lines (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_busy(init_busy),
    .i_slot_req(slot_req),
    .i_slot_base_valid(slot_base_valid),
    .i_slot_base_idx(slot_base_idx),
    .i_slot_ar_valid(slot_ar_valid),
    .i_slot_ar(slot_ar),
    .o_slot_ar_ready(slot_ar_ready),
    .o_ar_valid(o_ar_valid),
    .o_ar(o_ar),
    .i_ar_ready(i_ar_ready),
    .i_r_valid(i_r_valid),
    .i_r_id(i_r_id),
    .i_r_data(i_r_data),
    .i_r_error(i_r_error),
    .i_slot_next_id(slot_next_id),
    .o_slot_taken(slot_taken),
    .o_ret_id(ret_id),
    .i_slot_ret_pack(slot_ret_pack),
    .i_slot_ret_line(slot_ret_line),
    .i_slot_ret_addr(slot_ret_addr),
    .i_slot_code_err(slot_code_err),
    .o_slot_code_taken(slot_code_taken),
    .o_slot_ret_write(slot_ret_write),
    .o_slot_ret_comp(slot_ret_comp),
    .o_slot_ret_drop(slot_ret_drop),
    .o_comp_valid(o_comp_valid),
    .o_comp(o_comp),
    .i_comp_ready(i_comp_ready),
    .i_comp_rsp_valid(i_comp_rsp_valid),
    .i_comp_rsp(i_comp_rsp),
    .o_comp_rsp_ready(o_comp_rsp_ready),
    .o_slot_rsp_valid(slot_rsp_valid),
    .o_rsp(rsp),
    .i_slot_rsp_ready(slot_rsp_ready),
    .i_init_w_valid(init_w_valid),
    .i_init_w_addr(init_w_addr),
    .o_init_w_ready(init_w_ready),
    .i_slot_zero_valid(slot_zero_valid),
    .i_slot_zero_addr(slot_zero_addr),
    .o_slot_zero_ready(slot_zero_ready),
    .i_slot_blk_valid(slot_blk_valid),
    .i_slot_blk_addr(slot_blk_addr),
    .i_slot_blk_data(slot_blk_data),
    .i_slot_blk_strb(slot_blk_strb),
    .o_slot_blk_ready(slot_blk_ready),
    .o_w_valid(o_w_valid),
    .o_w(o_w),
    .i_w_ready(i_w_ready),
    .i_b_valid(i_b_valid),
    .i_b(i_b),
    .o_init_b_valid(init_b_valid),
    .o_slot_b_valid(slot_b_valid),
    .o_b_error(b_error),
    .i_slot_b_line(slot_b_line),
    .i_init_err_valid(init_err_valid),
    .i_init_err_addr(init_err_addr),
    .o_err(o_err)
  );

  // Count completions one a cycle, since both slots can finish together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unpack_count_r <= '0;
      pack_count_r   <= '0;
      repack_count_r <= '0;
    end else begin
      unpack_count_r <= unpack_count_r + 2'(slot_unpacked[0]) + 2'(slot_unpacked[1]) - 2'(o_unpack);
      pack_count_r <= pack_count_r + 2'(slot_packed[0]) + 2'(slot_packed[1]) - 2'(o_pack);
      repack_count_r <= repack_count_r + 2'(slot_repacked[0]) + 2'(slot_repacked[1]) - 2'(o_repack);
    end
  end

  assign o_unpack = (unpack_count_r != '0);
  assign o_pack   = (pack_count_r != '0);
  assign o_repack = (repack_count_r != '0);

`ifndef SYNTHESIS
  a_one_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_active == '1 |-> slot_req[0].page != slot_req[1].page)
  else $error("both slots work on one page");
  a_init_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_start |-> !i_base_loaded)
  else $error("INIT started with a base line loaded");
  a_start_outside_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_start != '0 |-> !init_busy)
  else $error("page operation started during INIT");
`endif

endmodule
