// Reservation, turn, handshake and quotient checks for jrt_hit_commit
`include "jrt_defs.vh"
module jrt_hit_commit_chk #(
    parameter JOBS     = 32,
    parameter JOB_W    = 5,
    parameter RSM_TURN = 32
) (
    input                      clk,
    input                      rst_n,
    input                      m_room,
    input                      s_issue,
    input                      s_tri_valid,
    input                      s_tri_candidate,
    input [              31:0] s_tri_det,
    input                      s_rsm_valid,
    input                      s_rsm_ready,
    input                      s_fin_valid,
    input                      s_fin_ready,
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
    input [           JOB_W:0] used_reg,
    input [           JOB_W:0] spare,
    input                      rsm_booked_reg,
    input                      decide_alloc,
    input [         JOB_W-1:0] low_free,
    input                      fin_take,
    input [         JOB_W-1:0] high_free,
    input [         JOB_W-1:0] res_job,
    input [         JOB_W-1:0] done_job
);

  issue_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_issue |-> m_room);

  entries_not_overbooked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, reserved_reg} + {1'b0, used_reg}) <= JOBS);

  // Finish requests and resumes come before leaf issue
  finish_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_valid && (spare != 0) |-> s_fin_ready);

  leaf_keeps_two_spare :
  assert property (@(posedge clk) disable iff (!rst_n) m_room |-> spare > 2);

  leaf_yields_to_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_room |-> !(s_rsm_valid && !rsm_booked_reg));

  // A booked resume is taken within the issue-to-decision latency
  reg [15:0] booked_wait_reg;
  reg [15:0] fin_wait_reg;
  reg [15:0] rsm_wait_reg;
  reg [15:0] booked_max_reg;
  reg [15:0] fin_max_reg;
  reg [15:0] rsm_max_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      booked_wait_reg <= 16'd0;
      fin_wait_reg <= 16'd0;
      rsm_wait_reg <= 16'd0;
      booked_max_reg <= 16'd0;
      fin_max_reg <= 16'd0;
      rsm_max_reg <= 16'd0;
    end else begin
      booked_wait_reg <= (rsm_booked_reg && s_rsm_valid && !s_rsm_ready) ?
          booked_wait_reg + 16'd1 : 16'd0;
      fin_wait_reg <= (s_fin_valid && !s_fin_ready) ? fin_wait_reg + 16'd1 : 16'd0;
      rsm_wait_reg <= (s_rsm_valid && !s_rsm_ready) ? rsm_wait_reg + 16'd1 : 16'd0;
      if (booked_wait_reg > booked_max_reg) booked_max_reg <= booked_wait_reg;
      if (fin_wait_reg > fin_max_reg) fin_max_reg <= fin_wait_reg;
      if (rsm_wait_reg > rsm_max_reg) rsm_max_reg <= rsm_wait_reg;
    end
  end

  resume_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n) booked_wait_reg < RSM_TURN);

  final begin
    $display("commit-turn: finish max=%0d resume max=%0d booked max=%0d", fin_max_reg, rsm_max_reg,
             booked_max_reg);
  end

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

  // Three quotients (t, u and v) for a hit at the finish and for every any-hit
  // candidate, none for a miss or a culling refresh
  wire [JOB_W-1:0] sent_job = m_div_tag[JOB_W-1:0];
  wire [1:0] sent_op = m_div_tag[JOB_W+1:JOB_W];
  wire [JOB_W-1:0] back_job = s_div_tag[JOB_W-1:0];
  wire divide_sent = m_div_valid && m_div_ready;
  wire result_sent = m_res_valid && m_res_ready;
  wire refresh_sent = m_done_valid && m_done_ready;
  wire result_divided = m_res_status == `JRT_ST_HIT || m_res_status == `JRT_ST_ANYHIT;

  reg [2:0] sent_ops_reg[0:JOBS-1];
  reg [2:0] returned_reg[0:JOBS-1];
  integer j;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        sent_ops_reg[j] <= 3'd0;
        returned_reg[j] <= 3'd0;
      end
    end else begin
      if (divide_sent && sent_op != 2'd3) begin
        sent_ops_reg[sent_job][sent_op] <= 1'b1;
      end
      if (s_div_valid) begin
        returned_reg[back_job] <= returned_reg[back_job] + 3'd1;
      end
      if (decide_alloc) begin
        sent_ops_reg[low_free] <= 3'd0;
        returned_reg[low_free] <= 3'd0;
      end
      if (fin_take) begin
        sent_ops_reg[high_free] <= 3'd0;
        returned_reg[high_free] <= 3'd0;
      end
    end
  end

  one_quotient_per_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
    divide_sent |-> sent_op != 2'd3 && !sent_ops_reg[sent_job][sent_op]);

  three_quotients_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_sent && result_divided |->
      sent_ops_reg[res_job] == 3'b111 && returned_reg[res_job] == 3'd3);

  no_quotient_for_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_sent && !result_divided |->
      sent_ops_reg[res_job] == 3'd0 && returned_reg[res_job] == 3'd0);

  no_quotient_for_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    refresh_sent |-> sent_ops_reg[done_job] == 3'd0 && returned_reg[done_job] == 3'd0);

  cover_three_quotients_anyhit :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_sent && m_res_status == `JRT_ST_ANYHIT);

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
    .s_rsm_valid    (s_rsm_valid),
    .s_rsm_ready    (s_rsm_ready),
    .s_fin_valid    (s_fin_valid),
    .s_fin_ready    (s_fin_ready),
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
    .used_reg       (used_reg),
    .spare          (spare),
    .rsm_booked_reg (rsm_booked_reg),
    .decide_alloc   (decide_alloc),
    .low_free       (low_free),
    .fin_take       (fin_take),
    .high_free      (high_free),
    .res_job        (res_job),
    .done_job       (done_job)
);
