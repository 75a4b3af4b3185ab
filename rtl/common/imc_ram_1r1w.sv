// One-read one-write RAM wrapper

module imc_ram_1r1w #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic i_clk,
  input logic i_re,
  input logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata,
  input logic i_we,
  input logic [ADDR_W-1:0] i_waddr,
  input logic [WIDTH-1:0] i_wdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // 1R1W fakeregfile shapes, with their footprint in square um inside a 2 um halo
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{465, 396, 210};

  // Pick the least total footprint, and the fewer macros on a tie
  // The read data buffer (96x512) gets eight 128x64 macros and the write
  // buffer (48x576) nine 64x64 macros.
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

    // A read of the row written in the same cycle returns the old data
    always_ff @(posedge i_clk) begin
      if (i_re) o_rdata <= mem_r[i_raddr];
      if (i_we) mem_r[i_waddr] <= i_wdata;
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

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [PADDED_W-1:0] wdata_padded;
    logic [ROWS-1:0][PADDED_W-1:0] rdata_rows;
    logic [ROWS-1:0] row_re;
    logic [ROWS-1:0] row_we;
    logic [PADDED_W-1:0] rdata_padded;
    logic unused_padding;

    // Split the addresses into macro row and macro address
    assign macro_raddr  = MACRO_ADDR_W'(i_raddr);
    assign macro_waddr  = MACRO_ADDR_W'(i_waddr);
    assign wdata_padded = PADDED_W'(i_wdata);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_r;

      assign read_row  = ROW_W'(i_raddr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(i_waddr >> MACRO_ADDR_W);

      // Remember the row of the last read for the output select
      always_ff @(posedge i_clk) begin
        if (i_re) read_row_r <= read_row;
      end

      for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_en
        assign row_re[macro_row] = i_re && (read_row == ROW_W'(macro_row));
        assign row_we[macro_row] = i_we && (write_row == ROW_W'(macro_row));
      end

      assign rdata_padded = rdata_rows[read_row_r];
    end else begin : g_one_row
      assign row_re = i_re;
      assign row_we = i_we;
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

        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk(i_clk),
            .ren_in(row_re[macro_row]),
            .raddr_in(macro_raddr),
            .rdata_out(rdata),
            .wclk(i_clk),
            .wen_in(row_we[macro_row]),
            .waddr_in(macro_waddr),
            .wdata_in(wdata),
            .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk(i_clk),
            .ren_in(row_re[macro_row]),
            .raddr_in(macro_raddr),
            .rdata_out(rdata),
            .wclk(i_clk),
            .wen_in(row_we[macro_row]),
            .waddr_in(macro_waddr),
            .wdata_in(wdata),
            .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk(i_clk),
            .ren_in(row_re[macro_row]),
            .raddr_in(macro_raddr),
            .rdata_out(rdata),
            .wclk(i_clk),
            .wen_in(row_we[macro_row]),
            .waddr_in(macro_waddr),
            .wdata_in(wdata),
            .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end

  // Accesses stay inside the array. The wrapper has no reset, so each check starts a cycle
  // late, once the first clock edge of reset has replaced the registers' power-up values.
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_read_range :
    assert property (@(posedge i_clk) ##1 (i_re === 1'b1) |-> (i_raddr <= ADDR_W'(DEPTH - 1)));

    a_write_range :
    assert property (@(posedge i_clk) ##1 (i_we === 1'b1) |-> (i_waddr <= ADDR_W'(DEPTH - 1)));
  end

endmodule
