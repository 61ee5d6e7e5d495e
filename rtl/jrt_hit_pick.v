// First requester at or after s_start, wrapping around
module jrt_hit_pick #(
    parameter N   = 32,
    parameter N_W = 5
) (
    input  [  N-1:0] s_req,
    input  [N_W-1:0] s_start,
    output           m_any,
    output [N_W-1:0] m_index
);

  reg [N_W-1:0] upper_index;
  reg [N_W-1:0] lower_index;
  reg upper_any;
  integer i;

  // Lowest request at or above the start, and lowest overall
  always @(*) begin
    upper_index = {N_W{1'b0}};
    lower_index = {N_W{1'b0}};
    upper_any   = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (s_req[i]) begin
        lower_index = i[N_W-1:0];
        if (i[N_W-1:0] >= s_start) begin
          upper_index = i[N_W-1:0];
          upper_any   = 1'b1;
        end
      end
    end
  end

  assign m_any   = |s_req;
  assign m_index = upper_any ? upper_index : lower_index;

endmodule
