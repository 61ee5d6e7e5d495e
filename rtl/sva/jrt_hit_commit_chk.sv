// Decision, divide list, handshake and quotient checks for jrt_hit_commit
`include "jrt_defs.vh"
module jrt_hit_commit_chk #(
    parameter JOBS  = 32,
    parameter JOB_W = 5
) (
    input                      clk,
    input                      rst_n,
    input                      s_tri_valid,
    input                      s_tri_candidate,
    input [              31:0] s_tri_det,
    input [   `JRT_SLOT_W-1:0] s_tri_slot,
    input                      s_tri_resume,
    input                      s_fin_valid,
    input [   `JRT_SLOT_W-1:0] s_fin_slot,
    input                      m_hit_rd_valid,
    input                      m_hit_rd_ready,
    input [   `JRT_SLOT_W-1:0] m_hit_rd_slot,
    input                      s_hit_rd_valid,
    input                      m_cand_rd_valid,
    input                      m_hit_valid,
    input                      m_cand_valid,
    input [   `JRT_SLOT_W-1:0] m_cand_slot,
    input                      m_park_valid,
    input [   `JRT_SLOT_W-1:0] m_rec_slot,
    input                      m_div_valid,
    input                      m_div_ready,
    input [              31:0] m_div_a,
    input [              31:0] m_div_b,
    input [`JRT_DIV_TAG_W-1:0] m_div_tag,
    input                      s_div_valid,
    input [`JRT_DIV_TAG_W-1:0] s_div_tag,
    input                      m_done_valid,
    input                      m_done_ready,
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
    input                      join_valid_reg,
    input                      join_kind_reg,
    input                      list_valid,
    input [   `JRT_SLOT_W-1:0] list_slot,
    input                      start_take,
    input                      start_valid_reg,
    input                      entry_free,
    input                      fetch_valid_reg,
    input                      fetch_kind_reg,
    input                      fetch_empty_reg,
    input                      fetch_hit_empty,
    input [          JOBS-1:0] busy_reg,
    input [         JOB_W-1:0] low_free,
    input [         JOB_W-1:0] res_job
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;

  // A resume is never a candidate, and the CAND record of a parked slot is never
  // overwritten before its resume reads it. A parked ray that is aborted never comes
  // back, so any item of the slot ends its park here.
  resume_not_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) s_tri_valid && s_tri_resume |-> !s_tri_candidate);

  reg [`JRT_NUM_SLOTS-1:0] parked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parked_reg <= {`JRT_NUM_SLOTS{1'b0}};
    end else begin
      if (s_tri_valid) parked_reg[s_tri_slot] <= 1'b0;
      if (m_park_valid) parked_reg[m_rec_slot] <= 1'b1;
    end
  end

  park_unparked :
  assert property (@(posedge clk) disable iff (!rst_n) m_park_valid |-> !parked_reg[m_rec_slot]);

  resume_of_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_tri_valid && s_tri_resume |-> parked_reg[s_tri_slot]);

  parked_cand_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_valid |-> !parked_reg[m_cand_slot]);

  // Every CAND write is the candidate of a park two cycles later, and every park has one
  cand_write_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_cand_valid |-> ##2 m_park_valid && m_rec_slot == $past(m_cand_slot, 2));

  park_written :
  assert property (@(posedge clk) disable iff (!rst_n) m_park_valid |-> $past(m_cand_valid, 2));

  done_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> m_done_ready);

  // The CAND read of a job never meets commit's own write, and a job's HIT read never
  // meets a write of its slot
  cand_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) m_cand_rd_valid |-> !m_cand_valid);

  hit_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_hit_rd_valid && m_hit_valid |-> m_hit_rd_slot != m_rec_slot);

  hit_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid_reg && !fetch_kind_reg && !fetch_empty_reg |-> s_hit_rd_valid);

  // A finish that reads HIT finds the hit its empty flag promised
  hit_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_valid_reg && !fetch_kind_reg && !fetch_empty_reg |-> !fetch_hit_empty);

  // The head starts whenever an entry and the start stage are free
  list_head_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_valid && entry_free && !start_valid_reg |-> start_take);

  entry_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> !busy_reg[low_free]);

  // Divide list: one job per slot, started in joining order. The shadow ring holds
  // every slot on the list, and each join records its cycle and the slots ahead.
  reg [NUM_SLOTS-1:0] listed_reg;
  reg [SLOT_W-1:0] ring_reg[0:NUM_SLOTS-1];
  reg [SLOT_W-1:0] ring_head_reg;
  reg [SLOT_W-1:0] ring_tail_reg;
  reg [SLOT_W:0] ring_count_reg;
  reg [31:0] cycle_reg;
  reg [31:0] joined_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] anyhit_reg;
  reg [31:0] finish_max_reg;
  reg [31:0] anyhit_max_reg;
  reg [SLOT_W:0] length_max_reg;

  wire [SLOT_W:0] ring_joins = {{SLOT_W{1'b0}}, join_valid_reg} + {{SLOT_W{1'b0}}, s_fin_valid};
  wire [31:0] list_wait = cycle_reg - joined_reg[list_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      listed_reg <= {NUM_SLOTS{1'b0}};
      ring_head_reg <= {SLOT_W{1'b0}};
      ring_tail_reg <= {SLOT_W{1'b0}};
      ring_count_reg <= {(SLOT_W + 1) {1'b0}};
      cycle_reg <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 32'd1;
      ring_count_reg <= ring_count_reg + ring_joins - {{SLOT_W{1'b0}}, start_take};
      if (start_take) begin
        listed_reg[list_slot] <= 1'b0;
        ring_head_reg <= ring_head_reg + 1'b1;
        if (anyhit_reg[list_slot] && list_wait > anyhit_max_reg) anyhit_max_reg <= list_wait;
        if (!anyhit_reg[list_slot] && list_wait > finish_max_reg) finish_max_reg <= list_wait;
      end
      if (join_valid_reg) begin
        listed_reg[m_rec_slot]  <= 1'b1;
        ring_reg[ring_tail_reg] <= m_rec_slot;
        joined_reg[m_rec_slot]  <= cycle_reg;
        anyhit_reg[m_rec_slot]  <= join_kind_reg;
      end
      if (s_fin_valid) begin
        listed_reg[s_fin_slot] <= 1'b1;
        ring_reg[ring_tail_reg+{{(SLOT_W-1) {1'b0}}, join_valid_reg}] <= s_fin_slot;
        joined_reg[s_fin_slot] <= cycle_reg;
        anyhit_reg[s_fin_slot] <= 1'b0;
      end
      ring_tail_reg <= ring_tail_reg + ring_joins[SLOT_W-1:0];
      if (ring_count_reg > length_max_reg) length_max_reg <= ring_count_reg;
    end
  end

  initial begin
    finish_max_reg = 32'd0;
    anyhit_max_reg = 32'd0;
    length_max_reg = {(SLOT_W + 1) {1'b0}};
  end

  one_job_per_decision :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid_reg |-> !listed_reg[m_rec_slot]);

  one_job_per_finish :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_valid |-> !listed_reg[s_fin_slot]);

  // A slot is on the list at most once: it joins only while it is neither listed nor
  // holding a job entry, and the two joins of one cycle name different slots
  reg [NUM_SLOTS-1:0] started_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (m_res_valid && m_res_ready) started_reg[m_res_slot] <= 1'b0;
      if (start_take) started_reg[list_slot] <= 1'b1;
    end
  end

  slot_on_list_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (join_valid_reg |-> !listed_reg[m_rec_slot] && !started_reg[m_rec_slot]) and
    (s_fin_valid |-> !listed_reg[s_fin_slot] && !started_reg[s_fin_slot]) and
    (join_valid_reg && s_fin_valid |-> m_rec_slot != s_fin_slot));

  list_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> ring_count_reg != 0 && list_slot == ring_reg[ring_head_reg]);

  list_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid == (ring_count_reg != 0));

  // The 511-cycle bound on the list, asserted with +stated_bounds
  reg stated_bounds;

  initial begin
    stated_bounds = $test$plusargs("stated_bounds");
  end

  commit_list_row_511 :
  assert property (@(posedge clk) disable iff (!rst_n || !stated_bounds)
    start_take |-> list_wait <= 32'd511)
  else $error("bound-check: commit divide list wait %0d cycles, slot %0d", list_wait, list_slot);

  final begin
    $display("commit-list: finish max=%0d anyhit max=%0d length max=%0d", finish_max_reg,
             anyhit_max_reg, length_max_reg);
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
      if (start_take) begin
        sent_ops_reg[low_free] <= 3'd0;
        returned_reg[low_free] <= 3'd0;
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

  // The list holds jobs while every entry is busy
  cover_list_beyond_entries :
  cover property (@(posedge clk) disable iff (!rst_n) list_valid && !entry_free);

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
    .s_tri_valid    (s_tri_valid),
    .s_tri_candidate(s_tri_candidate),
    .s_tri_det      (s_tri_det),
    .s_tri_slot     (s_tri_slot),
    .s_tri_resume   (s_tri_resume),
    .s_fin_valid    (s_fin_valid),
    .s_fin_slot     (s_fin_slot),
    .m_hit_rd_valid (m_hit_rd_valid),
    .m_hit_rd_ready (m_hit_rd_ready),
    .m_hit_rd_slot  (m_hit_rd_slot),
    .s_hit_rd_valid (s_hit_rd_valid),
    .m_cand_rd_valid(m_cand_rd_valid),
    .m_hit_valid    (m_hit_valid),
    .m_cand_valid   (m_cand_valid),
    .m_cand_slot    (m_cand_slot),
    .m_park_valid   (m_park_valid),
    .m_rec_slot     (m_rec_slot),
    .m_div_valid    (m_div_valid),
    .m_div_ready    (m_div_ready),
    .m_div_a        (m_div_a),
    .m_div_b        (m_div_b),
    .m_div_tag      (m_div_tag),
    .s_div_valid    (s_div_valid),
    .s_div_tag      (s_div_tag),
    .m_done_valid   (m_done_valid),
    .m_done_ready   (m_done_ready),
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
    .join_valid_reg (join_valid_reg),
    .join_kind_reg  (join_kind_reg),
    .list_valid     (list_valid),
    .list_slot      (list_slot),
    .start_take     (start_take),
    .start_valid_reg(start_valid_reg),
    .entry_free     (entry_free),
    .fetch_valid_reg(fetch_valid_reg),
    .fetch_kind_reg (fetch_kind_reg),
    .fetch_empty_reg(fetch_empty_reg),
    .fetch_hit_empty(s_hit_rd_data[EMPTY_BIT]),
    .busy_reg       (busy_reg),
    .low_free       (low_free),
    .res_job        (res_job)
);
