// Pop step: a pop result answers the pop of two cycles before
`include "jrt_defs.vh"

module jrt_pop_ctrl_chk (
    input                   clk,
    input                   rst_n,
    input                   m_pop_valid,
    input                   m_pop_ready,
    input [`JRT_SLOT_W-1:0] m_pop_slot,
    input                   s_res_valid,
    input [`JRT_SLOT_W-1:0] s_res_slot,
    input                   m_box_valid,
    input                   m_leaf_valid,
    input                   m_fin_valid
);

  // A pop that needs a fill has no result here, the ray comes back later
  result_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) s_res_valid |-> $past(
      m_pop_valid && m_pop_ready, 2
  ) && s_res_slot == $past(
      m_pop_slot, 2
  ));

  one_destination :
  assert property (@(posedge clk) disable iff (!rst_n) s_res_valid |-> $onehot(
      {m_box_valid, m_leaf_valid, m_fin_valid}
  ));

endmodule

bind jrt_pop_ctrl jrt_pop_ctrl_chk u_pop_ctrl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_pop_valid (m_pop_valid),
    .m_pop_ready (m_pop_ready),
    .m_pop_slot  (m_pop_slot),
    .s_res_valid (s_res_valid),
    .s_res_slot  (s_res_slot),
    .m_box_valid (m_box_valid),
    .m_leaf_valid(m_leaf_valid),
    .m_fin_valid (m_fin_valid)
);
