// Setup issue: world queue room and the setup hand-off
`include "jrt_defs.vh"

module jrt_setup_ctrl_chk (
    input       clk,
    input       rst_n,
    input [2:0] credit_reg,
    input       m_req_valid,
    input       m_req_ready,
    input       s_req_valid,
    input       m_setup_valid,
    input       m_setup_ready,
    input       m_box_wr_valid,
    input       m_enq_valid,
    input       m_enq_ready
);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= 3'd4);

  req_data_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid |-> $past(
      m_req_valid && m_req_ready
  ));

  setup_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_setup_valid && !m_setup_ready |=> m_setup_valid);

  // Records are written exactly when the ray joins its box list
  records_with_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_box_wr_valid == (m_enq_valid && m_enq_ready));

endmodule

bind jrt_setup_ctrl jrt_setup_ctrl_chk u_setup_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .credit_reg    (credit_reg),
    .m_req_valid   (m_req_valid),
    .m_req_ready   (m_req_ready),
    .s_req_valid   (s_req_valid),
    .m_setup_valid (m_setup_valid),
    .m_setup_ready (m_setup_ready),
    .m_box_wr_valid(m_box_wr_valid),
    .m_enq_valid   (m_enq_valid),
    .m_enq_ready   (m_enq_ready)
);
