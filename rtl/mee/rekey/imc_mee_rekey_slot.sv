// Page re-encryption slot

module imc_mee_rekey_slot
  import imc_mee_pkg::*;
#(
  parameter bit SLOT = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,
  // A slot reads only the region bases and the lockdown flag
  // verilator lint_off UNUSEDSIGNAL
  input mee_cfg_t i_cfg,
  // verilator lint_on UNUSEDSIGNAL

  // Page handshakes
  input  logic  i_take,
  input  page_t i_page,
  output logic  o_busy,
  output page_t o_page,
  input  logic  i_drained,
  output logic  o_done_valid,
  output logic  o_done_ok,
  input  logic  i_done_grant,

  // Leaf requests and this slot's answers
  output logic o_leaf_req_valid,
  output ctr_leaf_req_t o_leaf_req,
  input logic i_leaf_req_ready,
  input logic i_leaf_rsp_valid,
  // verilator lint_off UNUSEDSIGNAL
  input ctr_leaf_rsp_t i_leaf_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // Tag requests and this slot's answers
  output logic o_tag_req_valid,
  output tag_req_t o_tag_req,
  input logic i_tag_req_ready,
  input logic i_tag_rsp_valid,
  // verilator lint_off UNUSEDSIGNAL
  input tag_rsp_t i_tag_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // AES requests and this slot's answers
  output logic o_aes_req_valid,
  output aes_req_t o_aes_req,
  input logic i_aes_req_ready,
  input logic i_aes_rsp_valid,
  // verilator lint_off UNUSEDSIGNAL
  input aes_rsp_t i_aes_rsp,
  // verilator lint_on UNUSEDSIGNAL

  // Downstream reads and writes, and this slot's answers
  output logic o_dn_rd_valid,
  output dn_rd_req_t o_dn_rd,
  input logic i_dn_rd_ready,
  input logic i_dn_rsp_valid,
  // verilator lint_off UNUSEDSIGNAL
  input dn_rd_rsp_t i_dn_rsp,
  // verilator lint_on UNUSEDSIGNAL
  output logic o_dn_wr_valid,
  output dn_wr_req_t o_dn_wr,
  input logic i_dn_wr_ready,
  input logic i_dn_sig_valid,
  // verilator lint_off UNUSEDSIGNAL
  input dn_sig_t i_dn_sig,
  // verilator lint_on UNUSEDSIGNAL
  input logic i_dn_b_valid,
  // verilator lint_off UNUSEDSIGNAL
  input dn_b_t i_dn_b,
  // verilator lint_on UNUSEDSIGNAL

  // Reports, held until taken
  output logic o_err_rd_valid,
  output err_rpt_t o_err_rd,
  input logic i_err_rd_ready,
  output logic o_err_wr_valid,
  output err_rpt_t o_err_wr,
  input logic i_err_wr_ready,

  output logic o_idle
);

  localparam int unsigned COUNT_W = LINE_W + 1;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned MAJOR_HALF = MAJOR_W / 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] ALL_LINES = COUNT_W'(PAGE_LINES);

  typedef enum logic [3:0] {
    ST_IDLE    = 4'd0,
    ST_DRAIN   = 4'd1,
    ST_GET     = 4'd2,
    ST_LEAF    = 4'd3,
    ST_READ    = 4'd4,
    ST_BUMP    = 4'd5,
    ST_WRITE   = 4'd6,
    ST_DROP    = 4'd7,
    ST_REPORT  = 4'd8,
    ST_DONE    = 4'd9,
    ST_BUMPED  = 4'd10,
    ST_DROPPED = 4'd11
  } state_e;

  // Outgoing data writes
  typedef struct packed {
    line_t line;
    mac_t  mask;
    data_t data;
  } send_t;

  // Outgoing tag writes
  typedef struct packed {
    line_t line;
    mac_t  mac;
  } tag_write_t;

  // Page and leaf
  state_e state_r;
  state_e state_nxt;
  page_t page_r;
  logic [PAGE_ADDR_W-1:0] page_base_r;
  logic [PAGE_ADDR_W-1:0] data_base_r;
  line_addr_t ctr_base_r;
  major_t major_r;
  major_t major_next_r;
  logic [MAJOR_HALF:0] major_low_r;
  logic [PAGE_LINES-1:0][MINOR_W-1:0] minors_r;
  logic [PAGE_LINES-1:0] zero_r;
  logic [SETTLE_W-1:0] settle_r;
  logic verified_r;
  logic ok_r;

  // Abandon and its reports
  logic abandon_r;
  logic fail_r;
  logic cause_pend_r;
  err_kind_e cause_kind_r;
  addr_t cause_addr_r;
  logic rekey_pend_r;
  addr_t rekey_addr_r;

  // Read phase
  logic [COUNT_W-1:0] tag_ptr_r;
  logic [COUNT_W-1:0] aes_ptr_r;
  logic [COUNT_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] check_ptr_r;
  logic [COUNT_W-1:0] tag_out_r;
  logic [COUNT_W-1:0] aes_out_r;
  logic [COUNT_W-1:0] rd_out_r;
  logic tag_stall_r;
  logic aes_stall_r;
  logic rd_stall_r;
  logic leaf_stall_r;
  logic [PAGE_LINES-1:0] rd_arrived_r;
  logic [PAGE_LINES-1:0] aes_arrived_r;
  logic [PAGE_LINES-1:0] tag_arrived_r;
  logic check_valid_r;
  line_t check_line_r;

  // Write phase
  logic [COUNT_W-1:0] wa_ptr_r;
  logic wa_new_r;
  logic have_old_r;
  logic plain_load_r;
  data_t keystream_old_r;
  data_t plain_r;
  logic [PAGE_LINES-1:0] sealed_r;
  logic [COUNT_W-1:0] send_ptr_r;
  logic send_read_r;
  line_t send_line_r;
  logic [PAGE_LINES-1:0] signed_r;
  logic [COUNT_W-1:0] tw_ptr_r;
  logic tw_read_r;
  line_t tw_line_r;
  logic [COUNT_W-1:0] b_count_r;
  logic [PAGE_LINES-1:0] write_err_r;
  logic unsent_r;

  // Handshakes and answers
  logic take_leaf;
  logic take_tag;
  logic take_aes;
  logic take_rd;
  logic take_wr;
  logic reading;
  logic writing;
  line_t tag_line;
  line_t aes_line;
  line_t rd_line;
  line_t check_line;
  line_t wa_line;
  line_t send_line;
  line_t tw_line;
  line_t aes_rsp_line;
  line_t rd_rsp_line;
  line_t tag_rsp_line;
  line_t sig_line;
  line_t b_line;
  logic tag_left;
  logic aes_left;
  logic rd_left;
  logic check_left;
  logic wa_left;
  logic send_left;
  logic tw_left;
  logic wa_is_new;
  logic rsp_is_new;
  logic old_arrive;
  logic new_arrive;
  logic check_ready;
  logic check_issue;
  logic check_skip;
  logic mismatch;
  logic read_error;
  logic tag_error;
  logic any_fail;
  logic quiet;
  logic verified;
  logic send_issue;
  logic tw_issue;
  logic write_finished;
  data_t plain;
  data_t sealed_data;
  logic leaf_ok;

  // Page buffer ports
  logic line_we;
  line_t line_waddr;
  data_t line_wdata;
  mac_t line_whash;
  logic line_re;
  line_t line_raddr;
  data_t line_rdata;
  mac_t line_rhash;
  logic mask_we;
  line_t mask_waddr;
  mac_t mask_wdata;
  logic mask_re;
  line_t mask_raddr;
  mac_t mask_rdata;
  logic tagram_we;
  line_t tagram_waddr;
  mac_t tagram_wdata;
  logic tagram_re;
  line_t tagram_raddr;
  mac_t tagram_rdata;

  // Write queues
  send_t send_head;
  logic send_empty;
  logic send_full;
  logic [QUEUE_COUNT_W-1:0] send_count;
  tag_write_t tw_head;
  logic tw_empty;
  logic tw_full;
  logic [QUEUE_COUNT_W-1:0] tw_count;

  // Write error reports
  line_t write_err_line;

  assign reading = state_r == ST_READ;
  assign writing = state_r == ST_WRITE;

  assign take_leaf = o_leaf_req_valid && i_leaf_req_ready;
  assign take_tag = o_tag_req_valid && i_tag_req_ready;
  assign take_aes = o_aes_req_valid && i_aes_req_ready;
  assign take_rd = o_dn_rd_valid && i_dn_rd_ready;
  assign take_wr = o_dn_wr_valid && i_dn_wr_ready;

  assign tag_line = tag_ptr_r[LINE_W-1:0];
  assign aes_line = aes_ptr_r[LINE_W-1:0];
  assign rd_line = rd_ptr_r[LINE_W-1:0];
  assign check_line = check_ptr_r[LINE_W-1:0];
  assign wa_line = wa_ptr_r[LINE_W-1:0];
  assign send_line = send_ptr_r[LINE_W-1:0];
  assign tw_line = tw_ptr_r[LINE_W-1:0];
  assign tag_left = !tag_ptr_r[LINE_W];
  assign aes_left = !aes_ptr_r[LINE_W];
  assign rd_left = !rd_ptr_r[LINE_W];
  assign check_left = !check_ptr_r[LINE_W];
  assign wa_left = !wa_ptr_r[LINE_W];
  assign send_left = !send_ptr_r[LINE_W];
  assign tw_left = !tw_ptr_r[LINE_W];

  assign aes_rsp_line = i_aes_rsp.tag[LINE_W-1:0];
  assign rd_rsp_line = i_dn_rsp.tag[LINE_W-1:0];
  assign tag_rsp_line = i_tag_rsp.tag[LINE_W-1:0];
  assign sig_line = i_dn_sig.tag[LINE_W-1:0];
  assign b_line = i_dn_b.tag[LINE_W-1:0];

  assign leaf_ok = i_leaf_rsp_valid && i_leaf_rsp.status == CTR_OK;

  // Request tags: slot marker, slot, line
  function automatic req_tag_t line_tag(line_t line);
    return {1'b1, SLOT, line};
  endfunction

  // Leaf requests
  assign o_leaf_req_valid = state_r == ST_GET || state_r == ST_DROP
                            || (state_r == ST_BUMP && (!i_cfg.lockdown || leaf_stall_r));

  always_comb begin
    o_leaf_req = '0;
    o_leaf_req.slot = SLOT;
    o_leaf_req.page = page_r;
    case (state_r)
      ST_BUMP: o_leaf_req.kind = CTR_LEAF_BUMP;
      ST_DROP: o_leaf_req.kind = CTR_LEAF_DROP;
      default: o_leaf_req.kind = CTR_LEAF_GET;
    endcase
  end

  // Tag reads in the read phase, tag writes in the write phase
  assign o_tag_req_valid = (reading && tag_left && !zero_r[tag_line] && (!abandon_r || tag_stall_r))
                           || (writing && !tw_empty);

  always_comb begin
    o_tag_req = '0;
    if (writing) begin
      o_tag_req.tag  = line_tag(tw_head.line);
      o_tag_req.kind = TAG_WRITE;
      o_tag_req.line = {page_r, tw_head.line};
      o_tag_req.mac  = tw_head.mac;
    end else begin
      o_tag_req.tag  = line_tag(tag_line);
      o_tag_req.kind = TAG_READ;
      o_tag_req.line = {page_r, tag_line};
    end
  end

  // Keystream and mask requests: old counters to verify, then old and new per line to re-encrypt
  assign wa_is_new = wa_new_r || zero_r[wa_line];

  assign o_aes_req_valid = (reading && aes_left && !zero_r[aes_line] && (!abandon_r || aes_stall_r))
                           || (writing && wa_left);

  always_comb begin
    o_aes_req = '0;
    o_aes_req.kind = AES_DATA;
    if (writing) begin
      o_aes_req.tag = line_tag(wa_line);
      o_aes_req.where = {page_base_r, wa_line};
      o_aes_req.nonce = wa_is_new ? {2'b0, major_next_r, MINOR_W'(0)}
                                  : {2'b0, major_r, minors_r[wa_line]};
    end else begin
      o_aes_req.tag   = line_tag(aes_line);
      o_aes_req.where = {page_base_r, aes_line};
      o_aes_req.nonce = {2'b0, major_r, minors_r[aes_line]};
    end
  end

  // Line reads
  assign o_dn_rd_valid = reading && rd_left && !zero_r[rd_line] && (!abandon_r || rd_stall_r);

  always_comb begin
    o_dn_rd = '0;
    o_dn_rd.tag = line_tag(rd_line);
    o_dn_rd.kind = DN_DATA;
    o_dn_rd.addr = {page_base_r, rd_line, 6'd0};
  end

  // Answers of the read phase
  assign read_error = reading && i_dn_rsp_valid && i_dn_rsp.error;
  assign tag_error = reading && i_tag_rsp_valid && i_tag_rsp.status != TAG_OK;

  // Check lines in order once all three answers of a line are in
  assign check_ready = rd_arrived_r[check_line] && aes_arrived_r[check_line]
                       && tag_arrived_r[check_line];
  assign check_skip = reading && check_left && !abandon_r && zero_r[check_line];
  assign check_issue = reading && check_left && !abandon_r && !zero_r[check_line] && check_ready;
  assign mismatch = check_valid_r && ((line_rhash ^ mask_rdata) != tagram_rdata);
  assign any_fail = mismatch || read_error || tag_error;

  assign quiet = tag_out_r == '0 && aes_out_r == '0 && rd_out_r == '0 && !o_tag_req_valid
                 && !o_aes_req_valid && !o_dn_rd_valid && !check_valid_r;
  assign verified = reading && !abandon_r && !any_fail && !check_left && !check_valid_r;

  // Write phase: an old answer opens the line, the new answer seals it
  assign rsp_is_new = have_old_r || zero_r[aes_rsp_line];
  assign old_arrive = writing && i_aes_rsp_valid && !rsp_is_new;
  assign new_arrive = writing && i_aes_rsp_valid && rsp_is_new;

  always_comb begin
    if (zero_r[aes_rsp_line]) begin
      plain = '0;
    end else if (plain_load_r) begin
      plain = line_rdata ^ keystream_old_r;
    end else begin
      plain = plain_r;
    end
  end

  assign sealed_data = plain ^ i_aes_rsp.keystream;

  // Send sealed lines in order, reading the buffer when the old answers leave it free
  assign send_issue = writing && send_left && sealed_r[send_line] && !old_arrive
                      && (int'(send_count) + int'(send_read_r) < QUEUE_DEPTH);
  assign tw_issue = writing && tw_left && signed_r[tw_line]
                    && (int'(tw_count) + int'(tw_read_r) < QUEUE_DEPTH);

  assign write_finished = !send_left && !send_read_r && send_empty && b_count_r == ALL_LINES
                          && !tw_left && !tw_read_r && tw_empty;

  // Page buffer port selection
  always_comb begin
    line_we = 1'b0;
    line_waddr = rd_rsp_line;
    line_wdata = i_dn_rsp.data;
    line_whash = i_dn_rsp.hash;
    if (reading) begin
      line_we = i_dn_rsp_valid && !i_dn_rsp.error;
    end else if (new_arrive) begin
      line_we = 1'b1;
      line_waddr = aes_rsp_line;
      line_wdata = sealed_data;
      line_whash = '0;
    end

    line_re = check_issue || old_arrive || send_issue;
    if (old_arrive) line_raddr = aes_rsp_line;
    else if (send_issue) line_raddr = send_line;
    else line_raddr = check_line;

    mask_we = (reading || writing) && i_aes_rsp_valid && (reading || rsp_is_new);
    mask_waddr = aes_rsp_line;
    mask_wdata = i_aes_rsp.mask;
    mask_re = check_issue || send_issue;
    mask_raddr = writing ? send_line : check_line;

    tagram_we = (reading && i_tag_rsp_valid && !tag_error) || (writing && i_dn_sig_valid);
    tagram_waddr = writing ? sig_line : tag_rsp_line;
    tagram_wdata = writing ? i_dn_sig.mac : i_tag_rsp.mac;
    tagram_re = check_issue || tw_issue;
    tagram_raddr = writing ? tw_line : check_line;
  end

  imc_mee_rekey_buffer u_buffer (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_line_we(line_we),
    .i_line_waddr(line_waddr),
    .i_line_wdata(line_wdata),
    .i_line_whash(line_whash),
    .i_line_re(line_re),
    .i_line_raddr(line_raddr),
    .o_line_rdata(line_rdata),
    .o_line_rhash(line_rhash),
    .i_mask_we(mask_we),
    .i_mask_waddr(mask_waddr),
    .i_mask_wdata(mask_wdata),
    .i_mask_re(mask_re),
    .i_mask_raddr(mask_raddr),
    .o_mask_rdata(mask_rdata),
    .i_tag_we(tagram_we),
    .i_tag_waddr(tagram_waddr),
    .i_tag_wdata(tagram_wdata),
    .i_tag_re(tagram_re),
    .i_tag_raddr(tagram_raddr),
    .o_tag_rdata(tagram_rdata)
  );

  // Sealed lines wait here for the downstream master
  imc_fifo #(
    .WIDTH($bits(send_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_send (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (send_read_r),
    .i_data ({send_line_r, mask_rdata, line_rdata}),
    .o_full (send_full),
    .i_pop  (take_wr),
    .o_data (send_head),
    .o_empty(send_empty),
    .o_count(send_count)
  );

  assign o_dn_wr_valid = !send_empty;

  always_comb begin
    o_dn_wr = '0;
    o_dn_wr.tag = line_tag(send_head.line);
    o_dn_wr.kind = DN_DATA;
    o_dn_wr.addr = {page_base_r, send_head.line, 6'd0};
    o_dn_wr.data = send_head.data;
    o_dn_wr.strb = '1;
    o_dn_wr.mask = send_head.mask;
  end

  // Data tags wait here for the tag cache
  imc_fifo #(
    .WIDTH($bits(tag_write_t)),
    .DEPTH(QUEUE_DEPTH)
  ) u_tag_writes (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (tw_read_r),
    .i_data ({tw_line_r, tagram_rdata}),
    .o_full (tw_full),
    .i_pop  (writing && take_tag),
    .o_data (tw_head),
    .o_empty(tw_empty),
    .o_count(tw_count)
  );

  // Slot state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_take) state_nxt = ST_DRAIN;
      ST_DRAIN: begin
        if (i_cfg.lockdown) state_nxt = ST_REPORT;
        else if (settle_r == '0 && i_drained) state_nxt = ST_GET;
      end
      ST_GET:   if (take_leaf) state_nxt = ST_LEAF;
      ST_LEAF: begin
        if (leaf_ok) state_nxt = i_cfg.lockdown ? ST_DROP : ST_READ;
        else if (i_leaf_rsp_valid) state_nxt = ST_REPORT;
      end
      ST_READ: begin
        if (abandon_r && quiet) state_nxt = ST_DROP;
        else if (verified) state_nxt = ST_BUMP;
      end
      ST_BUMP: begin
        if (take_leaf) state_nxt = ST_BUMPED;
        else if (i_cfg.lockdown && !leaf_stall_r) state_nxt = ST_DROP;
      end
      // Write nothing before the counter cache has made the bump, and abandon if it failed
      ST_BUMPED: begin
        if (leaf_ok) state_nxt = ST_WRITE;
        else if (i_leaf_rsp_valid) state_nxt = ST_REPORT;
      end
      ST_WRITE: if (write_finished && write_err_r == '0) state_nxt = ST_DONE;
      ST_DROP:  if (take_leaf) state_nxt = ST_DROPPED;
      ST_DROPPED: begin
        if (i_leaf_rsp_valid) state_nxt = ST_REPORT;
      end
      ST_REPORT: begin
        if ((!cause_pend_r || i_err_rd_ready) && (!rekey_pend_r || i_err_wr_ready)) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE:  if (i_done_grant) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Page, leaf and outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_r       <= '0;
      page_base_r  <= '0;
      data_base_r  <= '0;
      ctr_base_r   <= '0;
      major_r      <= '0;
      major_next_r <= '0;
      major_low_r  <= '0;
      minors_r     <= '0;
      zero_r       <= '0;
      settle_r     <= '0;
      verified_r   <= 1'b0;
      ok_r         <= 1'b0;
    end else begin
      if (state_r == ST_IDLE && i_take) begin
        page_r      <= i_page;
        data_base_r <= i_cfg.data_base;
        ctr_base_r  <= i_cfg.ctr_base;
        settle_r    <= SETTLE_W'(SETTLE_CYCLES);
        verified_r  <= 1'b0;
        ok_r        <= 1'b0;
      end else if (settle_r != '0) begin
        settle_r <= settle_r - 1'b1;
      end

      // Place the page from registers, keeping the adds off the ports
      if (state_r == ST_DRAIN) page_base_r <= data_base_r + PAGE_ADDR_W'(page_r);
      if (state_r == ST_LEAF && leaf_ok) begin
        major_r  <= i_leaf_rsp.leaf.major;
        minors_r <= i_leaf_rsp.leaf.minors;
        for (int line = 0; line < PAGE_LINES; line++) begin
          zero_r[line] <= i_leaf_rsp.leaf.major == '0 && i_leaf_rsp.leaf.minors[line] == '0;
        end
      end
      // Add one to the major in two halves over two cycles of the read phase, which lasts at
      // least a cycle per line, to keep a 64-bit carry chain out of one cycle
      if (reading) begin
        major_low_r <= {1'b0, major_r[MAJOR_HALF-1:0]} + 1'b1;
        major_next_r <= {
          major_r[MAJOR_W-1:MAJOR_HALF] + MAJOR_HALF'(major_low_r[MAJOR_HALF]),
          major_low_r[MAJOR_HALF-1:0]
        };
      end
      if (verified) verified_r <= 1'b1;
      if (state_r == ST_WRITE && state_nxt == ST_DONE) ok_r <= !unsent_r;
    end
  end

  // Failure, abandon and the reports of an abandoned page
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandon_r    <= 1'b0;
      fail_r       <= 1'b0;
      cause_pend_r <= 1'b0;
      cause_kind_r <= ERR_READ;
      cause_addr_r <= '0;
      rekey_pend_r <= 1'b0;
      rekey_addr_r <= '0;
    end else begin
      if (state_r == ST_IDLE && i_take) begin
        abandon_r    <= 1'b0;
        fail_r       <= 1'b0;
        cause_pend_r <= 1'b0;
        rekey_pend_r <= 1'b0;
      end
      if (state_r == ST_DRAIN) rekey_addr_r <= {ctr_base_r + LINE_ADDR_W'(page_r), 6'd0};
      if (reading && (any_fail || i_cfg.lockdown)) abandon_r <= 1'b1;
      if (reading && any_fail && !fail_r) begin
        fail_r <= 1'b1;
        if (mismatch) begin
          cause_pend_r <= 1'b1;
          cause_kind_r <= ERR_DATA_TAG;
          cause_addr_r <= {page_base_r, check_line_r, 6'd0};
          rekey_addr_r <= {page_base_r, check_line_r, 6'd0};
        end else if (read_error) begin
          cause_pend_r <= 1'b1;
          cause_kind_r <= ERR_READ;
          cause_addr_r <= {page_base_r, rd_rsp_line, 6'd0};
          rekey_addr_r <= {page_base_r, rd_rsp_line, 6'd0};
        end else begin
          rekey_addr_r <= {page_base_r, tag_rsp_line, 6'd0};
        end
      end
      if (state_r != ST_REPORT && state_nxt == ST_REPORT) rekey_pend_r <= 1'b1;
      if (state_r == ST_REPORT && i_err_rd_ready) cause_pend_r <= 1'b0;
      if (state_r == ST_REPORT && i_err_wr_ready) rekey_pend_r <= 1'b0;
    end
  end

  // Read phase pointers, requests in flight and stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_ptr_r     <= '0;
      aes_ptr_r     <= '0;
      rd_ptr_r      <= '0;
      check_ptr_r   <= '0;
      tag_out_r     <= '0;
      aes_out_r     <= '0;
      rd_out_r      <= '0;
      tag_stall_r   <= 1'b0;
      aes_stall_r   <= 1'b0;
      rd_stall_r    <= 1'b0;
      leaf_stall_r  <= 1'b0;
      rd_arrived_r  <= '0;
      aes_arrived_r <= '0;
      tag_arrived_r <= '0;
      check_valid_r <= 1'b0;
      check_line_r  <= '0;
    end else begin
      tag_stall_r   <= o_tag_req_valid && !i_tag_req_ready;
      aes_stall_r   <= o_aes_req_valid && !i_aes_req_ready;
      rd_stall_r    <= o_dn_rd_valid && !i_dn_rd_ready;
      leaf_stall_r  <= o_leaf_req_valid && !i_leaf_req_ready;
      check_valid_r <= check_issue;
      check_line_r  <= check_line;
      if (state_r == ST_LEAF) begin
        tag_ptr_r     <= '0;
        aes_ptr_r     <= '0;
        rd_ptr_r      <= '0;
        check_ptr_r   <= '0;
        rd_arrived_r  <= '0;
        aes_arrived_r <= '0;
        tag_arrived_r <= '0;
      end else if (reading) begin
        if (tag_left && (zero_r[tag_line] || take_tag)) tag_ptr_r <= tag_ptr_r + 1'b1;
        if (aes_left && (zero_r[aes_line] || take_aes)) aes_ptr_r <= aes_ptr_r + 1'b1;
        if (rd_left && (zero_r[rd_line] || take_rd)) rd_ptr_r <= rd_ptr_r + 1'b1;
        if (check_skip || check_issue) check_ptr_r <= check_ptr_r + 1'b1;
        if (i_dn_rsp_valid) rd_arrived_r[rd_rsp_line] <= 1'b1;
        if (i_aes_rsp_valid) aes_arrived_r[aes_rsp_line] <= 1'b1;
        if (i_tag_rsp_valid) tag_arrived_r[tag_rsp_line] <= 1'b1;
      end
      if (reading) begin
        tag_out_r <= tag_out_r + COUNT_W'(take_tag) - COUNT_W'(i_tag_rsp_valid);
        aes_out_r <= aes_out_r + COUNT_W'(take_aes) - COUNT_W'(i_aes_rsp_valid);
        rd_out_r  <= rd_out_r + COUNT_W'(take_rd) - COUNT_W'(i_dn_rsp_valid);
      end
    end
  end

  // Write phase: keystream requests, sealing, sends, tag writes and B. A write held back by
  // lockdown leaves the page half written, so the slot ends without success and without a
  // write report.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wa_ptr_r     <= '0;
      wa_new_r     <= 1'b0;
      have_old_r   <= 1'b0;
      plain_load_r <= 1'b0;
      sealed_r     <= '0;
      send_ptr_r   <= '0;
      send_read_r  <= 1'b0;
      send_line_r  <= '0;
      signed_r     <= '0;
      tw_ptr_r     <= '0;
      tw_read_r    <= 1'b0;
      tw_line_r    <= '0;
      b_count_r    <= '0;
      write_err_r  <= '0;
      unsent_r     <= 1'b0;
    end else begin
      plain_load_r <= old_arrive;
      send_read_r  <= send_issue;
      send_line_r  <= send_line;
      tw_read_r    <= tw_issue;
      tw_line_r    <= tw_line;
      if (state_r == ST_BUMP) begin
        wa_ptr_r   <= '0;
        wa_new_r   <= 1'b0;
        have_old_r <= 1'b0;
        sealed_r   <= '0;
        send_ptr_r <= '0;
        signed_r   <= '0;
        tw_ptr_r   <= '0;
        b_count_r  <= '0;
        unsent_r   <= 1'b0;
      end else if (writing) begin
        if (take_aes) begin
          if (wa_is_new) begin
            wa_ptr_r <= wa_ptr_r + 1'b1;
            wa_new_r <= 1'b0;
          end else begin
            wa_new_r <= 1'b1;
          end
        end
        if (old_arrive) have_old_r <= 1'b1;
        if (new_arrive) begin
          have_old_r <= 1'b0;
          sealed_r[aes_rsp_line] <= 1'b1;
        end
        if (send_issue) send_ptr_r <= send_ptr_r + 1'b1;
        if (i_dn_sig_valid) signed_r[sig_line] <= 1'b1;
        if (tw_issue) tw_ptr_r <= tw_ptr_r + 1'b1;
        if (i_dn_b_valid) b_count_r <= b_count_r + 1'b1;
        if (i_dn_b_valid && i_dn_b.unsent) unsent_r <= 1'b1;
      end
      if (writing && i_dn_b_valid && i_dn_b.error) write_err_r[b_line] <= 1'b1;
      if (o_err_wr_valid && i_err_wr_ready && !rekey_pend_r) begin
        write_err_r[write_err_line] <= 1'b0;
      end
    end
  end

  // Keystream of the opened line and its plaintext
  always_ff @(posedge i_clk) begin
    if (old_arrive) keystream_old_r <= i_aes_rsp.keystream;
    if (plain_load_r) plain_r <= line_rdata ^ keystream_old_r;
  end

  // Lowest line with a write error still to report
  always_comb begin
    write_err_line = '0;
    for (int line = PAGE_LINES - 1; line >= 0; line--) begin
      if (write_err_r[line]) write_err_line = LINE_W'(line);
    end
  end

  // Reports
  assign o_err_rd_valid = state_r == ST_REPORT && cause_pend_r;

  always_comb begin
    o_err_rd.valid = o_err_rd_valid;
    o_err_rd.kind  = cause_kind_r;
    o_err_rd.addr  = cause_addr_r;
  end

  assign o_err_wr_valid = (state_r == ST_REPORT && rekey_pend_r) || write_err_r != '0;

  always_comb begin
    o_err_wr.valid = o_err_wr_valid;
    if (state_r == ST_REPORT && rekey_pend_r) begin
      o_err_wr.kind = ERR_REKEY;
      o_err_wr.addr = rekey_addr_r;
    end else begin
      o_err_wr.kind = ERR_WRITE;
      o_err_wr.addr = {page_base_r, write_err_line, 6'd0};
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_page = page_r;
  assign o_done_valid = state_r == ST_DONE;
  assign o_done_ok = ok_r;
  assign o_idle = state_r == ST_IDLE;

  // verilog_format: off
`ifndef SYNTHESIS
  a_take_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> state_r == ST_IDLE)
    else $error("slot %0d taken while busy", SLOT);
  a_write_verified: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_wr_valid || (o_tag_req_valid && o_tag_req.kind == TAG_WRITE)
    || (o_leaf_req_valid && o_leaf_req.kind == CTR_LEAF_BUMP) |-> verified_r)
    else $error("slot %0d writes before every line verified", SLOT);
  a_write_after_bump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_wr_valid |-> writing)
    else $error("slot %0d writes outside its write phase", SLOT);
  // Checks that look ahead start out of reset, because disable iff misses a reset of one edge
  a_leaf_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_leaf_req_valid && !i_leaf_req_ready |=> o_leaf_req_valid && $stable(o_leaf_req))
    else $error("slot %0d leaf request changed while stalled", SLOT);
  a_tag_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tag_req_valid && !i_tag_req_ready |=> o_tag_req_valid && $stable(o_tag_req))
    else $error("slot %0d tag request changed while stalled", SLOT);
  a_aes_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(o_aes_req))
    else $error("slot %0d AES request changed while stalled", SLOT);
  a_rd_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_rd_valid && !i_dn_rd_ready |=> o_dn_rd_valid && $stable(o_dn_rd))
    else $error("slot %0d read changed while stalled", SLOT);
  a_wr_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dn_wr_valid && !i_dn_wr_ready |=> o_dn_wr_valid && $stable(o_dn_wr))
    else $error("slot %0d write changed while stalled", SLOT);
  a_leaf_answer_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_leaf_rsp_valid |-> state_r == ST_LEAF || state_r == ST_BUMPED || state_r == ST_DROPPED)
    else $error("slot %0d leaf answer not expected", SLOT);
  a_write_after_bump_ok: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    writing && !$past(writing) |-> $past(state_r == ST_BUMPED && leaf_ok))
    else $error("slot %0d writes without a successful bump", SLOT);
  a_read_answer_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dn_rsp_valid |-> reading && rd_out_r != '0 && !rd_arrived_r[rd_rsp_line])
    else $error("slot %0d read answer not expected", SLOT);
  a_tag_answer_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_rsp_valid |-> reading && tag_out_r != '0 && !tag_arrived_r[tag_rsp_line])
    else $error("slot %0d tag answer not expected", SLOT);
  a_aes_answer_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aes_rsp_valid |-> (reading && aes_out_r != '0 && !aes_arrived_r[aes_rsp_line])
                        || (writing && !sealed_r[aes_rsp_line]))
    else $error("slot %0d AES answer not expected", SLOT);
  a_sig_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dn_sig_valid |-> writing && !signed_r[sig_line])
    else $error("slot %0d data tag not expected", SLOT);
  a_b_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dn_b_valid |-> writing && b_count_r < ALL_LINES)
    else $error("slot %0d B not expected", SLOT);
  a_check_arrived: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_issue |-> rd_arrived_r[check_line] && aes_arrived_r[check_line]
                    && tag_arrived_r[check_line])
    else $error("slot %0d checks a line before its answers", SLOT);
  a_send_sealed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_issue |-> sealed_r[send_line])
    else $error("slot %0d sends a line that is not sealed", SLOT);
  a_open_verified: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    old_arrive |-> rd_arrived_r[aes_rsp_line] && !zero_r[aes_rsp_line])
    else $error("slot %0d opens a line it did not read", SLOT);
  a_send_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_read_r |-> !send_full)
    else $error("slot %0d send queue overflow", SLOT);
  a_tag_write_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tw_read_r |-> !tw_full)
    else $error("slot %0d tag write queue overflow", SLOT);
  a_lock_until_done: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_busy && !(o_done_valid && i_done_grant) |=> o_busy && $stable(o_page))
    else $error("slot %0d dropped its page before done", SLOT);
`endif
  // verilog_format: on

endmodule
