`include "jrt_defs.vh"

// Commits one triangle result per cycle and runs the divides that a committed hit needs.
// jrt_hit_cmp decides the winner, and the decision stage writes HIT or CAND and picks the
// ray's next step. Culling refreshes, finishes and any-hit records become jobs in a small
// table. A refresh gets its culling bound from jrt_hit_bound, and the other jobs send their
// divides to the divider pool in order and take the quotients back in any order. A triangle
// can never wait, so leaf issue reserves a job entry for every triangle it sends (m_room,
// s_issue) and the reservation is returned at the decision.
module jrt_hit_commit #(
    parameter JOBS  = 32,
    parameter JOB_W = 5
) (
    input clk,
    input rst_n,

    // Leaf issue reservation
    output m_room,
    input  s_issue,

    // Triangle from the tri pipe with the ray state read at leaf issue
    input                    s_tri_valid,
    input [ `JRT_SLOT_W-1:0] s_tri_slot,
    input                    s_tri_candidate,
    input [            31:0] s_tri_t,
    input [            31:0] s_tri_det,
    input [            31:0] s_tri_u,
    input [            31:0] s_tri_v,
    input [            31:0] s_tri_prim,
    input [            31:0] s_tri_inst,
    input                    s_tri_front,
    input                    s_tri_opaque,
    input                    s_tri_best_empty,
    input [            31:0] s_tri_best_t,
    input [            31:0] s_tri_best_det,
    input [            31:0] s_tri_best_prim,
    input [            31:0] s_tri_best_inst,
    input [            31:0] s_tri_tmin,
    input [            31:0] s_tri_tmax,
    input [            31:0] s_tri_cull,
    /* verilator lint_off UNUSEDSIGNAL */
    // Commit reads only TERMINATE_ON_FIRST_HIT of the ray flags
    input [`JRT_RFLAG_W-1:0] s_tri_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input                    s_tri_last,
    input                    s_tri_improved,

    // Resume of a parked ray, with its CAND record and ray state
    input                     s_rsm_valid,
    output                    s_rsm_ready,
    input  [ `JRT_SLOT_W-1:0] s_rsm_slot,
    input  [             1:0] s_rsm_decision,
    input  [            31:0] s_rsm_t,
    input  [            31:0] s_rsm_det,
    input  [            31:0] s_rsm_u,
    input  [            31:0] s_rsm_v,
    input  [            31:0] s_rsm_prim,
    input  [            31:0] s_rsm_inst,
    input                     s_rsm_front,
    input  [            31:0] s_rsm_best_t,
    input  [            31:0] s_rsm_best_det,
    input  [            31:0] s_rsm_cull,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [`JRT_RFLAG_W-1:0] s_rsm_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input                     s_rsm_last,
    input                     s_rsm_improved,

    // Finish request with the ray's HIT record
    input                    s_fin_valid,
    output                   s_fin_ready,
    input  [`JRT_SLOT_W-1:0] s_fin_slot,
    input                    s_fin_empty,
    input  [           31:0] s_fin_t,
    input  [           31:0] s_fin_det,
    input  [           31:0] s_fin_u,
    input  [           31:0] s_fin_v,
    input  [           31:0] s_fin_prim,
    input  [           31:0] s_fin_inst,
    input                    s_fin_front,

    // HIT and CAND writes, sharing one record
    output                   m_hit_valid,
    output                   m_cand_valid,
    output [`JRT_SLOT_W-1:0] m_rec_slot,
    output [           31:0] m_rec_t,
    output [           31:0] m_rec_det,
    output [           31:0] m_rec_u,
    output [           31:0] m_rec_v,
    output [           31:0] m_rec_prim,
    output [           31:0] m_rec_inst,
    output                   m_rec_front,

    // Next step of the ray
    output                   m_step_valid,
    output [`JRT_SLOT_W-1:0] m_step_slot,
    output [            1:0] m_step_kind,
    output                   m_step_improved,

    // Divider pool commit port
    output                      m_div_valid,
    input                       m_div_ready,
    output [              31:0] m_div_a,
    output [              31:0] m_div_b,
    output [`JRT_DIV_TAG_W-1:0] m_div_tag,
    input                       s_div_valid,
    input  [              31:0] s_div_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag bits above the job and operand fields are zero
    input  [`JRT_DIV_TAG_W-1:0] s_div_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Leaf end after a culling refresh
    output                   m_done_valid,
    input                    m_done_ready,
    output [`JRT_SLOT_W-1:0] m_done_slot,
    output [           31:0] m_done_cull,

    // Finished or any-hit result
    output                     m_res_valid,
    input                      m_res_ready,
    output [  `JRT_SLOT_W-1:0] m_res_slot,
    output [`JRT_STATUS_W-1:0] m_res_status,
    output [             31:0] m_res_t,
    output [             31:0] m_res_u,
    output [             31:0] m_res_v,
    output [             31:0] m_res_prim,
    output [             31:0] m_res_inst,
    output                     m_res_front
);

  localparam [1:0] STEP_NEXT = 2'd0;
  localparam [1:0] STEP_POP = 2'd1;
  localparam [1:0] STEP_WAIT = 2'd2;

  localparam [1:0] JOB_REFRESH = 2'd0;
  localparam [1:0] JOB_FINISH = 2'd1;
  localparam [1:0] JOB_ANYHIT = 2'd2;
  localparam [1:0] JOB_MISS = 2'd3;

  localparam COUNT_W = JOB_W + 1;
  localparam PASS_W = `JRT_SLOT_W + 3 + 3 * 32;
  localparam [COUNT_W-1:0] JOBS_COUNT = JOBS[COUNT_W-1:0];

  // Exact compare
  wire cmp_valid;
  wire cmp_wins;
  /* verilator lint_off UNUSEDSIGNAL */
  // A non-candidate never wins, so the decision needs only m_wins
  wire cmp_candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] cmp_t;
  wire [31:0] cmp_det;
  wire [31:0] cmp_u;
  wire [31:0] cmp_v;
  wire [31:0] cmp_prim;
  wire [31:0] cmp_inst;
  wire cmp_front;
  wire cmp_opaque;
  wire [PASS_W-1:0] cmp_pass;

  jrt_hit_cmp #(
      .PASS_W(PASS_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_tri_valid),
      .s_candidate(s_tri_candidate),
      .s_t(s_tri_t),
      .s_det(s_tri_det),
      .s_u(s_tri_u),
      .s_v(s_tri_v),
      .s_prim(s_tri_prim),
      .s_inst(s_tri_inst),
      .s_front(s_tri_front),
      .s_opaque(s_tri_opaque),
      .s_best_empty(s_tri_best_empty),
      .s_best_t(s_tri_best_t),
      .s_best_det(s_tri_best_det),
      .s_best_prim(s_tri_best_prim),
      .s_best_inst(s_tri_best_inst),
      .s_tmin(s_tri_tmin),
      .s_tmax(s_tri_tmax),
      .s_pass({
        s_tri_slot,
        s_tri_flags[`JRT_RF_TERMINATE],
        s_tri_last,
        s_tri_improved,
        s_tri_cull,
        s_tri_best_det,
        s_tri_best_t
      }),
      .m_valid(cmp_valid),
      .m_wins(cmp_wins),
      .m_candidate(cmp_candidate),
      .m_t(cmp_t),
      .m_det(cmp_det),
      .m_u(cmp_u),
      .m_v(cmp_v),
      .m_prim(cmp_prim),
      .m_inst(cmp_inst),
      .m_front(cmp_front),
      .m_opaque(cmp_opaque),
      .m_pass(cmp_pass)
  );

  // Job table state
  reg [JOBS-1:0] busy_reg;
  reg [JOBS-1:0] done_reg;
  reg [1:0] wait_reg[0:JOBS-1];
  reg [1:0] kind_reg[0:JOBS-1];
  reg [`JRT_SLOT_W-1:0] slot_reg[0:JOBS-1];
  reg [95:0] num_reg[0:JOBS-1];
  reg [31:0] det_reg[0:JOBS-1];
  reg [31:0] prim_reg[0:JOBS-1];
  reg [31:0] inst_reg[0:JOBS-1];
  reg front_reg[0:JOBS-1];
  reg [COUNT_W-1:0] reserved_reg;
  reg [COUNT_W-1:0] used_reg;

  // Free entries beyond the reservations
  wire [COUNT_W-1:0] spare = JOBS_COUNT - reserved_reg - used_reg;

  // Turns of finish requests and resumes. Both come before leaf issue for a free entry, and
  // leaf issue also leaves two entries spare for them. A resume first books an entry with
  // a cycle in which leaf issue is held, so a compare gap reaches the decision stage one
  // issue-to-decision latency later and the resume is taken then at the latest.
  reg rsm_booked_reg;

  wire fin_take = s_fin_valid & (spare != {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] fin_count = {{(COUNT_W - 1) {1'b0}}, fin_take};
  wire rsm_book = s_rsm_valid & ~rsm_booked_reg & (spare > fin_count);
  wire rsm_unbook = rsm_booked_reg & ~s_rsm_valid;

  localparam [COUNT_W-1:0] KEEP_SPARE = 2;

  assign m_room = ~rsm_book & (spare > fin_count + KEEP_SPARE);
  assign s_rsm_ready = ~cmp_valid & (rsm_booked_reg | rsm_book);
  assign s_fin_ready = fin_take;

  wire rsm_take = s_rsm_valid & s_rsm_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsm_booked_reg <= 1'b0;
    end else if (rsm_take | rsm_unbook) begin
      rsm_booked_reg <= 1'b0;
    end else if (rsm_book) begin
      rsm_booked_reg <= 1'b1;
    end
  end

  // Lowest and highest free entries, distinct whenever both allocate
  reg [JOB_W-1:0] low_free;
  reg [JOB_W-1:0] high_free;
  integer i;

  always @(*) begin
    low_free  = {JOB_W{1'b0}};
    high_free = {JOB_W{1'b0}};
    for (i = JOBS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        low_free = i[JOB_W-1:0];
      end
    end
    for (i = 0; i < JOBS; i = i + 1) begin
      if (!busy_reg[i]) begin
        high_free = i[JOB_W-1:0];
      end
    end
  end

  // Decision source, the compare has priority over a resume
  wire [`JRT_SLOT_W-1:0] pass_slot = cmp_pass[PASS_W-1-:`JRT_SLOT_W];
  wire pass_terminate = cmp_pass[98];
  wire pass_last = cmp_pass[97];
  wire pass_improved = cmp_pass[96];
  wire [31:0] pass_cull = cmp_pass[95:64];
  wire [31:0] pass_best_det = cmp_pass[63:32];
  wire [31:0] pass_best_t = cmp_pass[31:0];
  wire rsm_accept = (s_rsm_decision == `JRT_DEC_ACCEPT) | (s_rsm_decision == `JRT_DEC_ACCEPT_TERM);

  wire decide = cmp_valid | rsm_take;
  wire [`JRT_SLOT_W-1:0] d_slot = cmp_valid ? pass_slot : s_rsm_slot;
  wire d_win = cmp_valid ? cmp_wins : rsm_accept;
  wire d_opaque = cmp_valid ? cmp_opaque : 1'b1;
  wire d_terminate = cmp_valid ? pass_terminate :
      (s_rsm_decision == `JRT_DEC_ACCEPT_TERM) | s_rsm_flags[`JRT_RF_TERMINATE];
  wire d_last = cmp_valid ? pass_last : s_rsm_last;
  wire d_improved = cmp_valid ? pass_improved : s_rsm_improved;
  wire [31:0] d_t = cmp_valid ? cmp_t : s_rsm_t;
  wire [31:0] d_det = cmp_valid ? cmp_det : s_rsm_det;
  wire [31:0] d_u = cmp_valid ? cmp_u : s_rsm_u;
  wire [31:0] d_v = cmp_valid ? cmp_v : s_rsm_v;
  wire [31:0] d_prim = cmp_valid ? cmp_prim : s_rsm_prim;
  wire [31:0] d_inst = cmp_valid ? cmp_inst : s_rsm_inst;
  wire d_front = cmp_valid ? cmp_front : s_rsm_front;
  wire [31:0] d_best_t = cmp_valid ? pass_best_t : s_rsm_best_t;
  wire [31:0] d_best_det = cmp_valid ? pass_best_det : s_rsm_best_det;
  wire [31:0] d_cull = cmp_valid ? pass_cull : s_rsm_cull;

  // Next step
  wire opaque_win = d_win & d_opaque;
  wire park = d_win & ~d_opaque;
  wire finish_now = opaque_win & d_terminate;
  wire improved_now = d_improved | opaque_win;
  wire refresh = d_last & improved_now;
  wire need_job = park | finish_now | refresh;
  wire [1:0] job_kind = park ? JOB_ANYHIT : finish_now ? JOB_FINISH : JOB_REFRESH;
  wire [1:0] step_kind = need_job ? STEP_WAIT : d_last ? STEP_POP : STEP_NEXT;
  wire decide_alloc = decide & need_job;
  wire use_best = (job_kind == JOB_REFRESH) & ~opaque_win;

  reg hit_valid_reg;
  reg cand_valid_reg;
  reg step_valid_reg;
  reg [`JRT_SLOT_W-1:0] rec_slot_reg;
  reg [31:0] rec_t_reg;
  reg [31:0] rec_det_reg;
  reg [31:0] rec_u_reg;
  reg [31:0] rec_v_reg;
  reg [31:0] rec_prim_reg;
  reg [31:0] rec_inst_reg;
  reg rec_front_reg;
  reg [1:0] step_kind_reg;
  reg step_improved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg  <= 1'b0;
      cand_valid_reg <= 1'b0;
      step_valid_reg <= 1'b0;
    end else begin
      hit_valid_reg  <= decide & opaque_win;
      cand_valid_reg <= decide & park;
      step_valid_reg <= decide;
    end
  end

  always @(posedge clk) begin
    rec_slot_reg <= d_slot;
    rec_t_reg <= d_t;
    rec_det_reg <= d_det;
    rec_u_reg <= d_u;
    rec_v_reg <= d_v;
    rec_prim_reg <= d_prim;
    rec_inst_reg <= d_inst;
    rec_front_reg <= d_front;
    step_kind_reg <= step_kind;
    step_improved_reg <= improved_now;
  end

  assign m_hit_valid = hit_valid_reg;
  assign m_cand_valid = cand_valid_reg;
  assign m_rec_slot = rec_slot_reg;
  assign m_rec_t = rec_t_reg;
  assign m_rec_det = rec_det_reg;
  assign m_rec_u = rec_u_reg;
  assign m_rec_v = rec_v_reg;
  assign m_rec_prim = rec_prim_reg;
  assign m_rec_inst = rec_inst_reg;
  assign m_rec_front = rec_front_reg;
  assign m_step_valid = step_valid_reg;
  assign m_step_slot = rec_slot_reg;
  assign m_step_kind = step_kind_reg;
  assign m_step_improved = step_improved_reg;

  // Divide queues, one for decision jobs and one for finish requests
  wire [JOB_W-1:0] decide_queue_data;
  wire [JOB_W-1:0] fin_queue_data;
  wire decide_queue_valid;
  wire fin_queue_valid;
  wire decide_queue_pop;
  wire fin_queue_pop;
  wire fin_divides = fin_take & ~s_fin_empty;
  wire decide_divides = decide_alloc & (job_kind != JOB_REFRESH);

  /* verilator lint_off PINCONNECTEMPTY */
  // Each job is queued once, so the queues never fill and their ready and count are unused
  jrt_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOBS),
      .PTR_W  (JOB_W),
      .COUNT_W(COUNT_W)
  ) u_decide_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(decide_divides),
      .s_ready(),
      .s_data (low_free),
      .m_valid(decide_queue_valid),
      .m_ready(decide_queue_pop),
      .m_data (decide_queue_data),
      .m_count()
  );

  jrt_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOBS),
      .PTR_W  (JOB_W),
      .COUNT_W(COUNT_W)
  ) u_fin_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fin_divides),
      .s_ready(),
      .s_data (high_free),
      .m_valid(fin_queue_valid),
      .m_ready(fin_queue_pop),
      .m_data (fin_queue_data),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Divide issue, one job at a time in queue order, alternating between the queues
  reg issue_valid_reg;
  reg [JOB_W-1:0] issue_job_reg;
  reg [1:0] issue_op_reg;
  reg issue_turn_reg;

  wire issue_fire = issue_valid_reg & m_div_ready;
  wire issue_free = ~issue_valid_reg | (issue_fire & (issue_op_reg == 2'd2));
  wire take_fin = fin_queue_valid & (issue_turn_reg | ~decide_queue_valid);
  wire [JOB_W-1:0] next_job = take_fin ? fin_queue_data : decide_queue_data;
  wire next_valid = decide_queue_valid | fin_queue_valid;

  assign decide_queue_pop = issue_free & next_valid & ~take_fin;
  assign fin_queue_pop = issue_free & take_fin;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_turn_reg  <= 1'b0;
    end else if (issue_free) begin
      issue_valid_reg <= next_valid;
      if (next_valid) begin
        issue_turn_reg <= ~take_fin;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_free) begin
      issue_job_reg <= next_job;
      issue_op_reg  <= 2'd0;
    end else if (issue_fire) begin
      issue_op_reg <= issue_op_reg + 2'd1;
    end
  end

  assign m_div_valid = issue_valid_reg;
  assign m_div_a = num_reg[issue_job_reg][32*issue_op_reg+:32];
  assign m_div_b = det_reg[issue_job_reg];
  assign m_div_tag = {{(`JRT_DIV_TAG_W - JOB_W - 2) {1'b0}}, issue_op_reg, issue_job_reg};

  // Quotient return
  wire [JOB_W-1:0] back_job = s_div_tag[JOB_W-1:0];
  wire [1:0] back_op = s_div_tag[JOB_W+1:JOB_W];

  // Culling bound of a refresh, registered once after the decision
  reg bound_valid_reg;
  reg [JOB_W-1:0] bound_job_reg;
  reg [31:0] bound_t_reg;
  reg [31:0] bound_det_reg;
  reg [31:0] bound_cull_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_valid_reg <= 1'b0;
    end else begin
      bound_valid_reg <= decide_alloc & (job_kind == JOB_REFRESH);
    end
  end

  always @(posedge clk) begin
    bound_job_reg  <= low_free;
    bound_t_reg    <= use_best ? d_best_t : d_t;
    bound_det_reg  <= use_best ? d_best_det : d_det;
    bound_cull_reg <= d_cull;
  end

  wire bound_valid;
  wire [31:0] bound;
  wire [JOB_W-1:0] bound_job;
  wire [31:0] bound_old_cull;

  jrt_hit_bound #(
      .PASS_W(JOB_W + 32)
  ) u_bound (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bound_valid_reg),
      .s_t    (bound_t_reg),
      .s_det  (bound_det_reg),
      .s_pass ({bound_job_reg, bound_cull_reg}),
      .m_valid(bound_valid),
      .m_bound(bound),
      .m_pass ({bound_job, bound_old_cull})
  );

  wire bound_lt;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_fp_cmp u_cull_cmp (
      .s_a        (bound),
      .s_b        (bound_old_cull),
      .m_lt       (bound_lt),
      .m_eq       (),
      .m_le       (),
      .m_unordered()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [31:0] new_cull = bound_lt ? bound : bound_old_cull;

  // Output selection, round robin, held while an output waits
  wire [JOBS-1:0] res_ready_jobs;
  wire [JOBS-1:0] done_ready_jobs;

  genvar j;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_ready
      assign res_ready_jobs[j]  = done_reg[j] & (kind_reg[j] != JOB_REFRESH);
      assign done_ready_jobs[j] = done_reg[j] & (kind_reg[j] == JOB_REFRESH);
    end
  endgenerate

  wire res_any;
  wire done_any;
  wire [JOB_W-1:0] res_pick;
  wire [JOB_W-1:0] done_pick;
  reg [JOB_W-1:0] res_ptr_reg;
  reg [JOB_W-1:0] done_ptr_reg;

  jrt_hit_pick #(
      .N  (JOBS),
      .N_W(JOB_W)
  ) u_res_pick (
      .s_req  (res_ready_jobs),
      .s_start(res_ptr_reg),
      .m_any  (res_any),
      .m_index(res_pick)
  );

  jrt_hit_pick #(
      .N  (JOBS),
      .N_W(JOB_W)
  ) u_done_pick (
      .s_req  (done_ready_jobs),
      .s_start(done_ptr_reg),
      .m_any  (done_any),
      .m_index(done_pick)
  );

  reg res_hold_reg;
  reg done_hold_reg;
  reg [JOB_W-1:0] res_job_reg;
  reg [JOB_W-1:0] done_job_reg;

  wire [JOB_W-1:0] res_job = res_hold_reg ? res_job_reg : res_pick;
  wire [JOB_W-1:0] done_job = done_hold_reg ? done_job_reg : done_pick;
  wire res_fire = m_res_valid & m_res_ready;
  wire done_fire = m_done_valid & m_done_ready;

  assign m_res_valid  = res_hold_reg | res_any;
  assign m_done_valid = done_hold_reg | done_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_hold_reg  <= 1'b0;
      done_hold_reg <= 1'b0;
      res_ptr_reg   <= {JOB_W{1'b0}};
      done_ptr_reg  <= {JOB_W{1'b0}};
    end else begin
      res_hold_reg  <= m_res_valid & ~m_res_ready;
      done_hold_reg <= m_done_valid & ~m_done_ready;
      if (res_fire) begin
        res_ptr_reg <= res_job + 1'b1;
      end
      if (done_fire) begin
        done_ptr_reg <= done_job + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    res_job_reg  <= res_job;
    done_job_reg <= done_job;
  end

  // Result fields
  wire [1:0] res_kind = kind_reg[res_job];
  wire res_hit = (res_kind != JOB_MISS);

  assign m_res_slot = slot_reg[res_job];
  assign m_res_status = (res_kind == JOB_ANYHIT) ? `JRT_ST_ANYHIT :
      (res_kind == JOB_MISS) ? `JRT_ST_MISS : `JRT_ST_HIT;
  assign m_res_t = res_hit ? num_reg[res_job][31:0] : 32'd0;
  assign m_res_u = res_hit ? num_reg[res_job][63:32] : 32'd0;
  assign m_res_v = res_hit ? num_reg[res_job][95:64] : 32'd0;
  assign m_res_prim = res_hit ? prim_reg[res_job] : 32'd0;
  assign m_res_inst = res_hit ? inst_reg[res_job] : 32'd0;
  assign m_res_front = res_hit & front_reg[res_job];
  assign m_done_slot = slot_reg[done_job];
  assign m_done_cull = num_reg[done_job][31:0];

  // Job control: allocation, quotient count and release
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {JOBS{1'b0}};
      done_reg <= {JOBS{1'b0}};
    end else begin
      for (k = 0; k < JOBS; k = k + 1) begin
        if (decide_alloc && (low_free == k[JOB_W-1:0])) begin
          busy_reg[k] <= 1'b1;
        end
        if (fin_take && (high_free == k[JOB_W-1:0])) begin
          busy_reg[k] <= 1'b1;
          done_reg[k] <= s_fin_empty;
        end
        if (s_div_valid && (back_job == k[JOB_W-1:0]) && (wait_reg[k] == 2'd1)) begin
          done_reg[k] <= 1'b1;
        end
        if (bound_valid && (bound_job == k[JOB_W-1:0])) begin
          done_reg[k] <= 1'b1;
        end
        if ((res_fire && (res_job == k[JOB_W-1:0])) ||
            (done_fire && (done_job == k[JOB_W-1:0]))) begin
          busy_reg[k] <= 1'b0;
          done_reg[k] <= 1'b0;
        end
      end
    end
  end

  // Job data
  always @(posedge clk) begin
    if (decide_alloc) begin
      kind_reg[low_free]  <= job_kind;
      wait_reg[low_free]  <= 2'd3;
      slot_reg[low_free]  <= d_slot;
      num_reg[low_free]   <= {d_v, d_u, d_t};
      det_reg[low_free]   <= d_det;
      prim_reg[low_free]  <= d_prim;
      inst_reg[low_free]  <= d_inst;
      front_reg[low_free] <= d_front;
    end
    if (fin_take) begin
      kind_reg[high_free]  <= s_fin_empty ? JOB_MISS : JOB_FINISH;
      wait_reg[high_free]  <= s_fin_empty ? 2'd0 : 2'd3;
      slot_reg[high_free]  <= s_fin_slot;
      num_reg[high_free]   <= {s_fin_v, s_fin_u, s_fin_t};
      det_reg[high_free]   <= s_fin_det;
      prim_reg[high_free]  <= s_fin_prim;
      inst_reg[high_free]  <= s_fin_inst;
      front_reg[high_free] <= s_fin_front;
    end
    if (s_div_valid) begin
      wait_reg[back_job] <= wait_reg[back_job] - 2'd1;
      num_reg[back_job][32*back_op+:32] <= s_div_q;
    end
    if (bound_valid) begin
      num_reg[bound_job][31:0] <= new_cull;
    end
  end

  // Reservation and occupancy counts
  wire [1:0] allocations = {1'b0, decide_alloc} + {1'b0, fin_take};
  wire [1:0] releases = {1'b0, res_fire} + {1'b0, done_fire};
  wire [1:0] bookings = {1'b0, s_issue} + {1'b0, rsm_book};
  wire [1:0] arrivals = {1'b0, cmp_valid} + {1'b0, rsm_take | rsm_unbook};

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {COUNT_W{1'b0}};
      used_reg <= {COUNT_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(COUNT_W - 2) {1'b0}}, bookings} -
          {{(COUNT_W - 2) {1'b0}}, arrivals};
      used_reg <= used_reg + {{(COUNT_W - 2) {1'b0}}, allocations} -
          {{(COUNT_W - 2) {1'b0}}, releases};
    end
  end

endmodule
