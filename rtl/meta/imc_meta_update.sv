// Metadata line-field updates

module imc_meta_update
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned BANKS = 4,
  localparam int unsigned BANK_W = (PAGE_LINES / BANKS) * FIELD_BITS
) (
  input logic i_clk,
  input logic i_rst_n,

  // Write placed by the lookup
  input logic i_place_valid,
  input logic [WTAG_W-1:0] i_place_wtag,
  input logic [ROW_W-1:0] i_place_row,
  input page_t i_place_page,
  input line_t i_place_line,
  input field_t i_place_field,
  input logic [GRAN_W-1:0] i_place_granules,
  input logic i_place_zero,

  // Downstream response of a foreground write
  input logic i_b_valid,
  input logic [WTAG_W-1:0] i_b_wtag,
  input logic i_b_error,

  // Bank access
  input logic [BANKS-1:0] i_bank_rd_free,
  input logic [BANKS-1:0] i_bank_wr_free,
  input logic i_commit_block,
  input logic i_last_kill,
  input logic [BANKS-1:0][BANK_W-1:0] i_bank_rdata,
  output logic o_rd_en,
  output logic [1:0] o_rd_bank,
  output logic [ROW_W-1:0] o_rd_row,
  output logic o_wr_en,
  output logic [1:0] o_wr_bank,
  output logic [ROW_W-1:0] o_wr_row,
  output logic [BANK_W-1:0] o_wr_data,

  // Update in progress, for the caller's conflict checks
  output logic o_cur_valid,
  output logic [ROW_W-1:0] o_cur_row,

  // Field written
  output logic o_commit,
  output logic [ROW_W-1:0] o_commit_row,
  output logic [WTAG_W-1:0] o_commit_wtag,
  output logic o_commit_error,
  output logic o_commit_last,
  output logic [GRAN_W-1:0] o_commit_granules,
  output page_t o_commit_page,
  output line_t o_commit_line,

  output logic o_busy,
  output logic o_urgent
);

  localparam int unsigned WTAGS = 1 << WTAG_W;
  localparam int unsigned QUEUE_CNT_W = $clog2(WTAGS + 1);
  localparam int unsigned WAIT_LIMIT = 6;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    page_t page;
    line_t line;
    field_t field;
    logic [GRAN_W-1:0] granules;
  } placed_t;

  // A queued update carries the row and bank of its write, so the start of an update
  // reads them from the queue and not through the table of placed writes
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [1:0] bank;
    logic error;
    logic [WTAG_W-1:0] wtag;
  } queued_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_MERGE,
    ST_HOLD
  } state_e;

  placed_t placed_r[WTAGS];
  state_e state_r;
  logic [WTAG_W-1:0] cur_wtag_r;
  logic cur_error_r;
  logic cur_from_last_r;
  placed_t cur_r;
  logic [BANK_W-1:0] hold_r;
  logic last_valid_r;
  logic [ROW_W-1:0] last_row_r;
  logic [1:0] last_bank_r;
  logic [BANK_W-1:0] last_data_r;
  logic [2:0] wait_r;
  logic pick_zero_r;
  logic [WTAGS-1:0] outstanding_r;
  logic [WTAGS-1:0] same_row;

  logic bq_empty;
  logic bq_full;
  queued_t bq_push;
  queued_t bq_data;
  logic [QUEUE_CNT_W-1:0] bq_count;
  logic zq_stage_valid_r;
  queued_t zq_stage_r;
  logic zq_empty;
  logic zq_full;
  queued_t zq_push;
  queued_t zq_data;
  logic [QUEUE_CNT_W-1:0] zq_count;

  logic load;
  logic load_zero_queue;
  logic head_valid_r;
  queued_t head_r;
  logic head_valid;
  logic [WTAG_W-1:0] head_wtag;
  logic head_error;
  logic [ROW_W-1:0] head_row;
  logic [1:0] head_bank;
  placed_t head;
  logic head_bypass;
  logic start;
  logic [BANK_W-1:0] merge_base;
  logic [BANK_W-1:0] merged;
  field_t new_field;
  logic write_ok;
  logic unused_counts;

  assign bq_push = '{
          row: placed_r[i_b_wtag].row,
          bank: placed_r[i_b_wtag].line[1:0],
          error: i_b_error,
          wtag: i_b_wtag
      };
  assign zq_push = '{
          row: i_place_row,
          bank: i_place_line[1:0],
          error: 1'b0,
          wtag: i_place_wtag
      };

  // Stage a zero-code placement for a cycle, because the lookup decides it late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zq_stage_valid_r <= 1'b0;
    end else begin
      zq_stage_valid_r <= i_place_valid && i_place_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    zq_stage_r <= zq_push;
  end

  // Responses and zero-code placements wait in arrival order
  imc_fifo #(
    .WIDTH($bits(queued_t)),
    .DEPTH(WTAGS)
  ) u_b_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_b_valid),
    .i_data (bq_push),
    .o_full (bq_full),
    .i_pop  (load && !load_zero_queue),
    .o_data (bq_data),
    .o_empty(bq_empty),
    .o_count(bq_count)
  );

  imc_fifo #(
    .WIDTH($bits(queued_t)),
    .DEPTH(WTAGS)
  ) u_zero_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (zq_stage_valid_r),
    .i_data (zq_stage_r),
    .o_full (zq_full),
    .i_pop  (load && load_zero_queue),
    .o_data (zq_data),
    .o_empty(zq_empty),
    .o_count(zq_count)
  );

  // Record every placed write by its tag
  always_ff @(posedge i_clk) begin
    if (i_place_valid) begin
      placed_r[i_place_wtag] <= '{
          row: i_place_row,
          page: i_place_page,
          line: i_place_line,
          field: i_place_field,
          granules: i_place_granules
      };
    end
  end

  // Track placed writes, so the last one of an entry unpins it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      if (write_ok) outstanding_r[cur_wtag_r] <= 1'b0;
      if (i_place_valid) outstanding_r[i_place_wtag] <= 1'b1;
    end
  end

  always_comb begin
    for (int wtag = 0; wtag < WTAGS; wtag++) begin
      same_row[wtag] = outstanding_r[wtag] && (placed_r[wtag].row == cur_r.row)
                       && (WTAG_W'(wtag) != cur_wtag_r);
    end
  end

  // Take the next update into the head register, alternating between the queues. The head is
  // loaded only while empty, so the bank choice of the lookup never reaches the queue counts.
  assign load = !head_valid_r && (!bq_empty || !zq_empty);
  assign load_zero_queue = !zq_empty && (bq_empty || pick_zero_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      pick_zero_r  <= 1'b0;
    end else begin
      if (load) begin
        head_valid_r <= 1'b1;
        pick_zero_r  <= !load_zero_queue;
      end else if (start) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) head_r <= load_zero_queue ? zq_data : bq_data;
  end

  // Start the head update once its bank is free
  always_comb begin
    head_valid = head_valid_r;
    head_wtag = head_r.wtag;
    head_error = head_r.error;
    head_row = head_r.row;
    head_bank = head_r.bank;
    head = placed_r[head_wtag];
    head_bypass = last_valid_r && (last_row_r == head_row) && (last_bank_r == head_bank);
    start = (state_r == ST_IDLE) && head_valid && (head_bypass || i_bank_rd_free[head_bank]);
  end

  // Merge the new field into the bank row
  always_comb begin
    // A failed write leaves POISON, at offset 0 in a packed page and at 4L in an unpacked one
    new_field = cur_r.field;
    if (cur_error_r) begin
      new_field.code = CODE_POISON;
      if (cur_r.granules != '0) new_field.offset = '0;
    end
    merge_base = cur_from_last_r ? last_data_r : i_bank_rdata[cur_r.line[1:0]];
    if (state_r == ST_HOLD) merge_base = hold_r;
    merged = merge_base;
    if (state_r != ST_HOLD) merged[cur_r.line[5:2]*FIELD_BITS+:FIELD_BITS] = new_field;
    write_ok = (state_r != ST_IDLE) && i_bank_wr_free[cur_r.line[1:0]] && !i_commit_block;
  end

  // Sequence read, merge and write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      last_valid_r <= 1'b0;
      wait_r <= '0;
    end else begin
      if (start) begin
        state_r <= ST_MERGE;
      end else if (write_ok) begin
        state_r <= ST_IDLE;
      end else if (state_r == ST_MERGE) begin
        state_r <= ST_HOLD;
      end

      if (i_last_kill) last_valid_r <= 1'b0;
      else if (write_ok) last_valid_r <= 1'b1;

      if (start || write_ok || !head_valid && (state_r == ST_IDLE)) wait_r <= '0;
      else if (wait_r != 3'd7) wait_r <= wait_r + 1'b1;
    end
  end

  // Update registers need no reset
  always_ff @(posedge i_clk) begin
    if (start) begin
      cur_r <= head;
      cur_wtag_r <= head_wtag;
      cur_error_r <= head_error;
      cur_from_last_r <= head_bypass;
    end
    if (state_r == ST_MERGE) hold_r <= merged;
    if (write_ok) begin
      last_row_r  <= cur_r.row;
      last_bank_r <= cur_r.line[1:0];
      last_data_r <= merged;
    end
  end

  assign unused_counts = ^{bq_count, zq_count};

  assign o_rd_en = start && !head_bypass;
  assign o_rd_bank = head_bank;
  assign o_rd_row = head_row;
  assign o_wr_en = write_ok;
  assign o_wr_bank = cur_r.line[1:0];
  assign o_wr_row = cur_r.row;
  assign o_wr_data = merged;

  assign o_cur_valid = (state_r != ST_IDLE);
  assign o_cur_row = cur_r.row;

  assign o_commit = write_ok;
  assign o_commit_row = cur_r.row;
  assign o_commit_wtag = cur_wtag_r;
  assign o_commit_error = cur_error_r;
  assign o_commit_last = !(|same_row);
  assign o_commit_granules = cur_r.granules;
  assign o_commit_page = cur_r.page;
  assign o_commit_line = cur_r.line;

  assign o_busy = !bq_empty || zq_stage_valid_r || !zq_empty || head_valid_r
                  || (state_r != ST_IDLE);
  assign o_urgent = (wait_r >= 3'(WAIT_LIMIT));

`ifndef SYNTHESIS
  a_b_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !bq_full)
  else $error("field update queue overflow");
  a_zero_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zq_stage_valid_r |-> !zq_full)
  else $error("zero update queue overflow");
  a_commit_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok |-> outstanding_r[cur_wtag_r])
  else $error("field written for a write that was not placed");
  a_place_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_place_valid |-> !outstanding_r[i_place_wtag])
  else $error("write placed twice under one tag");
  a_queued_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (head_row == head.row) && (head_bank == head.line[1:0]))
  else $error("queued update differs from its placed write");
  a_merge_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok |-> !$isunknown(merged))
  else $error("field row written with unknown bits");
`endif

endmodule
