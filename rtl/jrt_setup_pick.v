// Lowest set request bit
module jrt_setup_pick #(
    parameter WIDTH   = 8,
    parameter INDEX_W = 3
) (
    input      [  WIDTH-1:0] s_request,
    output reg [INDEX_W-1:0] m_index,
    output                   m_found
);

  integer bit_index;

  assign m_found = |s_request;

  always @(*) begin
    m_index = {INDEX_W{1'b0}};
    for (bit_index = WIDTH - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (s_request[bit_index]) begin
        m_index = bit_index[INDEX_W-1:0];
      end
    end
  end

endmodule
