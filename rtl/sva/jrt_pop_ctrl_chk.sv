// Pop step: each pop is answered two cycles later for the same slot
`include "jrt_defs.vh"

module jrt_pop_ctrl_chk (
    input                   clk,
    input                   rst_n,
    input                   m_pop_valid,
    input [`JRT_SLOT_W-1:0] m_pop_slot,
    input                   s_res_valid,
    input [`JRT_SLOT_W-1:0] s_res_slot,
    input                   m_box_valid,
    input                   m_leaf_valid,
    input                   m_fin_valid
);

  result_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pop_valid |=> ##1 s_res_valid && s_res_slot == $past(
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
    .m_pop_slot  (m_pop_slot),
    .s_res_valid (s_res_valid),
    .s_res_slot  (s_res_slot),
    .m_box_valid (m_box_valid),
    .m_leaf_valid(m_leaf_valid),
    .m_fin_valid (m_fin_valid)
);
