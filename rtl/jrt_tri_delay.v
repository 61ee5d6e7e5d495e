// Data delay line without reset, DEPTH register stages
module jrt_tri_delay #(
    parameter WIDTH = 32,
    parameter DEPTH = 1
) (
    input              clk,
    input  [WIDTH-1:0] s_data,
    output [WIDTH-1:0] m_data
);

  reg [WIDTH-1:0] stage_reg[0:DEPTH-1];

  integer i;
  always @(posedge clk) begin
    stage_reg[0] <= s_data;
    for (i = 1; i < DEPTH; i = i + 1) begin
      stage_reg[i] <= stage_reg[i-1];
    end
  end

  assign m_data = stage_reg[DEPTH-1];

endmodule
