// Pick and escalation checks for jrt_sched
`include "jrt_defs.vh"

module jrt_sched_chk #(
    parameter AGE_W = 11
) (
    input                          clk,
    input                          rst_n,
    input [      `JRT_NUM_CTX-1:0] s_ready,
    input [      `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*AGE_W-1:0] s_head_age,
    input [    `JRT_ESC_AGE_W-1:0] s_esc_age,
    input                          m_pick_valid,
    input                          m_pick_ready,
    input [        `JRT_CTX_W-1:0] m_pick_ctx,
    input                          m_pick_escalated,
    input [        `JRT_CTX_W-1:0] pointer_reg
);

  wire [AGE_W-1:0] pick_age = s_head_age[m_pick_ctx*AGE_W+:AGE_W];

  // Only ready and eligible contexts are picked
  pick_is_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid |-> s_ready[m_pick_ctx] && s_eligible[m_pick_ctx]);

  // Work conserving
  pick_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (|(s_ready & s_eligible)) |-> m_pick_valid);

  escalated_head_is_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && m_pick_escalated |-> pick_age >= {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age});

  // The round-robin pointer only moves to a context it picked
  pointer_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && m_pick_ready && !m_pick_escalated |=> pointer_reg == $past(
      m_pick_ctx
  ));

  pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_pick_valid && m_pick_ready && !m_pick_escalated) |=> $stable(
      pointer_reg
  ));

endmodule

bind jrt_sched jrt_sched_chk #(
    .AGE_W(AGE_W)
) u_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_ready         (s_ready),
    .s_eligible      (s_eligible),
    .s_head_age      (s_head_age),
    .s_esc_age       (s_esc_age),
    .m_pick_valid    (m_pick_valid),
    .m_pick_ready    (m_pick_ready),
    .m_pick_ctx      (m_pick_ctx),
    .m_pick_escalated(m_pick_escalated),
    .pointer_reg     (pointer_reg)
);
