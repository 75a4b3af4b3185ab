// Single-port RAM wrapper

module imc_ram_1p #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,
  input logic i_en,
  input logic i_we,
  input logic [ADDR_W-1:0] i_addr,
  input logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Single-port fakeram7 shapes, with their footprint in square um inside a 2 um halo
  localparam int unsigned SHAPES = 4;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{256, 64, 256, 2048};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{32, 28, 256, 39};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{569, 186, 3278, 4151};

  // Pick the least total footprint, and the fewer macros on a tie
  // The pointer RAMs (512x28) get two 256x32 macros and the field banks
  // (512x192) two 256x256 macros each.
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    int unsigned best_tiles = 0;
    int unsigned best_area = 0;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      int unsigned tiles;
      tiles = ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape])
              * ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
      if (shape == 0 || tiles * SHAPE_AREA[shape] < best_area
          || (tiles * SHAPE_AREA[shape] == best_area && tiles < best_tiles)) begin
        best = shape;
        best_tiles = tiles;
        best_area = tiles * SHAPE_AREA[shape];
      end
    end
    best_shape = best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    // Read data follows the access by one cycle
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else o_rdata <= mem_r[i_addr];
      end
    end
  end else begin : g_macros
    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] rdata_rows;
    logic [ROWS-1:0] row_en;
    logic [PADDED_W-1:0] rdata_padded;
    logic unused_padding;

    // Split the address into macro row and macro address
    assign macro_addr   = MACRO_ADDR_W'(i_addr);
    assign wdata_padded = PADDED_W'(i_wdata);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] row_r;

      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);

      // Remember the row of the last read for the output select
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) row_r <= row;
      end

      for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_en
        assign row_en[macro_row] = i_en && (row == ROW_W'(macro_row));
      end

      assign rdata_padded = rdata_rows[row_r];
    end else begin : g_one_row
      assign row_en = i_en;
      assign rdata_padded = rdata_rows[0];
    end

    assign o_rdata = rdata_padded[WIDTH-1:0];
    assign unused_padding = ^rdata_padded;

    // Tile the macros in depth and width
    for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_rows[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        if (SHAPE == 0) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk(i_clk),
            .ce_in(row_en[macro_row]),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata),
            .rd_out(rdata)
          );
        end else if (SHAPE == 1) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk(i_clk),
            .ce_in(row_en[macro_row]),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata),
            .rd_out(rdata)
          );
        end else if (SHAPE == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk(i_clk),
            .ce_in(row_en[macro_row]),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata),
            .rd_out(rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk(i_clk),
            .ce_in(row_en[macro_row]),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata),
            .rd_out(rdata)
          );
        end
      end
    end
  end

  // Accesses stay inside the array. The wrapper has no reset, so each check starts a cycle
  // late, once the first clock edge of reset has replaced the registers' power-up values.
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) ##1 (i_en === 1'b1) |-> (i_addr <= ADDR_W'(DEPTH - 1)));
  end

endmodule
