// One-read one-write RAM wrapper (fakeregfile macro in implementation)
module jrt_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input               clk,
    input               s_we,
    input  [ADDR_W-1:0] s_waddr,
    input  [ WIDTH-1:0] s_wdata,
    input               s_re,
    input  [ADDR_W-1:0] s_raddr,
    output [ WIDTH-1:0] m_rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // A read of the word written in the same cycle returns the old word, as the macro does
  always @(posedge clk) begin
    if (s_we) begin
      mem_reg[s_waddr] <= s_wdata;
    end
    if (s_re) begin
      rdata_reg <= mem_reg[s_raddr];
    end
  end

  assign m_rdata = rdata_reg;

endmodule
