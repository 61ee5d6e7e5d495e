// Leaf issue: line queue room, held instance records, lookup order and the best-hit read
`include "jrt_defs.vh"

module jrt_leaf_ctrl_chk #(
    parameter CACHE_LATENCY = 6
) (
    input                   clk,
    input                   rst_n,
    input [            3:0] credit_reg,
    input [            1:0] inst_credit_reg,
    input                   issue_hold,
    input                   issue_escalated,
    input                   s_pick_valid,
    input                   s_pick_ready,
    input                   s_pick_escalated,
    input                   s_look_valid,
    input [`JRT_SLOT_W-1:0] s_look_slot,
    input [CACHE_LATENCY:1] d_valid_reg,
    input [`JRT_SLOT_W-1:0] r_slot,
    input                   m_hit_rd_valid,
    input [`JRT_SLOT_W-1:0] m_hit_rd_slot,
    input                   s_res_valid,
    input [`JRT_SLOT_W-1:0] e_slot,
    input                   s_step_valid,
    input [`JRT_STEP_W-1:0] s_step_kind
);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= CACHE_LATENCY + 5);

  inst_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) inst_credit_reg <= 2'd2);

  hold_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue_hold |-> inst_credit_reg != 2'd0);

  // A taken pick is escalated exactly when the issue order escalates
  pick_escalation_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pick_valid && s_pick_ready |-> s_pick_escalated == issue_escalated);

  result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_look_valid == d_valid_reg[CACHE_LATENCY]);

  result_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_look_valid |-> s_look_slot == r_slot);

  // The best hit read meets the triangle of the same ray
  hit_read_meets_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_hit_rd_valid |=> s_res_valid && e_slot == $past(
      m_hit_rd_slot
  ));

  step_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_step_valid |-> s_step_kind != 2'd3);

endmodule

bind jrt_leaf_ctrl jrt_leaf_ctrl_chk #(
    .CACHE_LATENCY(CACHE_LATENCY)
) u_leaf_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .credit_reg      (credit_reg),
    .inst_credit_reg (inst_credit_reg),
    .issue_hold      (issue_hold),
    .issue_escalated (issue_escalated),
    .s_pick_valid    (s_pick_valid),
    .s_pick_ready    (s_pick_ready),
    .s_pick_escalated(s_pick_escalated),
    .s_look_valid    (s_look_valid),
    .s_look_slot     (s_look_slot),
    .d_valid_reg     (d_valid_reg),
    .r_slot          (r_slot),
    .m_hit_rd_valid  (m_hit_rd_valid),
    .m_hit_rd_slot   (m_hit_rd_slot),
    .s_res_valid     (s_res_valid),
    .e_slot          (e_slot),
    .s_step_valid    (s_step_valid),
    .s_step_kind     (s_step_kind)
);
