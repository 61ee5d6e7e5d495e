// One-read one-write RAM. Arrays of up to 4,096 bits are flops, and larger
// ones are tiled from the ASAP7 fakeregfile macros, side by side and in depth,
// in the shape with the least macro area. MACRO_SHAPE places an array of any
// size on one shape instead. Read data is valid in the cycle after the read
// only, as on the macros, and a read of the word written in the same cycle
// returns the old word.
module jrt_ram_1r1w #(
    parameter DEPTH       = 256,
    parameter WIDTH       = 256,
    parameter ADDR_W      = 8,
    // 0 chooses by size, and 1, 2 and 3 force 32x46, 64x64 and 128x64 macros
    parameter MACRO_SHAPE = 0
) (
    input               clk,
    input               s_we,
    input  [ADDR_W-1:0] s_waddr,
    input  [ WIDTH-1:0] s_wdata,
    input               s_re,
    input  [ADDR_W-1:0] s_raddr,
    output [ WIDTH-1:0] m_rdata
);

  function integer tile_count;
    input integer depth;
    input integer width;
    input integer tile_depth;
    input integer tile_width;
    begin
      tile_count = ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
    end
  endfunction

  // Macro area in 0.001 um^2 from the liberty files
  localparam AREA_32X46 = tile_count(DEPTH, WIDTH, 32, 46) * 82413;
  localparam AREA_64X64 = tile_count(DEPTH, WIDTH, 64, 64) * 229324;
  localparam AREA_128X64 = tile_count(DEPTH, WIDTH, 128, 64) * 275188;

  // Shape 0 is flops, 1 is 32x46, 2 is 64x64 and 3 is 128x64
  localparam SHAPE = (MACRO_SHAPE != 0) ? MACRO_SHAPE :
                     (DEPTH * WIDTH <= 4096) ? 0 :
                     (AREA_128X64 <= AREA_64X64 && AREA_128X64 <= AREA_32X46) ? 3 :
                     (AREA_64X64 <= AREA_32X46) ? 2 : 1;
  localparam TILE_DEPTH = (SHAPE == 1) ? 32 : (SHAPE == 2) ? 64 : 128;
  localparam TILE_WIDTH = (SHAPE == 1) ? 46 : 64;
  localparam TILE_ADDR_W = (SHAPE == 1) ? 5 : (SHAPE == 2) ? 6 : 7;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam LINE_W = COLS * TILE_WIDTH;

  generate
    if (SHAPE == 0) begin : g_flops
      // The flops hold the word until the next read and the macros do not.
      // The array size alone chooses between them, so a reader must take its
      // data in the cycle after the read whatever the size.
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (s_we) begin
          mem_reg[s_waddr] <= s_wdata;
        end
        if (s_re) begin
          rdata_reg <= mem_reg[s_raddr];
        end
      end

      assign m_rdata = rdata_reg;

    end else begin : g_macros
      wire [TILE_ADDR_W-1:0] tile_waddr;
      wire [TILE_ADDR_W-1:0] tile_raddr;
      wire [ROWS-1:0] row_we;
      wire [ROWS-1:0] row_re;
      wire [LINE_W-1:0] wdata_line;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LINE_W-1:0] rdata_line;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROWS*LINE_W-1:0] tile_rdata;

      // Write data padded to whole tiles
      if (LINE_W > WIDTH) begin : g_pad
        assign wdata_line = {{(LINE_W - WIDTH) {1'b0}}, s_wdata};
      end else begin : g_full
        assign wdata_line = s_wdata;
      end

      // Tile address and row decode
      if (ROWS == 1) begin : g_one_row
        if (TILE_ADDR_W > ADDR_W) begin : g_short
          assign tile_waddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, s_waddr};
          assign tile_raddr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, s_raddr};
        end else begin : g_exact
          assign tile_waddr = s_waddr;
          assign tile_raddr = s_raddr;
        end
        assign row_we     = s_we;
        assign row_re     = s_re;
        assign rdata_line = tile_rdata;

      end else begin : g_rows
        localparam ROW_W = ADDR_W - TILE_ADDR_W;
        wire [ROW_W-1:0] write_row = s_waddr[ADDR_W-1:TILE_ADDR_W];
        wire [ROW_W-1:0] read_row = s_raddr[ADDR_W-1:TILE_ADDR_W];
        reg  [ROW_W-1:0] read_row_reg;
        genvar row;

        assign tile_waddr = s_waddr[TILE_ADDR_W-1:0];
        assign tile_raddr = s_raddr[TILE_ADDR_W-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_decode
          localparam [ROW_W-1:0] ROW_INDEX = row;
          assign row_we[row] = s_we && write_row == ROW_INDEX;
          assign row_re[row] = s_re && read_row == ROW_INDEX;
        end

        // Only the addressed row reads, so the row is kept for the output select
        always @(posedge clk) begin
          if (s_re) begin
            read_row_reg <= read_row;
          end
        end

        assign rdata_line = tile_rdata[read_row_reg*LINE_W+:LINE_W];
      end

      // Macro tiles
      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          localparam LO = tile_row * LINE_W + tile_col * TILE_WIDTH;
          if (SHAPE == 1) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_re[tile_row]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[LO+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we[tile_row]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_line[tile_col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (SHAPE == 2) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re[tile_row]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[LO+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we[tile_row]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_line[tile_col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re[tile_row]),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[LO+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we[tile_row]),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_line[tile_col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        end
      end

      assign m_rdata = rdata_line[WIDTH-1:0];
    end
  endgenerate

endmodule
