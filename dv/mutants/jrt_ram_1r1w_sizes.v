// Written by scripts/ram_sizes.py from the instances of jrt_top. jrt_ram_1r1w
// at every size the design builds, side by side on shared inputs, for the
// equivalence proof of mutant M92
module jrt_ram_1r1w_sizes (
    input clk,
    input s_we,
    input [8:0] s_waddr,
    input [511:0] s_wdata,
    input s_re,
    input [8:0] s_raddr,
    output [2453:0] m_rdata
);

  jrt_ram_1r1w #(
      .DEPTH      (8),
      .WIDTH      (512),
      .ADDR_W     (3),
      .MACRO_SHAPE(0)
  ) u_ram_8x512 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[2:0]),
      .s_wdata(s_wdata[511:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[2:0]),
      .m_rdata(m_rdata[511:0])
  );

  jrt_ram_1r1w #(
      .DEPTH      (40),
      .WIDTH      (256),
      .ADDR_W     (6),
      .MACRO_SHAPE(0)
  ) u_ram_40x256 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[5:0]),
      .s_wdata(s_wdata[255:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[5:0]),
      .m_rdata(m_rdata[767:512])
  );

  jrt_ram_1r1w #(
      .DEPTH      (40),
      .WIDTH      (512),
      .ADDR_W     (6),
      .MACRO_SHAPE(0)
  ) u_ram_40x512 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[5:0]),
      .s_wdata(s_wdata[511:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[5:0]),
      .m_rdata(m_rdata[1279:768])
  );

  jrt_ram_1r1w #(
      .DEPTH      (64),
      .WIDTH      (40),
      .ADDR_W     (6),
      .MACRO_SHAPE(2)
  ) u_ram_64x40 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[5:0]),
      .s_wdata(s_wdata[39:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[5:0]),
      .m_rdata(m_rdata[1319:1280])
  );

  jrt_ram_1r1w #(
      .DEPTH      (256),
      .WIDTH      (19),
      .ADDR_W     (8),
      .MACRO_SHAPE(0)
  ) u_ram_256x19 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[7:0]),
      .s_wdata(s_wdata[18:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[7:0]),
      .m_rdata(m_rdata[1338:1320])
  );

  jrt_ram_1r1w #(
      .DEPTH      (256),
      .WIDTH      (32),
      .ADDR_W     (8),
      .MACRO_SHAPE(0)
  ) u_ram_256x32 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[7:0]),
      .s_wdata(s_wdata[31:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[7:0]),
      .m_rdata(m_rdata[1370:1339])
  );

  jrt_ram_1r1w #(
      .DEPTH      (256),
      .WIDTH      (42),
      .ADDR_W     (8),
      .MACRO_SHAPE(0)
  ) u_ram_256x42 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[7:0]),
      .s_wdata(s_wdata[41:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[7:0]),
      .m_rdata(m_rdata[1412:1371])
  );

  jrt_ram_1r1w #(
      .DEPTH      (256),
      .WIDTH      (64),
      .ADDR_W     (8),
      .MACRO_SHAPE(0)
  ) u_ram_256x64 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[7:0]),
      .s_wdata(s_wdata[63:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[7:0]),
      .m_rdata(m_rdata[1476:1413])
  );

  jrt_ram_1r1w #(
      .DEPTH      (256),
      .WIDTH      (256),
      .ADDR_W     (8),
      .MACRO_SHAPE(0)
  ) u_ram_256x256 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[7:0]),
      .s_wdata(s_wdata[255:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[7:0]),
      .m_rdata(m_rdata[1732:1477])
  );

  jrt_ram_1r1w #(
      .DEPTH      (512),
      .WIDTH      (209),
      .ADDR_W     (9),
      .MACRO_SHAPE(0)
  ) u_ram_512x209 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[8:0]),
      .s_wdata(s_wdata[208:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[8:0]),
      .m_rdata(m_rdata[1941:1733])
  );

  jrt_ram_1r1w #(
      .DEPTH      (512),
      .WIDTH      (512),
      .ADDR_W     (9),
      .MACRO_SHAPE(0)
  ) u_ram_512x512 (
      .clk    (clk),
      .s_we   (s_we),
      .s_waddr(s_waddr[8:0]),
      .s_wdata(s_wdata[511:0]),
      .s_re   (s_re),
      .s_raddr(s_raddr[8:0]),
      .m_rdata(m_rdata[2453:1942])
  );

endmodule
