// Instance path: object queue room and one record at a time
`include "jrt_defs.vh"

module jrt_inst_ctrl_chk (
    input       clk,
    input       rst_n,
    input [2:0] credit_reg,
    input [1:0] state_reg,
    input       s_req_valid,
    input       m_xf_valid,
    input       m_obj_valid,
    input       m_obj_ready,
    input       s_xf_valid,
    input       s_xf_skip,
    input       s_xf_malformed
);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= 3'd4);

  // REQ data comes back only to the read that was granted
  req_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid |-> state_reg == 2'd2);

  xform_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_xf_valid |-> state_reg == 2'd3);

  // A record in flight always has its room
  room_for_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_xf_valid && !s_xf_skip && !s_xf_malformed |-> credit_reg != 3'd4 || m_obj_valid);

  obj_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_obj_valid && !m_obj_ready |=> m_obj_valid);

endmodule

bind jrt_inst_ctrl jrt_inst_ctrl_chk u_inst_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .credit_reg    (credit_reg),
    .state_reg     (state_reg),
    .s_req_valid   (s_req_valid),
    .m_xf_valid    (m_xf_valid),
    .m_obj_valid   (m_obj_valid),
    .m_obj_ready   (m_obj_ready),
    .s_xf_valid    (s_xf_valid),
    .s_xf_skip     (s_xf_skip),
    .s_xf_malformed(s_xf_malformed)
);
