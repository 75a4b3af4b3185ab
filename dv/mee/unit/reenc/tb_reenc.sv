// Page re-encryption testbench

module tb_reenc;
  import imc_mee_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned TARGET_CYCLES = 600;
  localparam int unsigned WAIT_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n;
  mee_cfg_t cfg;
  logic init_busy;
  logic init_done;
  logic init_error;
  logic init_clear;
  logic flush_busy;
  logic flush_done;
  logic flush_error;
  logic ctr_flush_start;
  logic tag_flush_start;
  logic rekey_req_valid;
  rekey_req_t rekey_req;
  logic rekey_req_ready;
  rekey_lock_t [REKEY_SLOTS-1:0] rekey_lock;
  logic [REKEY_SLOTS-1:0] rekey_drained;
  logic rekey_done_valid;
  rekey_done_t rekey_done;
  logic leaf_req_valid;
  ctr_leaf_req_t leaf_req;
  logic leaf_req_ready;
  logic leaf_rsp_valid;
  ctr_leaf_rsp_t leaf_rsp;
  logic tag_req_valid;
  tag_req_t tag_req;
  logic tag_req_ready;
  logic tag_rsp_valid;
  tag_rsp_t tag_rsp;
  logic aes_req_valid;
  aes_req_t aes_req;
  logic aes_req_ready;
  logic aes_rsp_valid;
  aes_rsp_t aes_rsp;
  logic dn_rd_valid;
  dn_rd_req_t dn_rd;
  logic dn_rd_ready;
  logic dn_rsp_valid;
  dn_rd_rsp_t dn_rsp;
  logic dn_wr_valid;
  dn_wr_req_t dn_wr;
  logic dn_wr_ready;
  logic dn_sig_valid;
  dn_sig_t dn_sig;
  logic dn_b_valid;
  dn_b_t dn_b;
  err_rpt_t err_rd;
  err_rpt_t err_wr;
  logic evt_rekey;
  logic idle;

  imc_mee_rekey_engine u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_init_start(1'b0),
    .o_init_busy(init_busy),
    .o_init_done(init_done),
    .o_init_error(init_error),
    .o_init_clear(init_clear),
    .i_flush_start(1'b0),
    .o_flush_busy(flush_busy),
    .o_flush_done(flush_done),
    .o_flush_error(flush_error),
    .o_ctr_flush_start(ctr_flush_start),
    .i_ctr_flush_done(1'b0),
    .i_ctr_flush_error(1'b0),
    .o_tag_flush_start(tag_flush_start),
    .i_tag_flush_done(1'b0),
    .i_tag_flush_error(1'b0),
    .i_rekey_req_valid(rekey_req_valid),
    .i_rekey_req(rekey_req),
    .o_rekey_req_ready(rekey_req_ready),
    .o_rekey_lock(rekey_lock),
    .i_rekey_drained(rekey_drained),
    .o_rekey_done_valid(rekey_done_valid),
    .o_rekey_done(rekey_done),
    .o_leaf_req_valid(leaf_req_valid),
    .o_leaf_req(leaf_req),
    .i_leaf_req_ready(leaf_req_ready),
    .i_leaf_rsp_valid(leaf_rsp_valid),
    .i_leaf_rsp(leaf_rsp),
    .o_tag_req_valid(tag_req_valid),
    .o_tag_req(tag_req),
    .i_tag_req_ready(tag_req_ready),
    .i_tag_rsp_valid(tag_rsp_valid),
    .i_tag_rsp(tag_rsp),
    .o_aes_req_valid(aes_req_valid),
    .o_aes_req(aes_req),
    .i_aes_req_ready(aes_req_ready),
    .i_aes_rsp_valid(aes_rsp_valid),
    .i_aes_rsp(aes_rsp),
    .o_dn_rd_valid(dn_rd_valid),
    .o_dn_rd(dn_rd),
    .i_dn_rd_ready(dn_rd_ready),
    .i_dn_rsp_valid(dn_rsp_valid),
    .i_dn_rsp(dn_rsp),
    .o_dn_wr_valid(dn_wr_valid),
    .o_dn_wr(dn_wr),
    .i_dn_wr_ready(dn_wr_ready),
    .i_dn_sig_valid(dn_sig_valid),
    .i_dn_sig(dn_sig),
    .i_dn_b_valid(dn_b_valid),
    .i_dn_b(dn_b),
    .o_err_rd(err_rd),
    .o_err_wr(err_wr),
    .o_evt_rekey(evt_rekey),
    .o_idle(idle)
  );

  always #1 clk = !clk;

  int errors;
  longint cycle;

  // Knobs of the models around the engine
  int ready_pct;
  int dn_latency_min;
  int dn_latency_max;
  int leaf_latency_max;
  int bump_latency_min;
  int bump_latency_max;
  int tag_latency_max;
  int drain_delay_max;
  int foreign_pct;

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // Stand-in cipher and hash: fixed mixes of address, counter and data
  function automatic logic [63:0] mix(logic [63:0] value);
    value = (value ^ (value >> 31)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 29)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 32);
  endfunction

  function automatic logic [63:0] pad_word(line_addr_t where, logic [NONCE_W-1:0] nonce, int word);
    return mix(
        mix(
            64'(where) ^ (64'(word) << 40) ^ 64'h9E37_79B9_7F4A_7C15)
               ^ nonce[63:0] ^ (64'(nonce[NONCE_W-1:64]) << 56)
    );
  endfunction

  function automatic data_t keystream(line_addr_t where, logic [NONCE_W-1:0] nonce);
    data_t value;
    for (int word = 0; word < 8; word++) value[64*word+:64] = pad_word(where, nonce, word);
    return value;
  endfunction

  function automatic mac_t tag_mask(line_addr_t where, logic [NONCE_W-1:0] nonce);
    return pad_word(where, nonce, 8);
  endfunction

  function automatic mac_t hash(data_t data);
    logic [63:0] value;
    value = 64'h0123_4567_89AB_CDEF;
    for (int word = 0; word < 8; word++) value = mix(value ^ data[64*word+:64]);
    return value;
  endfunction

  function automatic logic [NONCE_W-1:0] nonce_of(major_t major, minor_t minor);
    return {2'b0, major, minor};
  endfunction

  // DRAM line address of a line, from the data base and the page
  function automatic line_addr_t line_address(page_t page, int line);
    logic [PAGE_ADDR_W-1:0] page_base;
    page_base = cfg.data_base + PAGE_ADDR_W'(page);
    return (LINE_ADDR_W'(page_base) << 6) | LINE_ADDR_W'(line);
  endfunction

  // Reference model: leaf, plaintext, DRAM and tags of every page in use
  leaf_body_t leaf_of[page_t];
  logic pinned[page_t];
  logic drained_seen[page_t];
  int bumps[page_t];
  int drops[page_t];
  int gets[page_t];
  int bump_fails[page_t];
  logic leaf_fail[page_t];
  logic bump_fail[page_t];
  logic bump_answered[page_t];
  data_t plain_of[line_addr_t];
  data_t dram[line_addr_t];
  mac_t tag_of[rline_t];
  int reads_of[line_addr_t];
  int tag_reads_of[rline_t];
  int old_keys_of[line_addr_t];
  int writes_of[line_addr_t];
  int tag_writes_of[rline_t];
  mac_t tag_written[rline_t];
  logic read_error_at[line_addr_t];
  logic tag_error_at[rline_t];
  logic write_error_at[line_addr_t];

  // Fill one page: counters, plaintext, ciphertext and tags under the old counters
  task automatic make_page(page_t page, major_t major, int zero_pct);
    leaf_body_t leaf;
    leaf.major = major;
    for (int line = 0; line < PAGE_LINES; line++) begin
      leaf.minors[line] = ($urandom_range(0, 99) < zero_pct) ? '0 : 6'($urandom_range(1, 63));
    end
    leaf.minors[$urandom_range(0, 63)] = 6'd63;
    leaf_of[page] = leaf;
    pinned[page] = 1'b0;
    drained_seen[page] = 1'b0;
    bumps[page] = 0;
    drops[page] = 0;
    gets[page] = 0;
    bump_fails[page] = 0;
    leaf_fail[page] = 1'b0;
    bump_fail[page] = 1'b0;
    bump_answered[page] = 1'b0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      line_addr_t where;
      rline_t rline;
      logic [NONCE_W-1:0] nonce;
      where = line_address(page, line);
      rline = {page, 6'(line)};
      nonce = nonce_of(major, leaf.minors[line]);
      reads_of[where] = 0;
      tag_reads_of[rline] = 0;
      old_keys_of[where] = 0;
      writes_of[where] = 0;
      tag_writes_of[rline] = 0;
      read_error_at[where] = 1'b0;
      tag_error_at[rline] = 1'b0;
      write_error_at[where] = 1'b0;
      if (major == '0 && leaf.minors[line] == '0) begin
        plain_of[where] = '0;
        dram[where] = {16{$urandom()}};
        tag_of[rline] = {$urandom(), $urandom()};
      end else begin
        plain_of[where] = {16{$urandom()}};
        dram[where] = plain_of[where] ^ keystream(where, nonce);
        tag_of[rline] = hash(dram[where]) ^ tag_mask(where, nonce);
      end
    end
  endtask

  // Which page a line address belongs to, among the pages in use
  function automatic logic find_page(line_addr_t where, output page_t page);
    foreach (leaf_of[candidate]) begin
      if ((where >> 6) == (line_address(candidate, 0) >> 6)) begin
        page = candidate;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Upstream unit: locks, drained bits and answers
  typedef struct {
    logic   slot;
    logic   ok;
    page_t  page;
    longint at;
  } done_t;

  done_t dones[$];
  int lock_age[REKEY_SLOTS];
  int drain_at[REKEY_SLOTS];
  page_t locked_page[REKEY_SLOTS];
  logic hold_drained;
  logic hold_unsent;
  int unsent_writes;
  int both_locked_cycles;
  int events;

  always @(posedge clk) begin
    if (!rst_n) begin
      rekey_drained <= '0;
      for (int slot = 0; slot < REKEY_SLOTS; slot++) lock_age[slot] = -1;
    end else begin
      if (rekey_lock[0].valid && rekey_lock[1].valid) both_locked_cycles++;
      for (int slot = 0; slot < REKEY_SLOTS; slot++) begin
        if (rekey_lock[slot].valid) begin
          if (lock_age[slot] < 0) begin
            lock_age[slot] = 0;
            locked_page[slot] = rekey_lock[slot].page;
            drain_at[slot] = $urandom_range(0, drain_delay_max);
            if (!leaf_of.exists(rekey_lock[slot].page))
              fail($sformatf("slot %0d locks unknown page %h", slot, rekey_lock[slot].page));
          end else begin
            lock_age[slot]++;
            if (rekey_lock[slot].page != locked_page[slot])
              fail($sformatf("slot %0d lock changed page", slot));
          end
          rekey_drained[slot] <= !hold_drained && lock_age[slot] >= drain_at[slot];
          if (rekey_drained[slot] && leaf_of.exists(locked_page[slot]))
            drained_seen[locked_page[slot]] = 1'b1;
        end else begin
          if (lock_age[slot] >= 0) begin
            if (!(rekey_done_valid && rekey_done.slot == 1'(slot)
                  && rekey_done.page == locked_page[slot]))
              fail($sformatf("slot %0d lock dropped without its done", slot));
          end
          lock_age[slot] = -1;
          rekey_drained[slot] <= 1'b0;
        end
      end
      if (rekey_done_valid) begin
        if (rekey_lock[rekey_done.slot].valid)
          fail($sformatf("slot %0d answered with its lock held", rekey_done.slot));
        dones.push_back('{slot: rekey_done.slot, ok: rekey_done.ok, page: rekey_done.page,
                        at: cycle});
      end
      if (evt_rekey) events++;
    end
  end

  // Counter cache leaf port. A bump changes the leaf when it is answered, as the cache does.
  typedef struct {
    longint due;
    page_t page;
    ctr_leaf_kind_e kind;
    ctr_leaf_rsp_t rsp;
  } leaf_answer_t;

  leaf_answer_t leaf_answers[$];
  logic leaf_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      leaf_answers.delete();
      leaf_rsp_valid <= 1'b0;
      leaf_req_ready <= 1'b0;
    end else begin
      if (leaf_req_valid && leaf_req_ready) begin
        page_t page;
        page = leaf_req.page;
        if (!leaf_of.exists(page)) begin
          fail($sformatf("leaf request for unknown page %h", page));
        end else if (!rekey_lock[leaf_req.slot].valid || rekey_lock[leaf_req.slot].page != page) begin
          fail($sformatf("leaf request for page %h that slot %0d does not lock", page, leaf_req.slot
               ));
        end else begin
          case (leaf_req.kind)
            CTR_LEAF_GET: begin
              gets[page]++;
              if (!drained_seen[page])
                fail($sformatf("leaf of page %h fetched before drained", page));
              if (pinned[page]) fail($sformatf("leaf of page %h fetched twice", page));
              pinned[page] = !leaf_fail[page];
              leaf_answers.push_back('{due: cycle + $urandom_range(1, leaf_latency_max),
                                     page: page, kind: CTR_LEAF_GET,
                                     rsp: '{
                                         slot: leaf_req.slot,
                                         status: leaf_fail[page] ? CTR_FAIL_TAG : CTR_OK,
                                         leaf: leaf_of[page]
                                     }
                                     });
            end
            CTR_LEAF_BUMP: begin
              if (!pinned[page]) fail($sformatf("bump of page %h that is not pinned", page));
              for (int line = 0; line < PAGE_LINES; line++) begin
                line_addr_t where;
                logic written;
                where   = line_address(page, line);
                written = leaf_of[page].major != '0 || leaf_of[page].minors[line] != '0;
                if (written && (reads_of[where] != 1 || tag_reads_of[{page, 6'(line)}] != 1
                                || old_keys_of[where] < 1))
                  fail($sformatf("bump of page %h before line %0d was read and checked", page, line
                       ));
                if (writes_of[where] != 0) fail($sformatf("page %h written before its bump", page));
              end
              pinned[page] = 1'b0;
              if (bump_fail[page]) bump_fails[page]++;
              else bumps[page]++;
              leaf_answers.push_back('{
                                     due:
                                     cycle
                                     + $urandom_range(
                                         bump_latency_min, bump_latency_max
                                     ),
                                     page: page, kind: CTR_LEAF_BUMP,
                                     rsp: '{
                                         slot: leaf_req.slot,
                                         status: bump_fail[page] ? CTR_FAIL_READ : CTR_OK,
                                         leaf: '0
                                     }
                                     });
            end
            CTR_LEAF_DROP: begin
              if (!pinned[page]) fail($sformatf("drop of page %h that is not pinned", page));
              pinned[page] = 1'b0;
              drops[page]++;
              leaf_answers.push_back('{due: cycle + $urandom_range(1, leaf_latency_max),
                                     page: page, kind: CTR_LEAF_DROP,
                                     rsp: '{slot: leaf_req.slot, status: CTR_OK, leaf: '0}});
            end
            default: fail("leaf request of unknown kind");
          endcase
        end
      end

      // One due answer a cycle
      leaf_rsp_valid <= 1'b0;
      if (leaf_answers.size() != 0 && leaf_answers[0].due <= cycle) begin
        leaf_answer_t answer;
        answer = leaf_answers[0];
        if (answer.kind == CTR_LEAF_BUMP && answer.rsp.status == CTR_OK) begin
          leaf_of[answer.page].major = leaf_of[answer.page].major + 1'b1;
          leaf_of[answer.page].minors = '0;
          answer.rsp.leaf = leaf_of[answer.page];
          bump_answered[answer.page] = 1'b1;
        end
        leaf_rsp_valid <= 1'b1;
        leaf_rsp <= answer.rsp;
        leaf_answers.delete(0);
      end
      leaf_req_ready <= !leaf_stall && $urandom_range(0, 99) < ready_pct;
    end
  end

  // Tag cache: reads answered in any order, writes recorded
  typedef struct {
    longint   due;
    tag_rsp_t rsp;
  } tag_answer_t;

  tag_answer_t tag_answers[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_answers.delete();
      tag_rsp_valid <= 1'b0;
      tag_req_ready <= 1'b0;
    end else begin
      if (tag_req_valid && tag_req_ready) begin
        rline_t rline;
        line_addr_t where;
        rline = tag_req.line;
        where = line_address(rline[RLINE_W-1:LINE_W], int'(rline[LINE_W-1:0]));
        if (!tag_of.exists(rline)) begin
          fail($sformatf("tag request for unknown line %h", rline));
        end else if (tag_req.kind == TAG_READ) begin
          tag_reads_of[rline]++;
          if (tag_req.tag[LINE_W-1:0] != rline[LINE_W-1:0] || !tag_req.tag[7])
            fail($sformatf("tag read of line %h with tag %h", rline, tag_req.tag));
          tag_answers.push_back('{due: cycle + $urandom_range(1, tag_latency_max),
                                rsp: '{
                                    tag: tag_req.tag,
                                    status: tag_error_at[rline] ? TAG_FAIL_READ : TAG_OK,
                                    mac: tag_of[rline]
                                }
                                });
        end else begin
          if (writes_of[where] != 1)
            fail($sformatf("tag of line %h written before its data", rline));
          tag_writes_of[rline]++;
          tag_written[rline] = tag_req.mac;
        end
      end

      // One due answer a cycle, in any order
      tag_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (tag_answers[index]) begin
          if (tag_answers[index].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 0)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          tag_rsp_valid <= 1'b1;
          tag_rsp <= tag_answers[pick].rsp;
          tag_answers.delete(pick);
        end
      end
      tag_req_ready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  // AES engine: in order, AES_LAT cycles, other sources' answers in free cycles
  logic pipe_valid[AES_LAT];
  aes_rsp_t pipe_rsp[AES_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < AES_LAT; stage++) pipe_valid[stage] = 1'b0;
      aes_rsp_valid <= 1'b0;
      aes_req_ready <= 1'b0;
    end else begin
      aes_rsp_valid <= pipe_valid[AES_LAT-1];
      aes_rsp <= pipe_rsp[AES_LAT-1];
      for (int stage = AES_LAT - 1; stage > 0; stage--) begin
        pipe_valid[stage] = pipe_valid[stage-1];
        pipe_rsp[stage]   = pipe_rsp[stage-1];
      end
      pipe_valid[0] = 1'b0;
      pipe_rsp[0]   = '0;
      if (aes_req_valid && aes_req_ready) begin
        page_t page;
        if (aes_req.kind != AES_DATA) fail("re-encryption AES request is not a data request");
        if (aes_req.nonce[NONCE_W-1:NONCE_W-2] != '0) fail("AES nonce with high bits set");
        if (!find_page(aes_req.where, page)) begin
          fail($sformatf("AES request for line %h outside the pages in use", aes_req.where));
        end else if (aes_req.tag[LINE_W-1:0] != aes_req.where[LINE_W-1:0] || !aes_req.tag[7]) begin
          fail($sformatf("AES request for line %h with tag %h", aes_req.where, aes_req.tag));
        end else begin
          line_t line;
          line = aes_req.where[LINE_W-1:0];
          if (aes_req.nonce == nonce_of(
                  leaf_of[page].major, leaf_of[page].minors[line]
              ) && !(leaf_of[page].major == '0 && leaf_of[page].minors[line] == '0))
            old_keys_of[aes_req.where]++;
        end
        pipe_valid[0] = 1'b1;
        pipe_rsp[0] = '{
            src: AES_SRC_REKEY,
            tag: aes_req.tag,
            keystream: keystream(aes_req.where, aes_req.nonce),
            mask: tag_mask(aes_req.where, aes_req.nonce)
        };
      end else if ($urandom_range(0, 99) < foreign_pct) begin
        pipe_valid[0] = 1'b1;
        pipe_rsp[0] = '{
            src: aes_src_e'($urandom_range(0, 1)),
            tag: 8'($urandom()),
            keystream: {16{$urandom()}},
            mask: {$urandom(), $urandom()}
        };
      end
      aes_req_ready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  // Downstream master: reads answered in any order, writes signed and answered with a B
  typedef struct {
    longint due;
    dn_rd_rsp_t rsp;
  } read_answer_t;

  typedef struct {
    longint  due;
    dn_sig_t sig;
  } sig_answer_t;

  typedef struct {
    longint due;
    dn_b_t  b;
  } b_answer_t;

  read_answer_t read_answers[$];
  sig_answer_t sig_answers[$];
  b_answer_t b_answers[$];

  // B of a write that reached DRAM
  function automatic dn_b_t dram_b(req_tag_t tag, logic error);
    return '{src: DN_SRC_REKEY, tag: tag, error: error, unsent: 1'b0};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      read_answers.delete();
      sig_answers.delete();
      b_answers.delete();
      dn_rsp_valid <= 1'b0;
      dn_sig_valid <= 1'b0;
      dn_b_valid   <= 1'b0;
      dn_rd_ready  <= 1'b0;
      dn_wr_ready  <= 1'b0;
    end else begin
      if (dn_rd_valid && dn_rd_ready) begin
        line_addr_t where;
        where = dn_rd.addr[ADDR_W-1:6];
        if (dn_rd.kind != DN_DATA || dn_rd.addr[5:0] != '0)
          fail("read is not an aligned data read");
        if (!dram.exists(where)) begin
          fail($sformatf("read of %h outside the pages in use", dn_rd.addr));
        end else begin
          reads_of[where]++;
          if (dn_rd.tag[LINE_W-1:0] != where[LINE_W-1:0] || !dn_rd.tag[7])
            fail($sformatf("read of %h with tag %h", dn_rd.addr, dn_rd.tag));
          read_answers.push_back('{due: cycle + $urandom_range(dn_latency_min, dn_latency_max),
                                 rsp: '{
                                     src: DN_SRC_REKEY,
                                     tag: dn_rd.tag,
                                     data: read_error_at[where] ? '0 : dram[where],
                                     hash: read_error_at[where] ? '0 : hash(dram[where]),
                                     error: read_error_at[where]
                                 }
                                 });
        end
      end

      if (dn_wr_valid && dn_wr_ready) begin
        line_addr_t where;
        page_t page;
        where = dn_wr.addr[ADDR_W-1:6];
        if (dn_wr.kind != DN_DATA || dn_wr.addr[5:0] != '0 || dn_wr.strb != '1)
          fail("write is not an aligned full data write");
        if (!dram.exists(where) || !find_page(where, page)) begin
          fail($sformatf("write of %h outside the pages in use", dn_wr.addr));
        end else begin
          writes_of[where]++;
          if (bumps[page] == 0) fail($sformatf("write of %h before its page's bump", dn_wr.addr));
          if (!bump_answered[page])
            fail($sformatf("write of %h before the answer to its page's bump", dn_wr.addr));
          if (dn_wr.tag[LINE_W-1:0] != where[LINE_W-1:0] || !dn_wr.tag[7])
            fail($sformatf("write of %h with tag %h", dn_wr.addr, dn_wr.tag));
          sig_answers.push_back(
              '{due: cycle + HASH_LAT,
              sig: '{src: DN_SRC_REKEY, tag: dn_wr.tag, mac: hash(dn_wr.data) ^ dn_wr.mask}});
          // After lockdown the downstream master answers a write it never sends as unsent
          if (hold_unsent && cfg.lockdown) begin
            unsent_writes++;
            b_answers.push_back(
                '{due: cycle + HASH_LAT + 1,
                b: '{src: DN_SRC_REKEY, tag: dn_wr.tag, error: 1'b0, unsent: 1'b1}});
          end else begin
            dram[where] = dn_wr.data;
            b_answers.push_back(
                '{due: cycle + HASH_LAT + $urandom_range(dn_latency_min, dn_latency_max),
                b: dram_b(dn_wr.tag, write_error_at[where])});
          end
        end
      end

      // One read answer a cycle, in any order, or another source's
      dn_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (read_answers[index]) begin
          if (read_answers[index].due <= cycle && (pick < 0 || $urandom_range(0, 2) == 0)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          dn_rsp_valid <= 1'b1;
          dn_rsp <= read_answers[pick].rsp;
          read_answers.delete(pick);
        end else if ($urandom_range(0, 99) < foreign_pct) begin
          dn_rsp_valid <= 1'b1;
          dn_rsp <= '{
              src: dn_src_e'($urandom_range(0, 2)),
              tag: 8'($urandom()),
              data: {16{$urandom()}},
              hash: '0,
              error: 1'($urandom())
          };
        end
      end

      // Data tags in write order, before their B
      dn_sig_valid <= 1'b0;
      if (sig_answers.size() != 0 && sig_answers[0].due <= cycle) begin
        dn_sig_valid <= 1'b1;
        dn_sig <= sig_answers[0].sig;
        sig_answers.delete(0);
      end else if ($urandom_range(0, 99) < foreign_pct) begin
        dn_sig_valid <= 1'b1;
        dn_sig <= '{
            src: dn_src_e'($urandom_range(0, 2)),
            tag: 8'($urandom()),
            mac: {$urandom(), $urandom()}
        };
      end

      // One B a cycle, in any order, never ahead of its data tag
      dn_b_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (b_answers[index]) begin
          logic signed_yet;
          signed_yet = 1'b1;
          foreach (sig_answers[later])
          if (sig_answers[later].sig.tag == b_answers[index].b.tag) signed_yet = 1'b0;
          if (b_answers[index].due <= cycle && signed_yet && (pick < 0 || $urandom_range(
                  0, 2
              ) == 0)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          dn_b_valid <= 1'b1;
          dn_b <= b_answers[pick].b;
          b_answers.delete(pick);
        end else if ($urandom_range(0, 99) < foreign_pct) begin
          dn_b_valid <= 1'b1;
          dn_b <= '{
              src: dn_src_e'($urandom_range(0, 2)),
              tag: 8'($urandom()),
              error: 1'b1,
              unsent: 1'b0
          };
        end
      end
      dn_rd_ready <= $urandom_range(0, 99) < ready_pct;
      dn_wr_ready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  // Reports
  typedef struct {
    logic write_side;
    err_kind_e kind;
    addr_t addr;
  } report_t;

  report_t reports[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_rd.valid)
        reports.push_back('{write_side: 1'b0, kind: err_rd.kind, addr: err_rd.addr});
      if (err_wr.valid)
        reports.push_back('{write_side: 1'b1, kind: err_wr.kind, addr: err_wr.addr});
    end
  end

  // Offer one page request and wait for its handshake
  task automatic request(page_t page, output longint taken_at);
    int waited;
    waited = 0;
    rekey_req_valid = 1'b1;
    rekey_req = '{op: '{write: 1'b1, index: 7'($urandom())}, page: page};
    @(posedge clk);
    while (!rekey_req_ready) begin
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("request for page %h never taken", page));
        break;
      end
      @(posedge clk);
    end
    taken_at = cycle;
    @(negedge clk);
    rekey_req_valid = 1'b0;
  endtask

  // Wait for the answer of one page
  task automatic wait_done(page_t page, output done_t answer);
    int   waited;
    logic found;
    waited = 0;
    found  = 1'b0;
    answer = '{slot: 1'b0, ok: 1'b0, page: page, at: -1};
    while (!found) begin
      foreach (dones[index]) begin
        if (!found && dones[index].page == page) begin
          answer = dones[index];
          dones.delete(index);
          found = 1'b1;
        end
      end
      if (!found) begin
        waited++;
        if (waited > WAIT_LIMIT) begin
          fail($sformatf("page %h never answered", page));
          return;
        end
        @(negedge clk);
      end
    end
  endtask

  // Check one page after its answer: re-encrypted under (major + 1, 0), or untouched
  task automatic check_page(string name, page_t page, major_t old_major, logic expect_ok,
                            logic expect_drop, done_t answer);
    if (answer.at < 0) return;
    if (answer.ok !== expect_ok)
      fail($sformatf("%s: page %h answered ok %0b, expected %0b", name, page, answer.ok, expect_ok
           ));
    if (expect_ok) begin
      if (bumps[page] != 1 || drops[page] != 0)
        fail($sformatf("%s: %0d bumps and %0d drops", name, bumps[page], drops[page]));
      if (leaf_of[page].major != old_major + 1) fail($sformatf("%s: major not advanced", name));
      for (int line = 0; line < PAGE_LINES; line++) begin
        line_addr_t where;
        rline_t rline;
        logic [NONCE_W-1:0] nonce;
        where = line_address(page, line);
        rline = {page, 6'(line)};
        nonce = nonce_of(old_major + 1, '0);
        if (writes_of[where] != 1 || tag_writes_of[rline] != 1) begin
          fail($sformatf(
               "%s: line %0d written %0d times, its tag %0d times",
               name,
               line,
               writes_of[where],
               tag_writes_of[rline]
               ));
        end else begin
          if ((dram[where] ^ keystream(where, nonce)) !== plain_of[where])
            fail($sformatf(
                 "%s: line %0d does not decrypt to its plaintext under (%0d, 0)",
                 name,
                 line,
                 old_major + 1
                 ));
          if (tag_written[rline] !== (hash(dram[where]) ^ tag_mask(where, nonce)))
            fail($sformatf("%s: tag of line %0d is %h", name, line, tag_written[rline]));
          tag_of[rline] = tag_written[rline];
        end
        writes_of[where] = 0;
        tag_writes_of[rline] = 0;
        reads_of[where] = 0;
        tag_reads_of[rline] = 0;
        old_keys_of[where] = 0;
      end
    end else begin
      if (bumps[page] != 0 || drops[page] != int'(expect_drop))
        fail($sformatf("%s: %0d bumps and %0d drops", name, bumps[page], drops[page]));
      if (bump_answered[page]) fail($sformatf("%s: leaf bumped", name));
      if (leaf_of[page].major != old_major) fail($sformatf("%s: major changed", name));
      for (int line = 0; line < PAGE_LINES; line++) begin
        if (writes_of[line_address(page, line)] != 0 || tag_writes_of[{page, 6'(line)}] != 0)
          fail($sformatf("%s: abandoned page has line %0d written", name, line));
      end
    end
    if (pinned[page]) fail($sformatf("%s: leaf left pinned", name));
    bumps[page] = 0;
    bump_fails[page] = 0;
    bump_answered[page] = 1'b0;
    drops[page] = 0;
    gets[page] = 0;
    drained_seen[page] = 1'b0;
  endtask

  // Expect exactly these reports since the last check, in any order
  task automatic check_reports(string name, report_t expected[$]);
    repeat (4) @(negedge clk);
    foreach (expected[want]) begin
      int found;
      found = -1;
      foreach (reports[index]) begin
        if (found < 0 && reports[index].write_side == expected[want].write_side
            && reports[index].kind == expected[want].kind
            && reports[index].addr == expected[want].addr)
          found = index;
      end
      if (found < 0) begin
        fail($sformatf(
             "%s: missing %s report %s at %h",
             name,
             expected[want].write_side ? "write-side" : "read-side",
             expected[want].kind.name(),
             expected[want].addr
             ));
      end else begin
        reports.delete(found);
      end
    end
    foreach (reports[index])
      fail($sformatf(
           "%s: unexpected report %s at %h", name, reports[index].kind.name(), reports[index].addr
           ));
    reports.delete();
  endtask

  // Re-encrypt one page alone and check it; returns the cycles from request to answer
  task automatic run_page(string name, page_t page, major_t major, int zero_pct,
                          output longint took);
    longint taken_at;
    done_t answer;
    report_t none[$];
    int events_before;
    make_page(page, major, zero_pct);
    events_before = events;
    request(page, taken_at);
    wait_done(page, answer);
    took = answer.at - taken_at;
    check_page(name, page, major, 1'b1, 1'b0, answer);
    check_reports(name, none);
    if (events != events_before + 1)
      fail($sformatf("%s: %0d re-encryption events", name, events - events_before));
    $display("%s: page %h, major %0d, slot %0d, %0d cycles", name, page, major, answer.slot, took);
  endtask

  // A failure in the middle of a page abandons it with the given reports
  task automatic run_failure(string name, page_t page, int line, string what);
    longint taken_at;
    done_t answer;
    report_t expected[$];
    int events_before;
    line_addr_t where;
    addr_t line_byte;
    make_page(page, 64'd5, 0);
    where = line_address(page, line);
    line_byte = {where, 6'd0};
    case (what)
      "data": begin
        dram[where][137] = !dram[where][137];
        expected.push_back('{write_side: 1'b0, kind: ERR_DATA_TAG, addr: line_byte});
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY, addr: line_byte});
      end
      "tag": begin
        tag_of[{page, 6'(line)}][3] = !tag_of[{page, 6'(line)}][3];
        expected.push_back('{write_side: 1'b0, kind: ERR_DATA_TAG, addr: line_byte});
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY, addr: line_byte});
      end
      "read": begin
        read_error_at[where] = 1'b1;
        expected.push_back('{write_side: 1'b0, kind: ERR_READ, addr: line_byte});
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY, addr: line_byte});
      end
      "tag read": begin
        tag_error_at[{page, 6'(line)}] = 1'b1;
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY, addr: line_byte});
      end
      "bump": begin
        bump_fail[page] = 1'b1;
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY,
                           addr: {cfg.ctr_base + LINE_ADDR_W'(page), 6'd0}});
      end
      default: begin
        leaf_fail[page] = 1'b1;
        expected.push_back('{write_side: 1'b1, kind: ERR_REKEY,
                           addr: {cfg.ctr_base + LINE_ADDR_W'(page), 6'd0}});
      end
    endcase
    events_before = events;
    request(page, taken_at);
    wait_done(page, answer);
    if (what == "bump" && bump_fails[page] != 1)
      fail($sformatf("%s: %0d failed bumps", name, bump_fails[page]));
    check_page(name, page, 64'd5, 1'b0, what != "leaf" && what != "bump", answer);
    check_reports(name, expected);
    if (events != events_before) fail($sformatf("%s: abandoned page counted", name));
    $display("%s: line %0d, abandoned after %0d cycles", name, line, answer.at - taken_at);
  endtask

  // Two pages at once, a third that waits for a slot, and a request that joins its slot
  task automatic run_pair(string name);
    page_t pages[3];
    major_t majors[3];
    longint taken_at;
    longint offered_at;
    done_t answer;
    report_t none[$];
    int events_before;
    pages[0] = 24'($urandom());
    pages[1] = pages[0] ^ 24'h00_1001;
    pages[2] = pages[0] ^ 24'h00_2002;
    for (int index = 0; index < 3; index++) begin
      majors[index] = 64'($urandom_range(0, 3));
      make_page(pages[index], majors[index], 30);
    end
    events_before = events;
    both_locked_cycles = 0;

    // Hold both slots in their drain wait
    hold_drained = 1'b1;
    request(pages[0], taken_at);
    request(pages[1], taken_at);
    repeat (2) @(negedge clk);
    if (!rekey_lock[0].valid || !rekey_lock[1].valid || rekey_lock[0].page == rekey_lock[1].page)
      fail($sformatf("%s: the two pages are not locked by the two slots", name));

    // The third page waits while both slots are busy
    rekey_req_valid = 1'b1;
    rekey_req = '{op: '{write: 1'b1, index: 7'd5}, page: pages[2]};
    repeat (10) begin
      @(posedge clk);
      if (rekey_req_ready) fail($sformatf("%s: third page taken with both slots busy", name));
    end
    @(negedge clk);
    rekey_req_valid = 1'b0;

    // A request for a page a slot holds joins it at once
    offered_at = cycle;
    request(pages[0], taken_at);
    if (taken_at - offered_at > 1) fail($sformatf("%s: joining request waited", name));
    @(negedge clk);
    if (!rekey_lock[0].valid || !rekey_lock[1].valid)
      fail($sformatf("%s: join changed the locks", name));

    // Release the slots; the third page takes the first slot that frees
    hold_drained = 1'b0;
    request(pages[2], taken_at);
    for (int index = 0; index < 3; index++) begin
      wait_done(pages[index], answer);
      check_page($sformatf("%s, page %0d", name, index), pages[index], majors[index], 1'b1, 1'b0,
                 answer);
    end
    repeat (5) @(negedge clk);
    foreach (dones[index]) fail($sformatf("%s: extra answer for page %h", name, dones[index].page));
    dones.delete();
    check_reports(name, none);
    if (both_locked_cycles == 0) fail($sformatf("%s: never two slots at once", name));
    if (events != events_before + 3)
      fail($sformatf("%s: %0d re-encryption events for 3 pages", name, events - events_before));
    $display("%s: two slots busy together for %0d cycles", name, both_locked_cycles);
  endtask

  // Lockdown while waiting for the drain, in the read phase, and in the write phase
  task automatic run_lockdown(string name, string when);
    page_t page;
    longint taken_at;
    done_t answer;
    report_t expected[$];
    int events_before;
    logic expect_ok;
    page = 24'($urandom());
    make_page(page, 64'd9, 10);
    events_before = events;
    expect_ok = when == "write";
    if (when == "drain") hold_drained = 1'b1;
    request(page, taken_at);
    case (when)
      "drain": repeat (20) @(negedge clk);
      "read":  while (reads_of[line_address(page, 20)] == 0) @(negedge clk);
      default: while (writes_of[line_address(page, 3)] == 0) @(negedge clk);
    endcase
    cfg.lockdown = 1'b1;
    wait_done(page, answer);
    hold_drained = 1'b0;
    if (!expect_ok) begin
      expected.push_back('{write_side: 1'b1, kind: ERR_REKEY,
                         addr: {cfg.ctr_base + LINE_ADDR_W'(page), 6'd0}});
    end
    check_page(name, page, 64'd9, expect_ok, when == "read", answer);
    check_reports(name, expected);
    if (when == "drain" && gets[page] != 0) fail($sformatf("%s: leaf fetched", name));
    if (events != events_before + int'(expect_ok))
      fail($sformatf("%s: %0d re-encryption events", name, events - events_before));
    $display("%s: answered ok %0b after %0d cycles", name, answer.ok, answer.at - taken_at);

    // Lockdown holds until reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    cfg.lockdown = 1'b0;
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Lockdown in the write phase with the lines not yet sent held back: the slot ends without
  // success and without a write report, and no re-encryption is counted
  task automatic run_lockdown_unsent(string name);
    page_t page;
    longint taken_at;
    done_t answer;
    report_t none[$];
    int events_before;
    page = 24'($urandom());
    make_page(page, 64'd9, 10);
    events_before = events;
    unsent_writes = 0;
    hold_unsent   = 1'b1;
    request(page, taken_at);
    while (writes_of[line_address(page, 3)] == 0) @(negedge clk);
    cfg.lockdown = 1'b1;
    wait_done(page, answer);
    hold_unsent = 1'b0;
    if (answer.ok !== 1'b0)
      fail($sformatf("%s: page answered ok with %0d writes held back", name, unsent_writes));
    if (unsent_writes == 0) fail($sformatf("%s: no write held back", name));
    check_reports(name, none);
    if (events != events_before)
      fail($sformatf("%s: %0d re-encryption events", name, events - events_before));
    $display("%s: %0d writes held back, answered ok %0b after %0d cycles", name, unsent_writes,
             answer.ok, answer.at - taken_at);

    // Lockdown holds until reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    cfg.lockdown = 1'b0;
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    for (int line = 0; line < PAGE_LINES; line++) begin
      writes_of[line_address(page, line)] = 0;
      tag_writes_of[{page, 6'(line)}] = 0;
    end
  endtask

  // A write error is reported and the page still completes
  task automatic run_write_error(string name);
    page_t   page;
    longint  taken_at;
    done_t   answer;
    report_t expected [$];
    page = 24'($urandom());
    make_page(page, 64'd2, 0);
    write_error_at[line_address(page, 17)] = 1'b1;
    write_error_at[line_address(page, 50)] = 1'b1;
    expected.push_back('{write_side: 1'b1, kind: ERR_WRITE, addr: {line_address(page, 17), 6'd0}
                       });
    expected.push_back('{write_side: 1'b1, kind: ERR_WRITE, addr: {line_address(page, 50), 6'd0}
                       });
    request(page, taken_at);
    wait_done(page, answer);
    check_page(name, page, 64'd2, 1'b1, 1'b0, answer);
    check_reports(name, expected);
    $display("%s: two write errors reported, page completed", name);
  endtask

  // Reset for one clock edge while a page is re-encrypted, some cycles after its request or, with
  // no cycles given, while a leaf request waits. The reset changes just after clock edges, as a
  // reset flop drives it. The page is neither answered nor locked after the reset, no report
  // follows, and the next page is re-encrypted in full.
  task automatic run_short_reset(string name, int cycles);
    page_t page;
    longint taken_at;
    longint took;
    report_t none[$];
    page = 24'($urandom());
    make_page(page, 64'($urandom_range(0, 2)), 20);
    request(page, taken_at);
    if (cycles == 0) begin
      while (!leaf_req_valid) @(negedge clk);
      leaf_stall = 1'b1;
    end
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    leaf_stall = 1'b0;
    repeat (50) begin
      @(negedge clk);
      if (rekey_lock != '0) fail($sformatf("%s: page locked after the reset", name));
    end
    foreach (dones[index]) fail($sformatf("%s: page %h answered after the reset", name, page));
    dones.delete();
    check_reports(name, none);
    if (!idle) fail($sformatf("%s: not idle after the reset", name));
    run_page($sformatf("%s, next page", name), 24'($urandom()), 64'd1, 20, took);
  endtask

  initial begin
    longint took;
    errors = 0;
    events = 0;
    rst_n = 1'b0;
    rekey_req_valid = 1'b0;
    rekey_req = '0;
    hold_drained = 1'b0;
    hold_unsent = 1'b0;
    unsent_writes = 0;
    leaf_stall = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.data_base = 28'h0AB_C000 + 28'($urandom_range(0, 4095));
    cfg.ctr_base = 34'h1_0000_0000 + 34'($urandom_range(0, 100000));
    cfg.tag_base = 34'h2_0000_0000;
    cfg.rekey_share = 3'd2;
    ready_pct = 100;
    dn_latency_min = 80;
    dn_latency_max = 80;
    leaf_latency_max = 4;
    bump_latency_min = 1;
    bump_latency_max = 4;
    tag_latency_max = 3;
    drain_delay_max = 0;
    foreign_pct = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (!idle) fail("not idle after reset");

    $display("Re-encryption alone at downstream latency 80, no stalls");
    run_page("fresh page", 24'h00_0010, 64'd0, 50, took);
    run_page("written page", 24'h00_0011, 64'd7, 0, took);
    $display("re-encryption time at latency 80: %0d cycles, target %0d", took, TARGET_CYCLES);
    if (took > TARGET_CYCLES)
      fail($sformatf("re-encryption took %0d cycles, target %0d", took, TARGET_CYCLES));

    $display("Random stalls, latencies, answer order and other sources' traffic");
    ready_pct = 60;
    dn_latency_min = 1;
    dn_latency_max = 120;
    leaf_latency_max = 30;
    bump_latency_min = 1;
    bump_latency_max = 120;
    tag_latency_max = 40;
    drain_delay_max = 40;
    foreign_pct = 30;
    for (int trial = 0; trial < 8; trial++) begin
      run_page($sformatf("random %0d", trial), 24'($urandom()), 64'($urandom_range(0, 2)),
               $urandom_range(0, 100), took);
    end
    run_page("major carrying into its high half", 24'($urandom()), 64'h0000_0003_FFFF_FFFF, 0,
             took);

    $display("Two slots, a waiting page and a joining request");
    for (int trial = 0; trial < 3; trial++) run_pair($sformatf("pair %0d", trial));

    $display("Failures in the middle of a page");
    run_failure("tampered line 41", 24'($urandom()), 41, "data");
    run_failure("tampered tag of line 41", 24'($urandom()), 41, "tag");
    run_failure("read error on line 41", 24'($urandom()), 41, "read");
    run_failure("tag read error on line 41", 24'($urandom()), 41, "tag read");
    run_failure("tampered line 0", 24'($urandom()), 0, "data");
    run_failure("tampered line 63", 24'($urandom()), 63, "data");
    run_failure("leaf fails its check", 24'($urandom()), 0, "leaf");
    bump_latency_min = 150;
    bump_latency_max = 250;
    run_failure("bump fails on a parent read error", 24'($urandom()), 0, "bump");
    run_page("slow bump", 24'($urandom()), 64'd3, 20, took);
    bump_latency_min = 1;
    bump_latency_max = 120;
    run_page("clean after failures", 24'($urandom()), 64'd4, 20, took);
    run_write_error("write errors on lines 17 and 50");

    $display("Lockdown");
    run_lockdown("lockdown while draining", "drain");
    run_lockdown("lockdown in the read phase", "read");
    run_lockdown("lockdown in the write phase", "write");
    run_lockdown_unsent("lockdown with writes held back");
    run_page("clean after lockdown", 24'($urandom()), 64'd1, 0, took);

    $display("Resets of one edge in the middle of a page, with random stalls");
    ready_pct = 50;
    drain_delay_max = 20;
    for (int trial = 0; trial < 10; trial++) begin
      run_short_reset($sformatf("reset of one edge %0d", trial), $urandom_range(5, 600));
    end
    for (int trial = 0; trial < 3; trial++) begin
      run_short_reset($sformatf("reset of one edge with a leaf request waiting %0d", trial), 0);
    end

    repeat (10) @(negedge clk);
    if (!idle) fail("not idle at the end");
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
