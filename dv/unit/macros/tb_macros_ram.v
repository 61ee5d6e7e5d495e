`timescale 1ns / 1ps

// One single-port RAM model of 256 words, which reads on every enabled clock
module tb_macros_ram #(
    parameter INDEX = 3,
    parameter WIDTH = 64
) (
    input             clk,
    input      [31:0] seed,
    input      [31:0] cycle,
    output reg [31:0] m_reads,
    output reg [31:0] m_overlaps,
    output reg [31:0] m_idles,
    output reg [31:0] m_fails
);

  localparam DEPTH = 256;

  reg ce;
  reg we;
  reg [7:0] addr;
  reg [WIDTH-1:0] wd;
  wire [WIDTH-1:0] rd;

  generate
    if (WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wd),
          .rd_out (rd)
      );
    end else begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wd),
          .rd_out (rd)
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
    ce         = 1'b0;
    we         = 1'b0;
  end

  always @(negedge clk) begin
    if (cycle == 0) random = seed + INDEX;

    // Check
    if (fresh) begin
      m_reads = m_reads + 1;
      if (rd !== expected) begin
        m_fails = m_fails + 1;
        $display(
            "FAIL fakeram_%0dx%0d seed %0d cycle %0d: enabled clock at word %0d gave %h, expected %h",
            DEPTH, WIDTH, seed, cycle, addr, rd, expected);
      end
    end else if (seen_read) begin
      m_idles = m_idles + 1;
      if (rd !== idle_word) begin
        m_fails = m_fails + 1;
        $display(
            "FAIL fakeram_%0dx%0d seed %0d cycle %0d: %h in a clock without an enable, last word read %h",
            DEPTH, WIDTH, seed, cycle, rd, last_word);
      end
    end

    // Next inputs, every word written before the first read
    if (cycle < DEPTH) begin
      ce   = 1'b1;
      we   = 1'b1;
      addr = cycle[7:0];
    end else begin
      draw = $random(random);
      ce   = draw[1:0] != 2'd0;
      we   = draw[2];
      addr = draw[15:8];
    end
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      draw = $random(random);
      wd[bit_index] = draw[0];
    end

    // A write clock also reads, and returns the old word
    fresh = ce && cycle >= DEPTH;
    if (fresh) begin
      expected  = shadow[addr];
      last_word = expected;
      seen_read = 1'b1;
      if (we) m_overlaps = m_overlaps + 1;
    end
    if (ce && we) begin
      shadow[addr] = wd;
    end
  end

endmodule
