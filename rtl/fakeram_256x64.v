// Simulation model of the ASAP7 fakeram_256x64 macro, synthesis takes its liberty view
module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  reg [63:0] mem_reg   [0:255];
  reg [63:0] word_reg;
  reg        fresh_reg;

  // A write cycle also reads and returns the old word
  always @(posedge clk) begin
    fresh_reg <= ce_in;
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end
      word_reg <= mem_reg[addr_in];
    end
  end

  // The PDK model drives the output unknown in every clock without an enable.
  // Two-state simulation has no unknown value, so under Verilator we drive
  // the inverse of the last word read, which a reader that expects a hold
  // will not take for data.
`ifdef VERILATOR
  assign rd_out = fresh_reg ? word_reg : ~word_reg;
`else
  assign rd_out = fresh_reg ? word_reg : {64{1'bx}};
`endif

endmodule
