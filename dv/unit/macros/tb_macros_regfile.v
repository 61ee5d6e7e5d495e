`timescale 1ns / 1ps

// One 1R1W register file model. Inputs change on the falling edge, and the
// output is checked just before the next one.
module tb_macros_regfile #(
    parameter INDEX  = 0,
    parameter DEPTH  = 32,
    parameter WIDTH  = 46,
    parameter ADDR_W = 5
) (
    input             clk,
    input      [31:0] seed,
    input      [31:0] cycle,
    output reg [31:0] m_reads,
    output reg [31:0] m_overlaps,
    output reg [31:0] m_idles,
    output reg [31:0] m_fails
);

  reg ren;
  reg [ADDR_W-1:0] raddr;
  reg wen;
  reg [ADDR_W-1:0] waddr;
  reg [WIDTH-1:0] wdata;
  reg [WIDTH-1:0] wmask;
  wire [WIDTH-1:0] rdata;

  generate
    if (DEPTH == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end else if (DEPTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (wmask)
      );
    end
  endgenerate

  reg [WIDTH-1:0] shadow[0:DEPTH-1];
  reg [WIDTH-1:0] last_word;
  reg [WIDTH-1:0] expected;
  reg fresh;
  reg seen_read;
  integer random;
  reg [31:0] draw;
  integer bit_index;

  // Output in a clock without a read
`ifdef VERILATOR
  wire [WIDTH-1:0] idle_word = ~last_word;
`else
  wire [WIDTH-1:0] idle_word = {WIDTH{1'bx}};
`endif

  initial begin
    m_reads    = 0;
    m_overlaps = 0;
    m_idles    = 0;
    m_fails    = 0;
    fresh      = 1'b0;
    seen_read  = 1'b0;
    ren        = 1'b0;
    wen        = 1'b0;
  end

  always @(negedge clk) begin
    if (cycle == 0) random = seed + INDEX;

    // Check
    if (fresh) begin
      m_reads = m_reads + 1;
      if (rdata !== expected) begin
        m_fails = m_fails + 1;
        $display(
            "FAIL fakeregfile_%0dx%0d seed %0d cycle %0d: read of word %0d gave %h, expected %h",
            DEPTH, WIDTH, seed, cycle, raddr, rdata, expected);
      end
    end else if (seen_read) begin
      m_idles = m_idles + 1;
      if (rdata !== idle_word) begin
        m_fails = m_fails + 1;
        $display(
            "FAIL fakeregfile_%0dx%0d seed %0d cycle %0d: %h in a clock without a read, last word read %h",
            DEPTH, WIDTH, seed, cycle, rdata, last_word);
      end
    end

    // Next inputs, every word written whole before the first read
    if (cycle < DEPTH) begin
      ren   = 1'b0;
      wen   = 1'b1;
      waddr = cycle[ADDR_W-1:0];
      wmask = {WIDTH{1'b1}};
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        draw = $random(random);
        wdata[bit_index] = draw[0];
      end
    end else begin
      draw  = $random(random);
      ren   = draw[1:0] != 2'd0;
      wen   = draw[2];
      raddr = draw[8+:ADDR_W];
      waddr = (draw[4:3] == 2'd0) ? raddr : draw[16+:ADDR_W];
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        draw = $random(random);
        wdata[bit_index] = draw[0];
        wmask[bit_index] = draw[1];
      end
    end

    // Expected read, which sees the word as it was before this clock's write
    fresh = ren;
    if (ren) begin
      expected  = shadow[raddr];
      last_word = expected;
      seen_read = 1'b1;
      if (wen && waddr == raddr) m_overlaps = m_overlaps + 1;
    end
    if (wen) begin
      shadow[waddr] = (shadow[waddr] & ~wmask) | (wdata & wmask);
    end
  end

endmodule

