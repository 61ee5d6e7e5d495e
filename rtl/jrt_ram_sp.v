// One-port RAM wrapper (fakeram macro in implementation)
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

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Read data is registered, a write returns no data
  always @(posedge clk) begin
    if (s_en && s_we) begin
      mem_reg[s_addr] <= s_wdata;
    end
    if (s_en && !s_we) begin
      rdata_reg <= mem_reg[s_addr];
    end
  end

  assign m_rdata = rdata_reg;

endmodule
