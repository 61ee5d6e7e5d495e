// Fixed-depth delay line for datapath fields that ride beside the box pipe
module jrt_box_delay #(
    parameter WIDTH = 32,
    parameter DEPTH = 1
) (
    input              clk,
    input  [WIDTH-1:0] s_data,
    output [WIDTH-1:0] m_data
);

  reg     [WIDTH-1:0] stage_reg[0:DEPTH-1];
  integer             stage;

  always @(posedge clk) begin
    stage_reg[0] <= s_data;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      stage_reg[stage] <= stage_reg[stage-1];
    end
  end

  assign m_data = stage_reg[DEPTH-1];

endmodule
