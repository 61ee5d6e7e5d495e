// jrt_slot_queue with the leaving slot shown only while m_valid is high, for
// the equivalence proof of mutant M103
`include "jrt_defs.vh"

module jrt_slot_queue_valid #(
    parameter NUM_SET = 6
) (
    input                            clk,
    input                            rst_n,
    input  [            NUM_SET-1:0] s_set_valid,
    input  [NUM_SET*`JRT_SLOT_W-1:0] s_set_slot,
    output                           m_valid,
    input                            m_ready,
    output [        `JRT_SLOT_W-1:0] m_slot,
    output [     `JRT_NUM_SLOTS-1:0] m_pending
);

  wire [`JRT_SLOT_W-1:0] out_slot;

  jrt_slot_queue #(
      .NUM_SET(NUM_SET)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_set_valid(s_set_valid),
      .s_set_slot (s_set_slot),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_slot     (out_slot),
      .m_pending  (m_pending)
  );

  assign m_slot = m_valid ? out_slot : {`JRT_SLOT_W{1'b0}};

endmodule
