// Finish: handshakes toward the result unit, final statuses only
`include "jrt_defs.vh"

module jrt_finish_ctrl_chk #(
    parameter NUM_END = 6
) (
    input                             clk,
    input                             rst_n,
    input [              NUM_END-1:0] s_end_valid,
    input [NUM_END*`JRT_STATUS_W-1:0] s_end_status,
    input                             m_com_valid,
    input                             m_com_ready,
    input [        `JRT_STATUS_W-1:0] m_com_status
);

  genvar g;
  generate
    for (g = 0; g < NUM_END; g = g + 1) begin : g_end
      end_status_final :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_end_valid[g] |->
          s_end_status[g*`JRT_STATUS_W+:`JRT_STATUS_W] != `JRT_ST_HIT &&
          s_end_status[g*`JRT_STATUS_W+:`JRT_STATUS_W] != `JRT_ST_MISS &&
          s_end_status[g*`JRT_STATUS_W+:`JRT_STATUS_W] != `JRT_ST_ANYHIT);
    end
  endgenerate

  com_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_com_valid && !m_com_ready |=> m_com_valid);

  com_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_com_valid |-> m_com_status <= 4'd9);
endmodule

bind jrt_finish_ctrl jrt_finish_ctrl_chk #(
    .NUM_END(NUM_END)
) u_finish_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_end_valid   (s_end_valid),
    .s_end_status  (s_end_status),
    .m_com_valid   (m_com_valid),
    .m_com_ready   (m_com_ready),
    .m_com_status  (m_com_status)
);
