// Simulation model of the ASAP7 fakeregfile_64x64 macro, synthesis takes its liberty view
module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  reg [63:0] mem_reg[0:63];
  reg [63:0] rdata_reg;

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output holds between reads, and a read of the word being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem_reg[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
