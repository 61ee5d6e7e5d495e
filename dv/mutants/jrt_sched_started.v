// jrt_sched with s_ready held low in the first cycle after reset, as every
// instance sees it, for the equivalence proof of mutant M125
`include "jrt_defs.vh"

module jrt_sched_started #(
    parameter AGE_W = `JRT_AGE_W
) (
    input clk,
    input rst_n,

    input [              `JRT_NUM_CTX-1:0] s_ready,
    input [              `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [        `JRT_NUM_CTX*AGE_W-1:0] s_head_age,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    input                  s_charge_valid,
    input [`JRT_CTX_W-1:0] s_charge_ctx,

    output                  m_pick_valid,
    input                   m_pick_ready,
    output [`JRT_CTX_W-1:0] m_pick_ctx,
    output                  m_pick_escalated,

    output             m_oldest_valid,
    output [AGE_W-1:0] m_oldest_age
);

  reg started_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else begin
      started_reg <= 1'b1;
    end
  end

  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (s_ready & {`JRT_NUM_CTX{started_reg}}),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (s_head_age),
      .s_esc_age       (s_esc_age),
      .s_charge_valid  (s_charge_valid),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (m_pick_valid),
      .m_pick_ready    (m_pick_ready),
      .m_pick_ctx      (m_pick_ctx),
      .m_pick_escalated(m_pick_escalated),
      .m_oldest_valid  (m_oldest_valid),
      .m_oldest_age    (m_oldest_age)
  );

endmodule
