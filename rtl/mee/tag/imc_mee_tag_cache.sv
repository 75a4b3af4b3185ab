// Tag cache

module imc_mee_tag_cache
  import imc_mee_pkg::*;
#(
  parameter int unsigned ENTRIES = 512,
  parameter int unsigned MSHRS   = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input mee_cfg_t i_cfg,
  input logic i_req_valid,
  input tag_req_t i_req,
  output logic o_req_ready,
  output logic o_rsp_valid,
  output tag_rsp_t o_rsp,
  input logic i_rk_req_valid,
  input tag_req_t i_rk_req,
  output logic o_rk_req_ready,
  output logic o_rk_rsp_valid,
  output tag_rsp_t o_rk_rsp,
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  input dn_rd_rsp_t i_dn_rsp,
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_b_valid,
  input dn_b_t i_dn_b,
  input logic i_init_clear,
  input logic i_flush_start,
  output logic o_flush_done,
  output logic o_flush_error,
  output err_rpt_t o_err_rd,
  output err_rpt_t o_err_wr,
  output logic o_evt_miss,
  output logic o_idle
);

  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned SETS = ENTRIES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned ADDR_TAG_W = TAGBLK_W - SET_W;
  localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam int unsigned WB_DEPTH = 8;
  localparam int unsigned WAITS = 2 * MSHRS;
  localparam int unsigned SLOTS = TAGS_PER_BLOCK;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_UP = 0;
  localparam int unsigned PORT_RK = 1;

  typedef logic [TAGBLK_W-1:0] block_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  // Request in the lookup stage
  typedef struct packed {
    logic port;
    req_tag_t tag;
    tag_kind_e kind;
    block_t block;
    logic [SLOT_W-1:0] slot;
    mac_t mac;
  } lookup_t;

  function automatic entry_t entry_of(logic [WAY_W-1:0] way, logic [SET_W-1:0] set);
    return {way, set};
  endfunction


  // Entry state
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] dirty_r;
  logic [ENTRIES-1:0] pending_r;
  logic [ENTRIES-1:0] flush_r;

  // Intake and lookup stage
  logic [PORTS-1:0] port_blocked;
  logic [PORTS-1:0] s1_read_r;
  logic intake_ok;
  logic running_r;
  logic prefer_rk_r;
  logic rk_first;
  logic pick_rk;
  logic accept;
  logic s1_load;
  block_t intake_block;
  tag_req_t chosen;
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_new_r;
  lookup_t intake_r;
  lookup_t s1_held_r;
  lookup_t s1;
  logic s1_stall;
  logic s1_act;
  logic [SET_W-1:0] s1_set;
  logic [SET_W-1:0] intake_set;
  logic [SETS-1:0] s1_set_hot_r;
  logic [ADDR_TAG_W-1:0] s1_addr_tag;
  logic [WAYS-1:0][ADDR_TAG_W-1:0] ram_tags;
  logic [WAYS-1:0][ADDR_TAG_W-1:0] s1_tags;
  logic [WAYS-1:0][ADDR_TAG_W-1:0] s1_tags_held_r;
  logic fwd_valid_r;
  logic [SET_W-1:0] fwd_set_r;
  logic [WAY_W-1:0] fwd_way_r;
  logic [ADDR_TAG_W-1:0] fwd_tag_r;
  logic [WAYS-1:0] fwd_hit_r;
  logic [ADDR_TAG_W-1:0] fwd_prev_tag_r;
  logic [WAYS-1:0] fwd_prev_hit_r;
  logic tag_re;
  logic [SET_W-1:0] tag_raddr;

  // Lookup decisions
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_dirty;
  logic [WAYS-1:0] way_pending;
  logic [WAYS-1:0] way_flush;
  logic alloc_late_r;
  entry_t alloc_late_entry_r;
  logic hit_read;
  logic hit_write;
  logic [WAYS-1:0] way_hit;
  logic hit;
  logic [WAY_W-1:0] hit_way;
  entry_t hit_entry;
  logic is_read;
  logic case_mshr;
  logic case_miss;
  logic mshr_answer;
  logic mshr_wait;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [WAY_W-1:0] victim_ptr_r;
  entry_t victim_entry;
  logic victim_dirty;
  logic miss_ready;
  logic alloc;
  logic evict;

  // Miss registers, waiting reads and write-backs
  logic mshr_match;
  logic [MSHR_W-1:0] mshr_match_index;
  logic mshr_filled;
  logic mshr_error;
  logic [SLOTS-1:0] mshr_merged;
  data_t mshr_data;
  logic mshr_free;
  logic [MSHR_W-1:0] mshr_free_index;
  logic mshr_prepare;
  logic mshr_write;
  logic [MSHR_W-1:0] mshr_write_index;
  logic fill_valid;
  logic [MSHR_W-1:0] fill_index;
  data_t fill_data;
  logic fill_error;
  addr_t fill_addr;
  line_addr_t tag_base_r;
  logic mshr_rd_valid;
  logic [MSHR_W-1:0] mshr_rd_index;
  addr_t mshr_rd_addr;
  logic install_valid;
  logic [MSHR_W-1:0] install_index;
  entry_t install_entry;
  data_t install_data;
  logic install_dirty;
  logic install_error;
  logic [MSHRS-1:0] mshr_busy;
  logic [MSHRS-1:0] mshr_dirty;
  logic [MSHRS-1:0][ENTRY_W-1:0] mshr_entry;
  logic wait_room;
  logic wait_add;
  logic [PORTS-1:0] wait_answer_valid;
  tag_rsp_t [PORTS-1:0] wait_answer;
  logic [PORTS-1:0] wait_take;
  logic wait_empty;
  logic wbq_room;
  logic wbq_room_two;
  logic wbq_space;
  logic wbq_match;
  data_t wbq_data;
  logic wbq_take;
  logic push_match;
  logic copy_found;
  data_t copy_data;
  block_t push_block_r;
  logic push_flush_r;
  logic push_same_r;
  logic [WAYS-1:0] way_same;
  logic flush_same;
  logic wbq_flush_busy;
  logic wbq_flush_fail;
  logic wbq_empty;

  // Answer stage
  logic s2_valid_r;
  logic s2_port_r;
  req_tag_t s2_tag_r;
  logic s2_from_ram_r;
  logic [SLOT_W-1:0] s2_slot_r;
  mac_t s2_mac_r;
  tag_status_e s2_status_r;
  logic s2_push_r;
  tag_rsp_t s2_rsp;
  logic [PORTS-1:0] s2_answer;

  // Data banks, one per tag of a block
  logic [SLOTS-1:0] bank_re;
  logic [SLOTS-1:0] bank_we;
  entry_t bank_raddr;
  entry_t bank_waddr;
  logic [SLOTS-1:0][MAC_W-1:0] bank_wdata;
  logic [SLOTS-1:0][MAC_W-1:0] bank_rdata;
  logic read_all;
  logic read_all_early;
  entry_t read_all_entry;

  // Installation and flush slots
  logic maint_now_r;
  logic maint_install_r;
  logic [MSHR_W-1:0] maint_mshr_r;
  entry_t maint_entry_r;
  logic install_pick;
  logic flush_pick;
  logic maint_next;
  logic flush_active_r;
  logic flush_error_r;
  logic flush_done_r;
  entry_t scan_r;
  logic scan_step;
  logic [SETS-1:0] scan_set_hot_r;
  logic [WAYS-1:0] scan_way_hot_r;
  logic [WAYS-1:0] scan_way_candidate;
  logic flush_candidate;
  logic flush_now;
  block_t flush_block;
  logic fill_fail_r;
  addr_t fill_fail_addr_r;
  err_rpt_t err_rd_r;
  logic evt_miss_r;

  // Choose between the upstream and re-encryption ports
  // A port with a waiting answer pauses while its lookup stage holds a read of its own, so
  // the answer finds a free cycle.
  for (genvar port = 0; port < PORTS; port++) begin : g_block
    assign port_blocked[port] = wait_answer_valid[port] && s1_read_r[port];
  end

  assign rk_first = !port_blocked[PORT_RK] && i_rk_req_valid
                    && (prefer_rk_r || !i_req_valid || port_blocked[PORT_UP]);
  assign intake_ok = running_r && !(s1_valid_r && s1_stall) && !maint_next;
  assign pick_rk = intake_ok && rk_first;
  assign o_req_ready = intake_ok && !port_blocked[PORT_UP] && !pick_rk;
  assign o_rk_req_ready = pick_rk;
  assign accept = (i_req_valid && o_req_ready) || pick_rk;

  // Steer the request by the port choice alone, which equals the grant whenever one is taken,
  // to keep the stall off the request's path
  assign chosen = rk_first ? i_rk_req : i_req;
  assign intake_block = block_t'(chosen.line >> SLOT_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      prefer_rk_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
      if (accept) prefer_rk_r <= !rk_first;
    end
  end

  // The region base changes only while the engine is disabled, so a registered copy serves
  always_ff @(posedge i_clk) begin
    tag_base_r <= i_cfg.tag_base;
  end

  // Lookup stage register, with the port of a read it holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
      s1_read_r  <= '0;
    end else begin
      if (accept) s1_valid_r <= 1'b1;
      else if (s1_act) s1_valid_r <= 1'b0;
      s1_first_r <= accept;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (accept) s1_read_r[port] <= rk_first == 1'(port) && chosen.kind == TAG_READ;
        else if (s1_act) s1_read_r[port] <= 1'b0;
      end
    end
  end

  // The lookup stage loads whenever it is free, with or without a request, and a load that
  // takes no request is left invalid. The request is taken into a register in every cycle and
  // the stage holds its own copy, so the stall reaches one select register instead of the
  // enables of the whole request.
  assign s1_load = !s1_valid_r || !s1_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_new_r <= 1'b0;
    end else begin
      s1_new_r <= s1_load;
    end
  end

  always_ff @(posedge i_clk) begin
    intake_r.port  <= rk_first;
    intake_r.tag   <= chosen.tag;
    intake_r.kind  <= chosen.kind;
    intake_r.block <= intake_block;
    intake_r.slot  <= chosen.line[SLOT_W-1:0];
    intake_r.mac   <= chosen.mac;
    s1_held_r      <= s1;
    s1_set_hot_r   <= SETS'(1) << (s1_load ? intake_set : s1_set);
    s1_tags_held_r <= s1_tags;
  end

  assign s1 = s1_new_r ? intake_r : s1_held_r;

  // Address tags, one RAM per way, read for the request that would be taken or for the flush
  // scan. Only the first cycle of a lookup uses the read.
  assign intake_set = rk_first ? i_rk_req.line[SLOT_W+:SET_W] : i_req.line[SLOT_W+:SET_W];
  assign tag_re = i_req_valid || i_rk_req_valid || flush_pick;
  assign tag_raddr = flush_pick ? scan_r[SET_W-1:0] : intake_set;

  for (genvar way = 0; way < WAYS; way++) begin : g_tag_ram
    imc_ram_1r1w #(
      .WIDTH(ADDR_TAG_W),
      .DEPTH(SETS)
    ) u_tag_ram (
      .i_clk(i_clk),
      .i_re(tag_re),
      .i_raddr(tag_raddr),
      .o_rdata(ram_tags[way]),
      .i_we(fwd_valid_r && fwd_way_r == WAY_W'(way)),
      .i_waddr(fwd_set_r),
      .i_wdata(fwd_tag_r)
    );
  end

  // An allocation writes its tag a cycle late from its register, to keep the stall decision
  // off the RAM's row enables. A lookup's read then misses the last two allocations, so it
  // takes them from their registers, matched with its set at intake. A stalled lookup keeps
  // its own copy.
  assign s1_set = s1.block[SET_W-1:0];
  assign s1_addr_tag = s1.block[TAGBLK_W-1:SET_W];

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (!s1_first_r) begin
        s1_tags[way] = s1_tags_held_r[way];
      end else if (fwd_hit_r[way]) begin
        s1_tags[way] = fwd_tag_r;
      end else if (fwd_prev_hit_r[way]) begin
        s1_tags[way] = fwd_prev_tag_r;
      end else begin
        s1_tags[way] = ram_tags[way];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
      fwd_hit_r <= '0;
      fwd_prev_hit_r <= '0;
    end else begin
      fwd_valid_r <= alloc;
      for (int unsigned way = 0; way < WAYS; way++) begin
        fwd_hit_r[way] <= alloc && victim_way == WAY_W'(way) && s1_set == intake_set;
        fwd_prev_hit_r[way] <= fwd_valid_r && fwd_way_r == WAY_W'(way) && fwd_set_r == intake_set;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      fwd_set_r <= s1_set;
      fwd_way_r <= victim_way;
      fwd_tag_r <= s1_addr_tag;
    end
    fwd_prev_tag_r <= fwd_tag_r;
  end

  // State of the set's ways
  // An allocation reaches the entry state a cycle late to keep the stall decision off the
  // entry decoders. Only the lookup taken in the same cycle can see it there, and its way
  // is marked by the tag forward. The set is also held decoded from intake, because a
  // select by the encoded set reaches every entry and is too slow for the stall decision.
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic taken;

    assign taken = fwd_hit_r[way];
    assign way_valid[way] = |(valid_r[way*SETS+:SETS] & s1_set_hot_r) && !taken;
    assign way_dirty[way] = |(dirty_r[way*SETS+:SETS] & s1_set_hot_r) && !taken;
    assign way_pending[way] = |(pending_r[way*SETS+:SETS] & s1_set_hot_r) || taken;
    assign way_flush[way] = |(flush_r[way*SETS+:SETS] & s1_set_hot_r) && !taken;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_late_r <= 1'b0;
    end else begin
      alloc_late_r <= alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) alloc_late_entry_r <= victim_entry;
  end

  // Hit in the array
  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_hit[way] = way_valid[way] && (s1_tags[way] == s1_addr_tag);
      if (way_hit[way]) begin
        hit = 1'b1;
        hit_way = WAY_W'(way);
      end
    end
  end

  assign hit_entry = entry_of(hit_way, s1_set);

  // Victim: a free way first, else the next way that no fill holds
  always_comb begin
    logic [WAY_W-1:0] way;
    victim_found = 1'b0;
    victim_way   = '0;
    for (int unsigned offset = 0; offset < WAYS; offset++) begin
      way = victim_ptr_r + WAY_W'(offset);
      if (!victim_found && !way_pending[way] && !way_valid[way]) begin
        victim_found = 1'b1;
        victim_way   = way;
      end
    end
    for (int unsigned offset = 0; offset < WAYS; offset++) begin
      way = victim_ptr_r + WAY_W'(offset);
      if (!victim_found && !way_pending[way]) begin
        victim_found = 1'b1;
        victim_way   = way;
      end
    end
  end

  assign victim_entry = entry_of(victim_way, s1_set);
  assign victim_dirty = way_valid[victim_way] && way_dirty[victim_way];

  // Decide the lookup: hit, merge into a miss register, or a new miss
  assign is_read = (s1.kind == TAG_READ);
  assign case_mshr = !hit && mshr_match;
  assign case_miss = !hit && !mshr_match;
  assign mshr_answer = case_mshr && is_read && (mshr_filled || mshr_merged[s1.slot]);
  assign mshr_wait = case_mshr && is_read && !mshr_answer;
  assign miss_ready = mshr_free && victim_found && (!victim_dirty || wbq_space)
                      && (!is_read || copy_found || wait_room);

  assign s1_stall = maint_now_r || (mshr_wait && !wait_room) || (case_miss && !miss_ready);
  assign s1_act = s1_valid_r && !s1_stall;
  assign alloc = s1_act && case_miss;
  assign hit_read = s1_valid_r && !maint_now_r && hit && is_read;
  assign hit_write = s1_valid_r && !maint_now_r && hit && !is_read;
  assign evict = alloc && victim_dirty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_ptr_r <= '0;
    end else if (alloc) begin
      victim_ptr_r <= victim_ptr_r + 1'b1;
    end
  end

  // Miss registers
  // A new miss prepares its register and merges its write before the stall is known, which
  // keeps the stall off the path to the 512-bit buffers. A register that stays free is
  // prepared again when it is taken.
  assign mshr_prepare = s1_valid_r && !maint_now_r && case_miss && mshr_free;
  assign mshr_write = s1_valid_r && !maint_now_r && !is_read && (case_mshr || mshr_prepare);
  assign mshr_write_index = case_mshr ? mshr_match_index : mshr_free_index;
  // Take each fill into a register before it meets the lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= i_dn_rsp_valid && (i_dn_rsp.src == DN_SRC_TAG);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dn_rsp_valid && i_dn_rsp.src == DN_SRC_TAG) begin
      fill_index <= MSHR_W'(i_dn_rsp.tag);
      fill_data  <= i_dn_rsp.data;
      fill_error <= i_dn_rsp.error;
    end
  end

  imc_mee_tag_mshr #(
    .MSHRS  (MSHRS),
    .ENTRY_W(ENTRY_W)
  ) u_mshr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tag_base(tag_base_r),
    .i_lookup_load(s1_load),
    .i_intake_block(intake_block),
    .i_lookup_block(s1.block),
    .o_match(mshr_match),
    .o_match_index(mshr_match_index),
    .o_match_filled(mshr_filled),
    .o_match_error(mshr_error),
    .o_match_merged(mshr_merged),
    .o_match_data(mshr_data),
    .o_free(mshr_free),
    .o_free_index(mshr_free_index),
    .i_prepare(mshr_prepare),
    .i_alloc(alloc),
    .i_alloc_block(s1.block),
    .i_alloc_entry(victim_entry),
    .i_alloc_copy(copy_found),
    .i_alloc_data(copy_data),
    .i_write(mshr_write),
    .i_write_index(mshr_write_index),
    .i_write_slot(s1.slot),
    .i_write_mac(s1.mac),
    .i_fill_valid(fill_valid),
    .i_fill_index(fill_index),
    .i_fill_data(fill_data),
    .i_fill_error(fill_error),
    .o_fill_addr(fill_addr),
    .o_rd_valid(mshr_rd_valid),
    .o_rd_index(mshr_rd_index),
    .o_rd_addr(mshr_rd_addr),
    .i_rd_taken(o_dn_rd_valid && i_dn_rd_ready),
    .o_install_valid(install_valid),
    .o_install_index(install_index),
    .i_install(maint_now_r && maint_install_r),
    .i_install_index(maint_mshr_r),
    .o_install_entry(install_entry),
    .o_install_data(install_data),
    .o_install_dirty(install_dirty),
    .o_install_error(install_error),
    .o_busy(mshr_busy),
    .o_dirty(mshr_dirty),
    .o_entry(mshr_entry)
  );

  // Fill reads
  assign o_dn_rd_valid = mshr_rd_valid;

  always_comb begin
    o_dn_rd = '0;
    o_dn_rd.tag = req_tag_t'(mshr_rd_index);
    o_dn_rd.kind = DN_TAGBLK;
    o_dn_rd.addr = mshr_rd_addr;
  end

  // Reads waiting on a fill
  assign wait_add = s1_act && is_read && ((case_miss && !copy_found) || mshr_wait);

  imc_mee_tag_wait #(
    .WAITS (WAITS),
    .MSHR_W(MSHR_W)
  ) u_wait (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_room(wait_room),
    .i_add(wait_add),
    .i_add_port(s1.port),
    .i_add_mshr(case_mshr ? mshr_match_index : mshr_free_index),
    .i_add_slot(s1.slot),
    .i_add_tag(s1.tag),
    .i_fill_valid(fill_valid),
    .i_fill_index(fill_index),
    .i_fill_data(fill_data),
    .i_fill_error(fill_error),
    .o_answer_valid(wait_answer_valid),
    .o_answer(wait_answer),
    .i_answer_take(wait_take),
    .o_empty(wait_empty)
  );

  // Write-back queue
  // A miss on a block still queued or awaiting its B takes the queued copy instead of reading
  // DRAM. The copy installs dirty, so a write-back that fails is written again later.
  // An eviction or flush read enters the queue with its data in the next cycle, so a lookup
  // in that cycle finds the copy on its way in. One slot stays free for it.
  assign push_match = s2_push_r && push_same_r;
  assign copy_found = push_match || wbq_match;
  assign copy_data  = push_match ? bank_rdata : wbq_data;
  assign wbq_take   = alloc && wbq_match && !push_match;
  assign wbq_space  = s2_push_r ? wbq_room_two : wbq_room;

  always_ff @(posedge i_clk) begin
    if (read_all) begin
      push_block_r <= flush_now ? flush_block : {s1_tags[victim_way], s1_set};
      push_flush_r <= flush_now || i_flush_start || (flush_active_r && way_flush[victim_way]);
      push_same_r  <= flush_now ? flush_same : way_same[victim_way];
    end
  end
  assign flush_block = {ram_tags[maint_entry_r[ENTRY_W-1-:WAY_W]], maint_entry_r[SET_W-1:0]};

  // Compare the pushed block with the lookup of the next cycle while it is chosen, to keep
  // the compare off the copy select. An eviction loads the next lookup from intake, and a
  // flush read stalls the lookup stage, so it keeps its request if it holds one.
  for (genvar way = 0; way < WAYS; way++) begin : g_same
    assign way_same[way] = ({s1_tags[way], s1_set} == intake_block);
  end

  assign flush_same = (flush_block == (s1_valid_r ? s1.block : intake_block));

  imc_mee_tag_wbq #(
    .DEPTH(WB_DEPTH)
  ) u_wbq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tag_base(tag_base_r),
    .o_room(wbq_room),
    .o_room_two(wbq_room_two),
    .i_alloc(s2_push_r),
    .i_alloc_block(push_block_r),
    .i_alloc_flush(push_flush_r),
    .i_alloc_current(!(alloc && push_match)),
    .i_alloc_data(bank_rdata),
    .i_flush_start(i_flush_start),
    .i_lookup_load(s1_load),
    .i_intake_block(intake_block),
    .i_lookup_block(s1.block),
    .o_match(wbq_match),
    .o_match_data(wbq_data),
    .i_take(wbq_take),
    .o_wr_valid(o_dn_wr_valid),
    .o_wr(o_dn_wr),
    .i_wr_ready(i_dn_wr_ready),
    .i_b_valid(i_dn_b_valid),
    .i_b(i_dn_b),
    .o_flush_busy(wbq_flush_busy),
    .o_flush_fail(wbq_flush_fail),
    .o_err(o_err_wr),
    .o_empty(wbq_empty)
  );

  // Data banks: a hit reads or writes one bank, an eviction or flush reads all, an install
  // writes all
  assign read_all = evict || flush_now;
  assign read_all_entry = flush_now ? maint_entry_r : victim_entry;
  assign bank_raddr = read_all_early ? read_all_entry : hit_entry;

  // Read the victim for a dirty miss before its stall is known, which keeps the stall off the
  // bank enables. No one takes the data of a stalled read, and a dirty miss reads no hit.
  assign read_all_early = flush_now || (s1_valid_r && !maint_now_r && case_miss && victim_dirty);
  assign bank_waddr = maint_now_r ? install_entry : hit_entry;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_bank
    assign bank_re[slot] = read_all_early || (hit_read && s1.slot == SLOT_W'(slot));
    assign bank_we[slot] = (maint_now_r && maint_install_r && !install_error)
                           || (hit_write && s1.slot == SLOT_W'(slot));
    assign bank_wdata[slot] = maint_now_r ? install_data[MAC_W*slot+:MAC_W] : s1.mac;

    imc_ram_1r1w #(
      .WIDTH(MAC_W),
      .DEPTH(ENTRIES)
    ) u_bank (
      .i_clk(i_clk),
      .i_re(bank_re[slot]),
      .i_raddr(bank_raddr),
      .o_rdata(bank_rdata[slot]),
      .i_we(bank_we[slot]),
      .i_waddr(bank_waddr),
      .i_wdata(bank_wdata[slot])
    );
  end

  // Answer stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_push_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_act && is_read && (hit || mshr_answer || (case_miss && copy_found));
      s2_push_r  <= read_all;
    end
  end

  // Load the answer fields in every cycle, because only a valid answer reads them, and the
  // stall then reaches no enable here
  always_ff @(posedge i_clk) begin
    s2_port_r <= s1.port;
    s2_tag_r <= s1.tag;
    s2_slot_r <= s1.slot;
    s2_from_ram_r <= hit;
    s2_status_r <= (case_mshr && mshr_error && !mshr_merged[s1.slot]) ? TAG_FAIL_READ : TAG_OK;
    // A hit answers from its bank, so the copy is chosen by the miss registers' match alone
    s2_mac_r <= mshr_match ? mshr_data[MAC_W*s1.slot+:MAC_W] : copy_data[MAC_W*s1.slot+:MAC_W];
  end

  always_comb begin
    s2_rsp.tag = s2_tag_r;
    s2_rsp.status = s2_status_r;
    s2_rsp.mac = s2_from_ram_r ? bank_rdata[s2_slot_r] : s2_mac_r;
    if (s2_status_r != TAG_OK) s2_rsp.mac = '0;
  end

  // Each port answers from the lookup first, else from the waiting reads
  for (genvar port = 0; port < PORTS; port++) begin : g_answer
    assign s2_answer[port] = s2_valid_r && s2_port_r == 1'(port);
    assign wait_take[port] = wait_answer_valid[port] && !s2_answer[port];
  end

  assign o_rsp_valid = s2_answer[PORT_UP] || wait_answer_valid[PORT_UP];
  assign o_rsp = s2_answer[PORT_UP] ? s2_rsp : wait_answer[PORT_UP];
  assign o_rk_rsp_valid = s2_answer[PORT_RK] || wait_answer_valid[PORT_RK];
  assign o_rk_rsp = s2_answer[PORT_RK] ? s2_rsp : wait_answer[PORT_RK];

  // Install a filled block, or write back a flushed entry, in a cycle without a lookup
  assign install_pick = !maint_now_r && install_valid;

  // Find the scanned entry's state by its decoded way and set, because a select by the encoded
  // entry is too slow for the tag RAM's read address
  for (genvar way = 0; way < WAYS; way++) begin : g_scan
    assign scan_way_candidate[way] = scan_way_hot_r[way]
        && |(flush_r[way*SETS+:SETS] & valid_r[way*SETS+:SETS] & dirty_r[way*SETS+:SETS]
             & scan_set_hot_r);
  end

  assign flush_candidate = flush_active_r && |scan_way_candidate
                           && !(alloc_late_r && alloc_late_entry_r == scan_r);
  assign flush_pick = !maint_now_r && !install_valid && flush_candidate;
  assign maint_next = install_pick || flush_pick;
  assign flush_now = maint_now_r && !maint_install_r && valid_r[maint_entry_r]
                     && dirty_r[maint_entry_r] && wbq_space
                     && !(alloc_late_r && alloc_late_entry_r == maint_entry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_now_r <= 1'b0;
      maint_install_r <= 1'b0;
    end else begin
      maint_now_r <= maint_next;
      maint_install_r <= install_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (install_pick) maint_mshr_r <= install_index;
    if (flush_pick) maint_entry_r <= scan_r;
  end

  // Entry state
  // FLUSH takes every dirty entry, and every fill that will install dirty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      valid_r   <= '0;
      dirty_r   <= '0;
      pending_r <= '0;
      flush_r   <= '0;
    end else begin
      if (i_flush_start) begin
        flush_r <= valid_r & dirty_r;
        for (int unsigned index = 0; index < MSHRS; index++) begin
          if (mshr_dirty[index]) flush_r[mshr_entry[index]] <= 1'b1;
        end
      end
      if (hit_write) dirty_r[hit_entry] <= 1'b1;
      if (alloc_late_r) begin
        valid_r[alloc_late_entry_r]   <= 1'b0;
        dirty_r[alloc_late_entry_r]   <= 1'b0;
        pending_r[alloc_late_entry_r] <= 1'b1;
        flush_r[alloc_late_entry_r]   <= 1'b0;
      end
      if (maint_now_r && maint_install_r) begin
        valid_r[install_entry]   <= !install_error;
        dirty_r[install_entry]   <= !install_error && install_dirty;
        pending_r[install_entry] <= 1'b0;
        if (install_error || !install_dirty) flush_r[install_entry] <= 1'b0;
      end
      if (flush_now) begin
        dirty_r[maint_entry_r] <= 1'b0;
        flush_r[maint_entry_r] <= 1'b0;
      end
    end
  end

  // Flush scan, completion and error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear) begin
      flush_active_r <= 1'b0;
      flush_error_r <= 1'b0;
      flush_done_r <= 1'b0;
      scan_r <= '0;
    end else begin
      flush_done_r <= 1'b0;
      if (i_flush_start) begin
        flush_active_r <= 1'b1;
        flush_error_r <= 1'b0;
        scan_r <= '0;
      end else if (flush_active_r) begin
        if (wbq_flush_fail) flush_error_r <= 1'b1;
        if (flush_r == '0 && !wbq_flush_busy && !wbq_flush_fail && !(s2_push_r && push_flush_r))
        begin
          flush_active_r <= 1'b0;
          flush_done_r   <= 1'b1;
        end
        if (scan_step) scan_r <= scan_r + 1'b1;
      end
    end
  end

  assign scan_step = (maint_now_r && !maint_install_r)
                     || (!maint_now_r && !install_valid && !flush_candidate);

  // Decoded copy of the scan position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_clear || i_flush_start) begin
      scan_set_hot_r <= SETS'(1);
      scan_way_hot_r <= WAYS'(1);
    end else if (flush_active_r && scan_step) begin
      scan_set_hot_r <= {scan_set_hot_r[SETS-2:0], scan_set_hot_r[SETS-1]};
      if (scan_set_hot_r[SETS-1])
        scan_way_hot_r <= {scan_way_hot_r[WAYS-2:0], scan_way_hot_r[WAYS-1]};
    end
  end

  assign o_flush_done  = flush_done_r;
  assign o_flush_error = flush_error_r;

  // Reports and events
  // A failed fill reports a cycle after its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_fail_r <= 1'b0;
      err_rd_r <= '0;
      evt_miss_r <= 1'b0;
    end else begin
      fill_fail_r <= fill_valid && fill_error;
      err_rd_r.valid <= fill_fail_r;
      err_rd_r.kind <= ERR_READ;
      err_rd_r.addr <= fill_fail_addr_r;
      evt_miss_r <= s1_act && !hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_valid) fill_fail_addr_r <= fill_addr;
  end

  assign o_err_rd = err_rd_r;
  assign o_evt_miss = evt_miss_r;
  assign o_idle = !s1_valid_r && !s2_valid_r && !s2_push_r && !maint_now_r && (mshr_busy == '0)
                  && wait_empty && wbq_empty && !flush_active_r && !flush_done_r;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_dn_rsp.hash, i_dn_rsp.tag};

`ifndef SYNTHESIS
  // verilog_format: off
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_req_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_req_valid && !o_req_ready |=> i_req_valid && $stable(i_req))
    else $error("tag request changed while waiting");
  a_rk_req_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rk_req_valid && !o_rk_req_ready |=> i_rk_req_valid && $stable(i_rk_req))
    else $error("re-encryption tag request changed while waiting");
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_req_ready && o_rk_req_ready))
    else $error("both tag ports granted");
  a_rd_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_rd_valid && !i_dn_rd_ready |=> o_dn_rd_valid && $stable(o_dn_rd))
    else $error("fill read changed while waiting");
  a_set_hot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> s1_set_hot_r == SETS'(1) << s1_set)
    else $error("decoded lookup set differs from its index");
  a_taken_late: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> fwd_hit_r == ({WAYS{alloc_late_r && alloc_late_entry_r[SET_W-1:0] == s1_set}}
                                 & (WAYS'(1) << alloc_late_entry_r[ENTRY_W-1-:WAY_W])))
    else $error("late allocation marked in the wrong way of the lookup's set");
  a_push_same: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_push_r && s1_valid_r |-> push_same_r == (push_block_r == s1.block))
    else $error("pushed block match differs from the lookup");
  a_read_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_read_r == ({PORTS{s1_valid_r && s1.kind == TAG_READ}} & (PORTS'(1) << s1.port)))
    else $error("port of the lookup's read differs from the lookup");
  a_scan_hot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_set_hot_r == SETS'(1) << scan_r[SET_W-1:0]
    && scan_way_hot_r == WAYS'(1) << scan_r[ENTRY_W-1-:WAY_W])
    else $error("decoded scan position differs from its index");
  a_one_hit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> $onehot0(way_hit))
    else $error("tag block present in two ways");
  a_hit_not_missing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && hit |-> !mshr_match)
    else $error("tag block both present and missing");
  a_pending_not_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pending_r & valid_r) == '0)
    else $error("entry both valid and awaiting its fill");
  a_dirty_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dirty_r & ~valid_r) == '0)
    else $error("dirty entry that is not valid");
  a_maint_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_now_r |-> !s1_act)
    else $error("install or flush slot shared with a lookup");
  a_install_pending: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_now_r && maint_install_r |-> pending_r[install_entry])
    else $error("install into an entry that awaits no fill");
  // verilog_format: on
`endif

endmodule
