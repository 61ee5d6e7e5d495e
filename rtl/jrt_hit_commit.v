`include "jrt_defs.vh"

// Commits one triangle result or resume per cycle and runs the divides that a committed hit
// needs. jrt_hit_cmp decides the winner, and the decision stage writes HIT, parks the ray or
// picks its next step in every cycle without waiting for room. A resume comes in leaf issue's
// slot like a triangle and reads its parked candidate from CAND a cycle before its decision,
// which is why a parking candidate is written to CAND at that stage. A leaf end that
// improved the best takes its culling bound from jrt_hit_bound on its way to the done port.
// A finish or an any-hit record leaves only its kind and a place on the divide list
// (jrt_hit_list), and a job entry is taken when the list head starts and reads its
// numerators from the read copy of HIT or CAND that only job starts use.
module jrt_hit_commit #(
    parameter JOBS  = 32,
    parameter JOB_W = 5
) (
    input clk,
    input rst_n,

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

    // Resume of a parked ray in place of a triangle, never a candidate
    input                    s_tri_resume,
    input [             1:0] s_tri_decision,

    // Ray whose stack ran empty, joins the divide list
    input                   s_fin_valid,
    input [`JRT_SLOT_W-1:0] s_fin_slot,

    // HIT read of a finish job on the ray buffer's finish lane
    output                   m_hit_rd_valid,
    input                    m_hit_rd_ready,
    output [`JRT_SLOT_W-1:0] m_hit_rd_slot,
    input                    s_hit_rd_empty,
    /* verilator lint_off UNUSEDSIGNAL */
    // The read has a fixed latency, the valid is for the checker
    input                    s_hit_rd_valid,
    // Bits above the empty flag are spare
    input  [ `JRT_REQ_W-1:0] s_hit_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // CAND read of a resume, in the cycle its own slot leaves free
    output                   m_cand_rd_valid,
    output [`JRT_SLOT_W-1:0] m_cand_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `JRT_REQ_W-1:0] s_cand_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // CAND read of an any-hit job, on the job copy of CAND
    output                   m_cand_job_rd_valid,
    output [`JRT_SLOT_W-1:0] m_cand_job_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `JRT_REQ_W-1:0] s_cand_job_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // CAND write of a parking candidate, a cycle before its decision
    output                   m_cand_valid,
    output [`JRT_SLOT_W-1:0] m_cand_slot,
    output [          192:0] m_cand_record,

    // HIT write and park, sharing one slot and record
    output                   m_hit_valid,
    output                   m_park_valid,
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

    // Divide list joins of decisions, at m_rec_slot, and list heads taking an entry
    output                   m_list_join_valid,
    output                   m_list_take_valid,
    output [`JRT_SLOT_W-1:0] m_list_take_slot,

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

    // Leaf end after a culling refresh, taken in the cycle it is offered
    output                   m_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input                    m_done_ready,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Divide list kinds
  localparam LIST_FINISH = 1'b0;
  localparam LIST_ANYHIT = 1'b1;

  // Job entry kinds
  localparam [1:0] JOB_HIT = 2'd1;
  localparam [1:0] JOB_ANYHIT = 2'd2;
  localparam [1:0] JOB_MISS = 2'd3;

  // Fields passed beside the compare
  localparam FP_W = `JRT_FP_W;
  localparam PASS_BEST_T = 0;
  localparam PASS_BEST_DET = PASS_BEST_T + FP_W;
  localparam PASS_CULL = 2 * FP_W;
  localparam PASS_IMPROVED = 3 * FP_W;
  localparam PASS_LAST = PASS_IMPROVED + 1;
  localparam PASS_TERMINATE = PASS_LAST + 1;
  localparam PASS_DECISION = PASS_TERMINATE + 1;
  localparam PASS_RESUME = PASS_DECISION + 2;
  localparam PASS_SLOT = PASS_RESUME + 1;
  localparam PASS_W = PASS_SLOT + `JRT_SLOT_W;
  localparam EMPTY_BIT = `JRT_HIT_EMPTY;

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
  wire early_valid;
  wire early_wins;
  wire early_opaque;
  wire [192:0] early_record;
  wire [PASS_W-1:0] early_pass;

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
        s_tri_resume,
        s_tri_decision,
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
      .m_pass(cmp_pass),
      .m_early_valid(early_valid),
      .m_early_wins(early_wins),
      .m_early_opaque(early_opaque),
      .m_early_record(early_record),
      .m_early_pass(early_pass)
  );

  // A parking candidate is written to CAND from the compare's verdict, a cycle before its
  // decision, so that the cycle a resume's own slot leaves free comes before the resume's
  // decision. A resume in stage 3 reads CAND in that cycle instead.
  wire [`JRT_SLOT_W-1:0] early_slot = early_pass[PASS_SLOT+:`JRT_SLOT_W];
  wire early_resume = early_pass[PASS_RESUME];
  wire rsm_cand_read = early_valid & early_resume;

  assign m_cand_valid  = early_valid & early_wins & ~early_opaque & ~early_resume;
  assign m_cand_slot   = early_slot;
  assign m_cand_record = early_record;

  // Decision source. A resume decides with its CAND record as an opaque candidate that wins
  // or loses by the shader's decision.
  wire [`JRT_SLOT_W-1:0] pass_slot = cmp_pass[PASS_SLOT+:`JRT_SLOT_W];
  wire pass_resume = cmp_pass[PASS_RESUME];
  wire [1:0] pass_decision = cmp_pass[PASS_DECISION+:2];
  wire pass_terminate = cmp_pass[PASS_TERMINATE];
  wire pass_last = cmp_pass[PASS_LAST];
  wire pass_improved = cmp_pass[PASS_IMPROVED];
  wire [31:0] pass_cull = cmp_pass[PASS_CULL+:FP_W];
  wire [31:0] pass_best_det = cmp_pass[PASS_BEST_DET+:FP_W];
  wire [31:0] pass_best_t = cmp_pass[PASS_BEST_T+:FP_W];
  wire rsm_accept = (pass_decision == `JRT_DEC_ACCEPT) | (pass_decision == `JRT_DEC_ACCEPT_TERM);

  wire decide = cmp_valid;
  wire [`JRT_SLOT_W-1:0] d_slot = pass_slot;
  wire d_win = pass_resume ? rsm_accept : cmp_wins;
  wire d_opaque = pass_resume | cmp_opaque;
  wire d_terminate = pass_terminate | (pass_resume & (pass_decision == `JRT_DEC_ACCEPT_TERM));
  wire d_last = pass_last;
  wire d_improved = pass_improved;
  wire [31:0] d_t = pass_resume ? s_cand_rdata[`JRT_HIT_T] : cmp_t;
  wire [31:0] d_det = pass_resume ? s_cand_rdata[`JRT_HIT_DET] : cmp_det;
  wire [31:0] d_u = pass_resume ? s_cand_rdata[`JRT_HIT_U] : cmp_u;
  wire [31:0] d_v = pass_resume ? s_cand_rdata[`JRT_HIT_V] : cmp_v;
  wire [31:0] d_prim = pass_resume ? s_cand_rdata[`JRT_HIT_PRIM] : cmp_prim;
  wire [31:0] d_inst = pass_resume ? s_cand_rdata[`JRT_HIT_INST] : cmp_inst;
  wire d_front = pass_resume ? s_cand_rdata[`JRT_HIT_FRONT] : cmp_front;
  wire [31:0] d_best_t = pass_best_t;
  wire [31:0] d_best_det = pass_best_det;
  wire [31:0] d_cull = pass_cull;

  // Next step
  wire opaque_win = d_win & d_opaque;
  wire park = d_win & ~d_opaque;
  wire finish_now = opaque_win & d_terminate;
  wire improved_now = d_improved | opaque_win;
  wire refresh = d_last & improved_now & ~park & ~finish_now;
  wire need_job = park | finish_now | refresh;
  wire [1:0] step_kind = need_job ? STEP_WAIT : d_last ? STEP_POP : STEP_NEXT;
  wire decide_job = decide & (park | finish_now);
  wire decide_refresh = decide & refresh;

  reg hit_valid_reg;
  reg park_valid_reg;
  reg step_valid_reg;
  reg join_valid_reg;
  reg join_kind_reg;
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
      park_valid_reg <= 1'b0;
      step_valid_reg <= 1'b0;
      join_valid_reg <= 1'b0;
    end else begin
      hit_valid_reg  <= decide & opaque_win;
      park_valid_reg <= decide & park;
      step_valid_reg <= decide;
      join_valid_reg <= decide_job;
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
    join_kind_reg <= park ? LIST_ANYHIT : LIST_FINISH;
  end

  assign m_hit_valid = hit_valid_reg;
  assign m_park_valid = park_valid_reg;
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

  // Culling bound of a refresh, registered once after the decision
  reg bound_valid_reg;
  reg [`JRT_SLOT_W-1:0] bound_slot_reg;
  reg [31:0] bound_t_reg;
  reg [31:0] bound_det_reg;
  reg [31:0] bound_cull_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_valid_reg <= 1'b0;
    end else begin
      bound_valid_reg <= decide_refresh;
    end
  end

  always @(posedge clk) begin
    bound_slot_reg <= d_slot;
    bound_t_reg    <= opaque_win ? d_t : d_best_t;
    bound_det_reg  <= opaque_win ? d_det : d_best_det;
    bound_cull_reg <= d_cull;
  end

  wire bound_valid;
  wire [31:0] bound;
  wire [`JRT_SLOT_W-1:0] bound_slot;
  wire [31:0] bound_old_cull;

  jrt_hit_bound #(
      .PASS_W(`JRT_SLOT_W + 32)
  ) u_bound (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bound_valid_reg),
      .s_t    (bound_t_reg),
      .s_det  (bound_det_reg),
      .s_pass ({bound_slot_reg, bound_cull_reg}),
      .m_valid(bound_valid),
      .m_bound(bound),
      .m_pass ({bound_slot, bound_old_cull})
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

  // Leaf end. The leaf side takes it at once, so refreshes need no entry and never wait.
  reg done_valid_reg;
  reg [`JRT_SLOT_W-1:0] done_slot_reg;
  reg [31:0] done_cull_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= bound_valid;
    end
  end

  always @(posedge clk) begin
    done_slot_reg <= bound_slot;
    done_cull_reg <= bound_lt ? bound : bound_old_cull;
  end

  assign m_done_valid = done_valid_reg;
  assign m_done_slot  = done_slot_reg;
  assign m_done_cull  = done_cull_reg;

  // Divide list. A decision joins in the cycle of its HIT write or park, so the head's read
  // is always at least a cycle after the write.
  wire list_valid;
  wire list_ready;
  wire [`JRT_SLOT_W-1:0] list_slot;
  wire list_kind;

  jrt_hit_list u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid({s_fin_valid, join_valid_reg}),
      .s_join_slot ({s_fin_slot, rec_slot_reg}),
      .s_join_kind ({LIST_FINISH, join_kind_reg}),
      .m_valid     (list_valid),
      .m_ready     (list_ready),
      .m_slot      (list_slot),
      .m_kind      (list_kind)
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

  // Lowest free entry
  reg [JOB_W-1:0] low_free;
  integer i;

  always @(*) begin
    low_free = {JOB_W{1'b0}};
    for (i = JOBS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        low_free = i[JOB_W-1:0];
      end
    end
  end

  wire entry_free = ~&busy_reg;

  // Job start: the head takes an entry, then reads HIT for a finish or the job copy of CAND
  // for an any-hit record.
  reg start_valid_reg;
  reg start_kind_reg;
  reg [`JRT_SLOT_W-1:0] start_slot_reg;
  reg [JOB_W-1:0] start_job_reg;

  // A finish whose HIT is empty is a miss and skips the read, because leaf
  // issue's own HIT reads can hold the finish lane off for many cycles
  wire start_finish = start_valid_reg & (start_kind_reg == LIST_FINISH);
  wire start_empty = start_finish & s_hit_rd_empty;

  assign m_hit_rd_valid  = start_finish & ~s_hit_rd_empty;
  assign m_hit_rd_slot   = start_slot_reg;
  wire job_cand_read = start_valid_reg & (start_kind_reg == LIST_ANYHIT);

  assign m_cand_rd_valid = rsm_cand_read;
  assign m_cand_rd_slot = early_slot;
  assign m_cand_job_rd_valid = job_cand_read;
  assign m_cand_job_rd_slot = start_slot_reg;

  wire start_read = (m_hit_rd_valid & m_hit_rd_ready) | start_empty | job_cand_read;
  wire start_take = list_valid & entry_free & (~start_valid_reg | start_read);

  assign list_ready = start_take;
  assign m_list_join_valid = join_valid_reg;
  assign m_list_take_valid = start_take;
  assign m_list_take_slot = list_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= 1'b0;
    end else if (start_take) begin
      start_valid_reg <= 1'b1;
    end else if (start_read) begin
      start_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_take) begin
      start_kind_reg <= list_kind;
      start_slot_reg <= list_slot;
      start_job_reg  <= low_free;
    end
  end

  // Numerators arrive a cycle after the read
  reg fetch_valid_reg;
  reg fetch_kind_reg;
  reg fetch_empty_reg;
  reg [JOB_W-1:0] fetch_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= start_read;
    end
  end

  always @(posedge clk) begin
    fetch_kind_reg  <= start_kind_reg;
    fetch_empty_reg <= start_empty;
    fetch_job_reg   <= start_job_reg;
  end

  wire [EMPTY_BIT:0] fetch_rec = (fetch_kind_reg == LIST_ANYHIT) ? s_cand_job_rdata[EMPTY_BIT:0] :
      s_hit_rd_data[EMPTY_BIT:0];
  wire fetch_miss = (fetch_kind_reg == LIST_FINISH) & (fetch_empty_reg | fetch_rec[EMPTY_BIT]);
  wire fetch_divides = fetch_valid_reg & ~fetch_miss;

  // Divide queue in start order
  wire [JOB_W-1:0] queue_job;
  wire queue_valid;
  wire queue_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // Each job is queued once, so the queue never fills and its ready and count are unused
  jrt_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOBS),
      .PTR_W  (JOB_W),
      .COUNT_W(JOB_W + 1)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fetch_divides),
      .s_ready(),
      .s_data (fetch_job_reg),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_job),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Divide issue, one job at a time, t, u and v
  reg issue_valid_reg;
  reg [JOB_W-1:0] issue_job_reg;
  reg [1:0] issue_op_reg;

  wire issue_fire = issue_valid_reg & m_div_ready;
  wire issue_free = ~issue_valid_reg | (issue_fire & (issue_op_reg == 2'd2));

  assign queue_pop = issue_free & queue_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
    end else if (issue_free) begin
      issue_valid_reg <= queue_valid;
    end
  end

  always @(posedge clk) begin
    if (issue_free) begin
      issue_job_reg <= queue_job;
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

  // Result selection, round robin, held while the port waits
  wire res_any;
  wire [JOB_W-1:0] res_pick;
  reg [JOB_W-1:0] res_ptr_reg;

  jrt_hit_pick #(
      .N  (JOBS),
      .N_W(JOB_W)
  ) u_res_pick (
      .s_req  (done_reg),
      .s_start(res_ptr_reg),
      .m_any  (res_any),
      .m_index(res_pick)
  );

  reg res_hold_reg;
  reg [JOB_W-1:0] res_job_reg;

  wire [JOB_W-1:0] res_job = res_hold_reg ? res_job_reg : res_pick;
  wire res_fire = m_res_valid & m_res_ready;

  assign m_res_valid = res_hold_reg | res_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_hold_reg <= 1'b0;
      res_ptr_reg  <= {JOB_W{1'b0}};
    end else begin
      res_hold_reg <= m_res_valid & ~m_res_ready;
      if (res_fire) begin
        res_ptr_reg <= res_job + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    res_job_reg <= res_job;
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

  // Job control: entry taken at the start, done at the last quotient, free at the result
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {JOBS{1'b0}};
      done_reg <= {JOBS{1'b0}};
    end else begin
      for (k = 0; k < JOBS; k = k + 1) begin
        if (start_take && (low_free == k[JOB_W-1:0])) begin
          busy_reg[k] <= 1'b1;
        end
        if (fetch_valid_reg && fetch_miss && (fetch_job_reg == k[JOB_W-1:0])) begin
          done_reg[k] <= 1'b1;
        end
        if (s_div_valid && (back_job == k[JOB_W-1:0]) && (wait_reg[k] == 2'd1)) begin
          done_reg[k] <= 1'b1;
        end
        if (res_fire && (res_job == k[JOB_W-1:0])) begin
          busy_reg[k] <= 1'b0;
          done_reg[k] <= 1'b0;
        end
      end
    end
  end

  // Job data
  always @(posedge clk) begin
    if (start_take) begin
      slot_reg[low_free] <= list_slot;
    end
    if (fetch_valid_reg) begin
      kind_reg[fetch_job_reg] <= (fetch_kind_reg == LIST_ANYHIT) ? JOB_ANYHIT :
          fetch_miss ? JOB_MISS : JOB_HIT;
      wait_reg[fetch_job_reg] <= fetch_miss ? 2'd0 : 2'd3;
      num_reg[fetch_job_reg] <= {
        fetch_rec[`JRT_HIT_V], fetch_rec[`JRT_HIT_U], fetch_rec[`JRT_HIT_T]
      };
      det_reg[fetch_job_reg] <= fetch_rec[`JRT_HIT_DET];
      prim_reg[fetch_job_reg] <= fetch_rec[`JRT_HIT_PRIM];
      inst_reg[fetch_job_reg] <= fetch_rec[`JRT_HIT_INST];
      front_reg[fetch_job_reg] <= fetch_rec[`JRT_HIT_FRONT];
    end
    if (s_div_valid) begin
      wait_reg[back_job] <= wait_reg[back_job] - 2'd1;
      num_reg[back_job][32*back_op+:32] <= s_div_q;
    end
  end

endmodule
