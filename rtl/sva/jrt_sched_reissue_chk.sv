// Reissue queue beside a scheduler: order, room and turns
`include "jrt_defs.vh"

module jrt_sched_reissue_chk #(
    parameter AGE_W = 11
) (
    input                      clk,
    input                      rst_n,
    input                      s_set_valid,
    input [   `JRT_SLOT_W-1:0] s_set_slot,
    input                      s_hold,
    input                      s_pick_valid,
    input                      s_pick_escalated,
    input [         AGE_W-1:0] s_pick_age,
    input                      m_pick_ready,
    input                      m_take,
    input                      head_valid,
    input                      head_old,
    input [         AGE_W-1:0] head_age_reg,
    input [         AGE_W-1:0] now_reg,
    input [         AGE_W-1:0] head_stamp,
    input [     `JRT_SLOT_W:0] count_reg,
    input [`JRT_NUM_SLOTS-1:0] pending_reg
);

  localparam [`JRT_SLOT_W:0] DEPTH = `JRT_NUM_SLOTS;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // Room and membership
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_set_valid && !m_take |-> count_reg != DEPTH);

  joins_once :
  assert property (@(posedge clk) disable iff (!rst_n) s_set_valid |-> !pending_reg[s_set_slot]);

  count_matches_set :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg == $countones(pending_reg));

  // The head age is the time since its push, less the cycle of the push
  head_age_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head_age_reg != AGE_MAX |-> head_age_reg == now_reg - head_stamp - 1'b1);

  // One issue per cycle, and nothing issues in a hold
  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_take && m_pick_ready));

  hold_stops_both :
  assert property (@(posedge clk) disable iff (!rst_n) s_hold |-> !m_take && !m_pick_ready);

  // The wait bound: while the head has waited ESC_AGE cycles, only it or an
  // older escalated pick may issue
  old_head_served_by_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_old && !s_hold |-> m_take || (s_pick_valid && s_pick_escalated && s_pick_age > head_age_reg));

  older_escalation_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pick_valid && s_pick_escalated && !s_hold && !(head_old && head_age_reg >= s_pick_age) |->
        m_pick_ready);

  // A young head loses at most one round-robin turn in a row
  young_turns_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_old && s_pick_valid && !s_pick_escalated && !s_hold && !m_take |=>
        m_take || !(head_valid && !head_old && s_pick_valid && !s_pick_escalated && !s_hold));

  // Old heads that win against an escalated pick
  old_head_beats_escalation :
  cover property (@(posedge clk) disable iff (!rst_n) m_take && s_pick_valid && s_pick_escalated);

endmodule

bind jrt_sched_reissue jrt_sched_reissue_chk #(
    .AGE_W(AGE_W)
) u_sched_reissue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_set_valid     (s_set_valid),
    .s_set_slot      (s_set_slot),
    .s_hold          (s_hold),
    .s_pick_valid    (s_pick_valid),
    .s_pick_escalated(s_pick_escalated),
    .s_pick_age      (s_pick_age),
    .m_pick_ready    (m_pick_ready),
    .m_take          (m_take),
    .head_valid      (head_valid),
    .head_old        (head_old),
    .head_age_reg    (head_age_reg),
    .now_reg         (now_reg),
    .head_stamp      (stamp_mem_reg[rd_ptr_reg]),
    .count_reg       (count_reg),
    .pending_reg     (pending_reg)
);
