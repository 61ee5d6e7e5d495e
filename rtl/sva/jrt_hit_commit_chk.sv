// Reservation, handshake and quotient checks for jrt_hit_commit
`include "jrt_defs.vh"
module jrt_hit_commit_chk #(
    parameter JOBS  = 32,
    parameter JOB_W = 5
) (
    input                      clk,
    input                      rst_n,
    input                      m_room,
    input                      s_issue,
    input                      s_tri_valid,
    input                      s_tri_candidate,
    input [              31:0] s_tri_det,
    input                      m_div_valid,
    input                      m_div_ready,
    input [              31:0] m_div_a,
    input [              31:0] m_div_b,
    input [`JRT_DIV_TAG_W-1:0] m_div_tag,
    input                      s_div_valid,
    input [`JRT_DIV_TAG_W-1:0] s_div_tag,
    input                      m_done_valid,
    input                      m_done_ready,
    input [   `JRT_SLOT_W-1:0] m_done_slot,
    input [              31:0] m_done_cull,
    input                      m_res_valid,
    input                      m_res_ready,
    input [   `JRT_SLOT_W-1:0] m_res_slot,
    input [ `JRT_STATUS_W-1:0] m_res_status,
    input [              31:0] m_res_t,
    input [              31:0] m_res_u,
    input [              31:0] m_res_v,
    input [              31:0] m_res_prim,
    input [              31:0] m_res_inst,
    input                      m_res_front,
    input [          JOBS-1:0] busy_reg,
    input [           JOB_W:0] reserved_reg,
    input [           JOB_W:0] used_reg
);

  issue_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_issue |-> m_room);

  entries_not_overbooked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, reserved_reg} + {1'b0, used_reg}) <= JOBS);

  candidate_det_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_tri_valid && s_tri_candidate |-> (s_tri_det[30:0] != 31'd0));

  // Quotients only for jobs in the table
  quotient_for_busy_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_div_valid |-> busy_reg[s_div_tag[JOB_W-1:0]]);

  // Outputs hold until taken
  divide_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_div_valid && !m_div_ready |=> m_div_valid && $stable(
      {m_div_a, m_div_b, m_div_tag}
  ));

  done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      {m_done_slot, m_done_cull}
  ));

  result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_res_valid && !m_res_ready |=> m_res_valid && $stable(
      {m_res_slot, m_res_status, m_res_t, m_res_u, m_res_v, m_res_prim, m_res_inst, m_res_front}
  ));

endmodule

bind jrt_hit_commit jrt_hit_commit_chk #(
    .JOBS (JOBS),
    .JOB_W(JOB_W)
) u_hit_commit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_room         (m_room),
    .s_issue        (s_issue),
    .s_tri_valid    (s_tri_valid),
    .s_tri_candidate(s_tri_candidate),
    .s_tri_det      (s_tri_det),
    .m_div_valid    (m_div_valid),
    .m_div_ready    (m_div_ready),
    .m_div_a        (m_div_a),
    .m_div_b        (m_div_b),
    .m_div_tag      (m_div_tag),
    .s_div_valid    (s_div_valid),
    .s_div_tag      (s_div_tag),
    .m_done_valid   (m_done_valid),
    .m_done_ready   (m_done_ready),
    .m_done_slot    (m_done_slot),
    .m_done_cull    (m_done_cull),
    .m_res_valid    (m_res_valid),
    .m_res_ready    (m_res_ready),
    .m_res_slot     (m_res_slot),
    .m_res_status   (m_res_status),
    .m_res_t        (m_res_t),
    .m_res_u        (m_res_u),
    .m_res_v        (m_res_v),
    .m_res_prim     (m_res_prim),
    .m_res_inst     (m_res_inst),
    .m_res_front    (m_res_front),
    .busy_reg       (busy_reg),
    .reserved_reg   (reserved_reg),
    .used_reg       (used_reg)
);
