// Simulation model of the ASAP7 fakeram_256x64 macro, synthesis takes its liberty view
module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  reg [63:0] mem_reg[0:255];
  reg [63:0] rdata_reg;

  // A write cycle also reads and returns the old word. The output holds while
  // the macro is not enabled.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end
      rdata_reg <= mem_reg[addr_in];
    end
  end

  assign rd_out = rdata_reg;

endmodule
