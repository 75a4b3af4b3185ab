// Metadata entry RAMs

module imc_meta_rams
  import imc_pkg::*;
#(
  parameter int unsigned META_ENTRIES = 512,
  localparam int unsigned ROW_W = $clog2(META_ENTRIES),
  localparam int unsigned BANKS = 4,
  localparam int unsigned BANK_W = (PAGE_LINES / BANKS) * FIELD_BITS
) (
  input logic i_clk,

  // Lookup: every pointer and one line-field bank
  input logic i_lookup_en,
  input logic [ROW_W-1:0] i_lookup_row,
  input logic [1:0] i_lookup_bank,

  // Whole-entry access on every RAM
  input logic i_whole_en,
  input logic i_whole_we,
  input logic [ROW_W-1:0] i_whole_row,
  input entry_t i_whole_entry,

  // One pointer written for a new chunk
  input logic i_ptr_we,
  input logic [ROW_W-1:0] i_ptr_row,
  input logic [2:0] i_ptr_idx,
  input chunk_t i_ptr_chunk,

  // Field update read and write
  input logic i_field_re,
  input logic [1:0] i_field_rd_bank,
  input logic [ROW_W-1:0] i_field_rd_row,
  input logic i_field_we,
  input logic [1:0] i_field_wr_bank,
  input logic [ROW_W-1:0] i_field_wr_row,
  input logic [BANK_W-1:0] i_field_wdata,

  output chunk_t [PAGE_CHUNKS-1:0] o_ptr,
  output logic [BANKS-1:0][BANK_W-1:0] o_bank
);

  logic [PAGE_CHUNKS-1:0] ptr_sel;
  logic [PAGE_CHUNKS-1:0] ptr_en;
  logic [PAGE_CHUNKS-1:0] ptr_we;
  logic [PAGE_CHUNKS-1:0][ROW_W-1:0] ptr_addr;
  chunk_t [PAGE_CHUNKS-1:0] ptr_wdata;
  logic [BANKS-1:0] lookup_sel;
  logic [BANKS-1:0] field_wr_sel;
  logic [BANKS-1:0] field_rd_sel;
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][ROW_W-1:0] bank_addr;
  logic [BANKS-1:0][BANK_W-1:0] bank_wdata;
  logic [BANKS-1:0][BANK_W-1:0] whole_rows;
  logic unused_header;

  // The header lives in flops outside the RAMs
  assign unused_header = ^i_whole_entry.header;

  // Spread the entry fields over the banks by line index
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int slot = 0; slot < PAGE_LINES / BANKS; slot++) begin
        whole_rows[bank][slot*FIELD_BITS+:FIELD_BITS] = i_whole_entry.field[slot*BANKS+bank];
      end
    end
  end

  // Select the pointer RAM ports. The users of a RAM are exclusive (see the assertions), so
  // each address is an AND-OR of their rows, and the late port choices pass two gates only.
  always_comb begin
    for (int idx = 0; idx < PAGE_CHUNKS; idx++) begin
      ptr_sel[idx] = i_ptr_we && (i_ptr_idx == 3'(idx));
      ptr_en[idx] = i_whole_en || ptr_sel[idx] || i_lookup_en;
      ptr_we[idx] = (i_whole_en && i_whole_we) || ptr_sel[idx];
      ptr_addr[idx] = ({ROW_W{i_whole_en}} & i_whole_row) | ({ROW_W{ptr_sel[idx]}} & i_ptr_row)
                      | ({ROW_W{i_lookup_en}} & i_lookup_row);
    end
  end

  // Select the line-field bank ports in the same way
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      lookup_sel[bank] = i_lookup_en && (i_lookup_bank == 2'(bank));
      field_wr_sel[bank] = i_field_we && (i_field_wr_bank == 2'(bank));
      field_rd_sel[bank] = i_field_re && (i_field_rd_bank == 2'(bank));
      bank_en[bank] = i_whole_en || lookup_sel[bank] || field_wr_sel[bank] || field_rd_sel[bank];
      bank_we[bank] = (i_whole_en && i_whole_we) || field_wr_sel[bank];
      bank_addr[bank] = ({ROW_W{i_whole_en}} & i_whole_row)
                        | ({ROW_W{lookup_sel[bank]}} & i_lookup_row)
                        | ({ROW_W{field_wr_sel[bank]}} & i_field_wr_row)
                        | ({ROW_W{field_rd_sel[bank]}} & i_field_rd_row);
    end
  end

  // Chunk pointer RAMs
  // Choose write data by the writer alone, since only one writer has a bank at a time. This
  // keeps the lookup arbitration, which settles late, off the data pins.
  always_comb begin
    for (int idx = 0; idx < PAGE_CHUNKS; idx++) begin
      ptr_wdata[idx] = i_whole_we ? i_whole_entry.ptr[idx] : i_ptr_chunk;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_wdata[bank] = i_whole_we ? whole_rows[bank] : i_field_wdata;
    end
  end

  for (genvar idx = 0; idx < PAGE_CHUNKS; idx++) begin : g_ptr
    imc_ram_1p #(
      .WIDTH(CHUNK_W),
      .DEPTH(META_ENTRIES)
    ) u_ram (
      .i_clk(i_clk),
      .i_en(ptr_en[idx]),
      .i_we(ptr_we[idx]),
      .i_addr(ptr_addr[idx]),
      .i_wdata(ptr_wdata[idx]),
      .o_rdata(o_ptr[idx])
    );
  end

  // Line-field banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    imc_ram_1p #(
      .WIDTH(BANK_W),
      .DEPTH(META_ENTRIES)
    ) u_ram (
      .i_clk(i_clk),
      .i_en(bank_en[bank]),
      .i_we(bank_we[bank]),
      .i_addr(bank_addr[bank]),
      .i_wdata(bank_wdata[bank]),
      .o_rdata(o_bank[bank])
    );
  end

`ifndef SYNTHESIS
  // Port users are exclusive per RAM
  a_whole_alone :
  assert property (@(posedge i_clk)
    i_whole_en |-> !i_lookup_en && !i_ptr_we && !i_field_re && !i_field_we)
  else $error("whole-entry access shares the RAMs");
  a_ptr_alone :
  assert property (@(posedge i_clk) i_ptr_we |-> !i_lookup_en)
  else $error("pointer write meets a lookup");
  a_field_write_free :
  assert property (@(posedge i_clk) i_field_we && i_lookup_en |-> i_field_wr_bank != i_lookup_bank)
  else $error("field write meets a lookup on one bank");
  a_field_read_free :
  assert property (@(posedge i_clk) i_field_re && i_lookup_en |-> i_field_rd_bank != i_lookup_bank)
  else $error("field read meets a lookup on one bank");
  a_field_rw_free :
  assert property (@(posedge i_clk) i_field_re && i_field_we |-> i_field_rd_bank != i_field_wr_bank)
  else $error("field read and write on one bank");
`endif

endmodule
