// One list family with its scheduler and reissue queue, as box issue connects them
`include "jrt_defs.vh"

module tb_sched (
    input clk,
    input rst_n,

    input                      s_prio_valid,
    input  [  `JRT_SLOT_W-1:0] s_prio_slot,
    input  [   `JRT_CTX_W-1:0] s_prio_ctx,
    input  [              2:0] s_enq_valid,
    output [              2:0] s_enq_ready,
    input  [3*`JRT_SLOT_W-1:0] s_enq_slot,
    input  [ 3*`JRT_CTX_W-1:0] s_enq_ctx,

    input [              `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    input                   s_reissue_valid,
    input [`JRT_SLOT_W-1:0] s_reissue_slot,

    output                    m_pick_valid,
    input                     m_pick_ready,
    output                    m_pick_take,
    output [  `JRT_CTX_W-1:0] m_pick_ctx,
    output                    m_pick_escalated,
    output [            10:0] m_pick_age,
    output [ `JRT_SLOT_W-1:0] m_pick_slot,
    output [`JRT_NUM_CTX-1:0] m_ready,
    output                    m_reissue_take,
    output [ `JRT_SLOT_W-1:0] m_reissue_slot
);

  wire [`JRT_NUM_CTX*11-1:0] head_age;
  wire turn_pick_ready;

  // The testbench's ready stands for the issuing unit's room
  assign m_pick_take = m_pick_valid & turn_pick_ready;

  jrt_ready_lists #(
      .NUM_SRC(3),
      .AGE_W  (11)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_prio_valid(s_prio_valid),
      .s_prio_slot (s_prio_slot),
      .s_prio_ctx  (s_prio_ctx),
      .s_enq_valid (s_enq_valid),
      .s_enq_ready (s_enq_ready),
      .s_enq_slot  (s_enq_slot),
      .s_enq_ctx   (s_enq_ctx),
      .s_deq_valid (m_pick_take),
      .s_deq_ctx   (m_pick_ctx),
      .m_deq_slot  (m_pick_slot),
      .m_ready     (m_ready),
      .m_head_age  (head_age)
  );

  jrt_sched #(
      .AGE_W(11)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (m_ready),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (head_age),
      .s_esc_age       (s_esc_age),
      .m_pick_valid    (m_pick_valid),
      .m_pick_ready    (turn_pick_ready),
      .m_pick_ctx      (m_pick_ctx),
      .m_pick_escalated(m_pick_escalated),
      .m_pick_age      (m_pick_age)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_sched_reissue #(
      .AGE_W(11)
  ) u_reissue (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_set_valid     (s_reissue_valid),
      .s_set_slot      (s_reissue_slot),
      .s_hold          (!m_pick_ready),
      .s_pick_valid    (m_pick_valid),
      .s_pick_escalated(m_pick_escalated),
      .s_pick_age      (m_pick_age),
      .s_esc_age       (s_esc_age),
      .m_pick_ready    (turn_pick_ready),
      .m_take          (m_reissue_take),
      .m_slot          (m_reissue_slot),
      .m_pending       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
