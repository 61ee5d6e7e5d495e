// One-port RAM. Arrays of up to 4,096 bits are flops, and larger ones are
// tiled from the ASAP7 fakeram macros of 256 words, side by side and in depth.
// Read data is valid in the cycle after an enabled cycle only. A write cycle
// also reads, so it returns the old word.
module jrt_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input               clk,
    input               s_en,
    input               s_we,
    input  [ADDR_W-1:0] s_addr,
    input  [ WIDTH-1:0] s_wdata,
    output [ WIDTH-1:0] m_rdata
);

  // Shape 0 is flops, 1 is 256x64 and 2 is 256x256, whichever needs less macro area
  localparam WIDE_TILES = (WIDTH + 255) / 256;
  localparam NARROW_TILES = (WIDTH + 63) / 64;
  localparam SHAPE = (DEPTH * WIDTH <= 4096) ? 0 :
                     (WIDE_TILES * 2751883 <= NARROW_TILES * 687971) ? 2 : 1;
  localparam TILE_DEPTH = 256;
  localparam TILE_WIDTH = (SHAPE == 2) ? 256 : 64;
  localparam TILE_ADDR_W = 8;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam LINE_W = COLS * TILE_WIDTH;

  generate
    if (SHAPE == 0) begin : g_flops
      // The flops hold the word until the next enabled cycle and the macros
      // do not. The array size alone chooses between them, so a reader must
      // take its data in the cycle after the enabled cycle whatever the size.
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (s_en) begin
          if (s_we) begin
            mem_reg[s_addr] <= s_wdata;
          end
          rdata_reg <= mem_reg[s_addr];
        end
      end

      assign m_rdata = rdata_reg;

    end else begin : g_macros
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROWS-1:0] row_en;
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
          assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, s_addr};
        end else begin : g_exact
          assign tile_addr = s_addr;
        end
        assign row_en     = s_en;
        assign rdata_line = tile_rdata;

      end else begin : g_rows
        localparam ROW_W = ADDR_W - TILE_ADDR_W;
        wire [ROW_W-1:0] row_sel = s_addr[ADDR_W-1:TILE_ADDR_W];
        reg  [ROW_W-1:0] read_row_reg;
        genvar row;

        assign tile_addr = s_addr[TILE_ADDR_W-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_decode
          localparam [ROW_W-1:0] ROW_INDEX = row;
          assign row_en[row] = s_en && row_sel == ROW_INDEX;
        end

        // Only the addressed row is enabled, so the row is kept for the output select
        always @(posedge clk) begin
          if (s_en) begin
            read_row_reg <= row_sel;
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
          if (SHAPE == 2) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[tile_row]),
                .we_in  (s_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_line[tile_col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[LO+:TILE_WIDTH])
            );
          end else begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[tile_row]),
                .we_in  (s_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_line[tile_col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[LO+:TILE_WIDTH])
            );
          end
        end
      end

      assign m_rdata = rdata_line[WIDTH-1:0];
    end
  endgenerate

endmodule
