// Box issue: the cache answers every lookup in order at its fixed latency
`include "jrt_defs.vh"

module jrt_box_ctrl_chk #(
    parameter CACHE_LATENCY = 6
) (
    input                   clk,
    input                   rst_n,
    input                   s_gap_valid,
    input                   a_valid_reg,
    input                   a_reissue_reg,
    input                   a_pick_deep_reg,
    input                   a_deep,
    input                   m_reserve_valid,
    input                   s_look_valid,
    input [`JRT_SLOT_W-1:0] s_look_slot,
    input [CACHE_LATENCY:1] d_valid_reg,
    input [`JRT_SLOT_W-1:0] r_slot,
    input                   s_res_valid,
    input                   m_push_valid,
    input [            1:0] m_push_count,
    input                   m_prio_valid,
    input                   m_leaf_valid,
    input                   m_pop_valid,
    input                   m_end_valid,
    input                   w1_valid_reg,
    input                   r_release,
    input                   tail_valid
);

  // Issue to writeback is three issue stages, the lookup and the 13-cycle
  // box pipe
  localparam PICK_TO_PUSH = CACHE_LATENCY + 16;

  // A gap requested by a landing stack fill is an empty issue cycle, and so a
  // writeback cycle without a push
  gap_empty_issue :
  assert property (@(posedge clk) disable iff (!rst_n) s_gap_valid |=> !a_valid_reg);

  gap_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_gap_valid |-> ##PICK_TO_PUSH !m_push_valid);

  // Deep rays come from the deep lists or the reissue path, never a box list
  box_list_shallow :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid_reg && !a_reissue_reg && !a_pick_deep_reg |-> !a_deep);

  reserve_deep_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_reserve_valid |-> a_deep);

  result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_look_valid == d_valid_reg[CACHE_LATENCY]);

  result_slot :
  assert property (@(posedge clk) disable iff (!rst_n) s_look_valid |-> s_look_slot == r_slot);

  push_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_push_valid |-> m_push_count != 2'd0 && s_res_valid);

  // Every writeback sends its ray to exactly one place
  one_destination :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid_reg |-> $onehot(
      {m_prio_valid, m_leaf_valid, m_pop_valid, m_end_valid}
  ));

  no_destination_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !w1_valid_reg |-> !(m_prio_valid || m_leaf_valid || m_pop_valid || m_end_valid));

  // A lookup release leaves by the W1 cycle of its own pick, so the release
  // order never fills
  release_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_release |-> !tail_valid);

endmodule

bind jrt_box_ctrl jrt_box_ctrl_chk #(
    .CACHE_LATENCY(CACHE_LATENCY)
) u_box_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_gap_valid    (s_gap_valid),
    .a_valid_reg    (a_valid_reg),
    .a_reissue_reg  (a_reissue_reg),
    .a_pick_deep_reg(a_pick_deep_reg),
    .a_deep         (a_deep),
    .m_reserve_valid(m_reserve_valid),
    .s_look_valid   (s_look_valid),
    .s_look_slot    (s_look_slot),
    .d_valid_reg    (d_valid_reg),
    .r_slot         (r_slot),
    .s_res_valid    (s_res_valid),
    .m_push_valid   (m_push_valid),
    .m_push_count   (m_push_count),
    .m_prio_valid   (m_prio_valid),
    .m_leaf_valid   (m_leaf_valid),
    .m_pop_valid    (m_pop_valid),
    .m_end_valid    (m_end_valid),
    .w1_valid_reg   (w1_valid_reg),
    .r_release      (r_release),
    .tail_valid     (order_valid_reg[order_tail_reg])
);
