// One list family with its scheduler, as the box issue path connects them, and
// two charge lanes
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
    input [                           1:0] s_charge_valid,
    input [              2*`JRT_CTX_W-1:0] s_charge_ctx,

    output                       m_pick_valid,
    input                        m_pick_ready,
    output [     `JRT_CTX_W-1:0] m_pick_ctx,
    output                       m_pick_escalated,
    output [    `JRT_SLOT_W-1:0] m_pick_slot,
    output [   `JRT_NUM_CTX-1:0] m_ready,
    output                       m_oldest_valid,
    output [               10:0] m_oldest_age,
    output [`JRT_NUM_CTX*11-1:0] m_head_age,

    // Oldest pair on its own
    input  [    15:0] s_pair_valid,
    input  [16*11-1:0] s_pair_age,
    output            m_first_valid,
    output [     3:0] m_first_ctx,
    output [    10:0] m_first_age,
    output            m_second_valid,
    output [     3:0] m_second_ctx,
    output [    10:0] m_second_age
);

  jrt_sched_oldest #(
      .AGE_W(11)
  ) u_pair (
      .s_valid       (s_pair_valid),
      .s_age         (s_pair_age),
      .m_first_valid (m_first_valid),
      .m_first_ctx   (m_first_ctx),
      .m_first_age   (m_first_age),
      .m_second_valid(m_second_valid),
      .m_second_ctx  (m_second_ctx),
      .m_second_age  (m_second_age),
      .m_first_next_age (),
      .m_second_next_age()
  );

  wire [`JRT_NUM_CTX*11-1:0] head_age;

  assign m_head_age = head_age;

  jrt_ready_lists #(
      .NUM_SRC(3),
      .AGE_W  (11)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (s_prio_valid),
      .s_prio_slot  (s_prio_slot),
      .s_prio_ctx   (s_prio_ctx),
      .s_prio_age   (11'd0),
      .s_front_valid(1'b0),
      .s_front_slot (8'd0),
      .s_front_ctx  (4'd0),
      .s_front_age  (11'd0),
      .s_enq_valid  (s_enq_valid),
      .s_enq_ready  (s_enq_ready),
      .s_enq_slot   (s_enq_slot),
      .s_enq_ctx    (s_enq_ctx),
      .s_enq_age    (33'd0),
      .s_deq_valid  (m_pick_valid & m_pick_ready),
      .s_deq_ctx    (m_pick_ctx),
      .m_deq_slot   (m_pick_slot),
      .m_ready      (m_ready),
      .m_head_age   (head_age)
  );

  jrt_sched #(
      .AGE_W     (11),
      .NUM_CHARGE(2)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (m_ready),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (head_age),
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
