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

  reg [63:0] mem_reg   [0:63];
  reg [63:0] word_reg;
  reg        fresh_reg;

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written returns the old word
  always @(posedge rclk) begin
    fresh_reg <= ren_in;
    if (ren_in) begin
      word_reg <= mem_reg[raddr_in];
    end
  end

  // The PDK model drives the output unknown in every clock without a read.
  // Two-state simulation has no unknown value, so under Verilator we drive
  // the inverse of the last word read, which a reader that expects a hold
  // will not take for data.
`ifdef VERILATOR
  assign rdata_out = fresh_reg ? word_reg : ~word_reg;
`else
  assign rdata_out = fresh_reg ? word_reg : {64{1'bx}};
`endif

endmodule
