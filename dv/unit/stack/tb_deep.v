// Deep lists unit testbench top: the deep lists, the box lists, the box scheduler
// and the issue turn between its picks and a reissue path
`include "jrt_defs.vh"

module tb_deep (
    input clk,
    input rst_n,

    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_ctx_weight,
    input [   `JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    input                      s_prio_valid,
    input  [  `JRT_SLOT_W-1:0] s_prio_slot,
    input  [   `JRT_CTX_W-1:0] s_prio_ctx,
    input  [              1:0] s_enq_valid,
    output [              1:0] s_enq_ready,
    input  [2*`JRT_SLOT_W-1:0] s_enq_slot,
    input  [ 2*`JRT_CTX_W-1:0] s_enq_ctx,

    input [`JRT_NUM_SLOTS-1:0] s_deep,
    input [  `JRT_NUM_CTX-1:0] s_deep_ok,
    input [  `JRT_NUM_CTX-1:0] s_deep_ok2,
    input                      s_reissue_valid,
    output                     m_reissue_take,
    output                     m_pick_ready,
    output [   `JRT_NUM_CTX-1:0] m_deep_waiting,
    output [   `JRT_NUM_CTX-1:0] m_deep_offered,

    input  [              2:0] s_stamp_valid,
    input  [3*`JRT_SLOT_W-1:0] s_stamp_slot,
    input  [ 3*`JRT_AGE_W-1:0] s_stamp_age,

    output                   m_pick_valid,
    output [ `JRT_CTX_W-1:0] m_pick_ctx,
    output [`JRT_SLOT_W-1:0] m_pick_slot,
    output                   m_pick_deep,
    output [ `JRT_AGE_W-1:0] m_pick_age
);

  localparam AGE_W = `JRT_AGE_W;

  wire shallow_prio_valid;
  wire [`JRT_SLOT_W-1:0] shallow_prio_slot;
  wire [`JRT_CTX_W-1:0] shallow_prio_ctx;
  wire [1:0] shallow_enq_valid;
  wire [1:0] shallow_enq_ready;
  wire [2*`JRT_SLOT_W-1:0] shallow_enq_slot;
  wire [2*`JRT_CTX_W-1:0] shallow_enq_ctx;
  wire [2*AGE_W-1:0] shallow_enq_age;
  wire box_deq_valid;
  wire [`JRT_SLOT_W-1:0] box_slot;
  wire [`JRT_NUM_CTX-1:0] box_ready;
  wire [`JRT_NUM_CTX*AGE_W-1:0] box_age;
  wire [`JRT_NUM_CTX-1:0] sched_ready;
  wire [`JRT_NUM_CTX*AGE_W-1:0] sched_age;

  jrt_deep_lists #(
      .AGE_W(AGE_W)
  ) u_deep_lists (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_prio_valid   (s_prio_valid),
      .s_prio_slot    (s_prio_slot),
      .s_prio_ctx     (s_prio_ctx),
      .s_enq_valid    (s_enq_valid),
      .s_enq_ready    (s_enq_ready),
      .s_enq_slot     (s_enq_slot),
      .s_enq_ctx      (s_enq_ctx),
      .s_front_valid  (1'b0),
      .s_front_slot   ({`JRT_SLOT_W{1'b0}}),
      .s_front_ctx    ({`JRT_CTX_W{1'b0}}),
      .s_front_age    ({AGE_W{1'b0}}),
      .m_front_valid  (),
      .m_front_slot   (),
      .m_front_ctx    (),
      .m_front_age    (),
      .s_stamp_valid  (s_stamp_valid),
      .s_stamp_slot   (s_stamp_slot),
      .s_stamp_age    (s_stamp_age),
      .m_prio_valid   (shallow_prio_valid),
      .m_prio_slot    (shallow_prio_slot),
      .m_prio_ctx     (shallow_prio_ctx),
      .m_enq_valid    (shallow_enq_valid),
      .m_enq_ready    (shallow_enq_ready),
      .m_enq_slot     (shallow_enq_slot),
      .m_enq_ctx      (shallow_enq_ctx),
      .m_enq_age      (shallow_enq_age),
      .s_box_ready    (box_ready),
      .s_box_age      (box_age),
      .s_box_slot     (box_slot),
      .m_box_deq_valid(box_deq_valid),
      .s_deep         (s_deep),
      .s_deep_ok      (s_deep_ok),
      .s_deep_ok2     (s_deep_ok2),
      .s_ctx_state    (s_ctx_state),
      .m_deep_waiting (m_deep_waiting),
      .m_ready        (sched_ready),
      .m_head_age     (sched_age),
      .s_pick_valid   (m_pick_valid),
      .s_pick_ready   (m_pick_ready),
      .s_pick_ctx     (m_pick_ctx),
      .m_pick_slot    (m_pick_slot),
      .m_pick_deep    (m_pick_deep),
      .m_pick_age     (m_pick_age)
  );

  jrt_ready_lists #(
      .NUM_SRC(2),
      .AGE_W  (AGE_W)
  ) u_box_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (shallow_prio_valid),
      .s_prio_slot  (shallow_prio_slot),
      .s_prio_ctx   (shallow_prio_ctx),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({`JRT_SLOT_W{1'b0}}),
      .s_front_ctx  ({`JRT_CTX_W{1'b0}}),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid  (shallow_enq_valid),
      .s_enq_ready  (shallow_enq_ready),
      .s_enq_slot   (shallow_enq_slot),
      .s_enq_ctx    (shallow_enq_ctx),
      .s_enq_age    (shallow_enq_age),
      .s_deq_valid  (box_deq_valid),
      .s_deq_ctx    (m_pick_ctx),
      .m_deq_slot   (box_slot),
      .m_ready      (box_ready),
      .m_head_age   (box_age)
  );

  assign m_deep_offered = u_deep_lists.eligible;

  wire pick_escalated;
  wire oldest_valid;
  wire [AGE_W-1:0] oldest_age;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (sched_ready),
      .s_eligible      ({`JRT_NUM_CTX{1'b1}}),
      .s_weight        (s_ctx_weight),
      .s_head_age      (sched_age),
      .s_esc_age       (s_esc_age),
      .s_charge_valid  (1'b0),
      .s_charge_ctx    ({`JRT_CTX_W{1'b0}}),
      .m_pick_valid    (m_pick_valid),
      .m_pick_ready    (m_pick_ready),
      .m_pick_ctx      (m_pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (oldest_valid),
      .m_oldest_age    (oldest_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue turn as in box control, with young reissues that never escalate
  /* verilator lint_off PINCONNECTEMPTY */
  jrt_sched_paths #(
      .NUM_PATH(1),
      .AGE_W   (AGE_W)
  ) u_paths (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_stall         (1'b0),
      .s_esc_age       (s_esc_age),
      .s_pick_valid    (m_pick_valid),
      .s_pick_escalated(pick_escalated),
      .s_oldest_valid  (oldest_valid),
      .s_oldest_age    (oldest_age),
      .m_pick_ready    (m_pick_ready),
      .s_path_valid    (s_reissue_valid),
      .s_path_age      ({AGE_W{1'b0}}),
      .m_path_take     (m_reissue_take),
      .m_path_escalated()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
