// jrt_setup_pick at the size of jrt_setup's free entry search, with the index
// shown only while a request bit is set, for the equivalence proof of mutant M134
module jrt_setup_pick_found (
    input  [7:0] s_request,
    output [2:0] m_index,
    output       m_found
);

  wire [2:0] index;

  jrt_setup_pick #(
      .WIDTH  (8),
      .INDEX_W(3)
  ) u_pick (
      .s_request(s_request),
      .m_index  (index),
      .m_found  (m_found)
  );

  assign m_index = m_found ? index : 3'd0;

endmodule
