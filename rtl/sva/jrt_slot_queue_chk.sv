// Slot queue: a slot joins only when it is not already waiting
`include "jrt_defs.vh"

module jrt_slot_queue_chk #(
    parameter NUM_SET = 2
) (
    input                           clk,
    input                           rst_n,
    input [            NUM_SET-1:0] s_set_valid,
    input [NUM_SET*`JRT_SLOT_W-1:0] s_set_slot,
    input                           m_valid,
    input                           m_ready,
    input [        `JRT_SLOT_W-1:0] m_slot,
    input [     `JRT_NUM_SLOTS-1:0] pending_reg
);

  genvar g, h;
  generate
    for (g = 0; g < NUM_SET; g = g + 1) begin : g_set
      set_not_waiting :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_set_valid[g] |-> !pending_reg[s_set_slot[g*`JRT_SLOT_W+:`JRT_SLOT_W]]);

      set_not_leaving :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_set_valid[g] && m_valid |-> s_set_slot[g*`JRT_SLOT_W+:`JRT_SLOT_W] != m_slot);

      for (h = g + 1; h < NUM_SET; h = h + 1) begin : g_pair
        sets_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
          s_set_valid[g] && s_set_valid[h] |->
            s_set_slot[g*`JRT_SLOT_W+:`JRT_SLOT_W] != s_set_slot[h*`JRT_SLOT_W+:`JRT_SLOT_W]);
      end
    end
  endgenerate

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_slot
  ));

  output_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !pending_reg[m_slot]);

endmodule

bind jrt_slot_queue jrt_slot_queue_chk #(
    .NUM_SET(NUM_SET)
) u_slot_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_set_valid(s_set_valid),
    .s_set_slot (s_set_slot),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_slot     (m_slot),
    .pending_reg(pending_reg)
);
