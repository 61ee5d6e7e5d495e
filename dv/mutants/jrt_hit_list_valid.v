// jrt_hit_list with the head shown only while the list holds a slot, for the
// equivalence proof of mutant M68
`include "jrt_defs.vh"

module jrt_hit_list_valid (
    input                      clk,
    input                      rst_n,
    input  [              1:0] s_join_valid,
    input  [2*`JRT_SLOT_W-1:0] s_join_slot,
    input  [              1:0] s_join_kind,
    output                     m_valid,
    input                      m_ready,
    output [  `JRT_SLOT_W-1:0] m_slot,
    output                     m_kind
);

  wire [`JRT_SLOT_W-1:0] head_slot;
  wire                   head_kind;

  jrt_hit_list u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid(s_join_valid),
      .s_join_slot (s_join_slot),
      .s_join_kind (s_join_kind),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_slot      (head_slot),
      .m_kind      (head_kind)
  );

  assign m_slot = m_valid ? head_slot : {`JRT_SLOT_W{1'b0}};
  assign m_kind = m_valid && head_kind;

endmodule
