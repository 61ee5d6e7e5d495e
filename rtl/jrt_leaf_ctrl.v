// Leaf issue, triangle hand-off to commit and commit's next steps. A ray issued
// from one of the leaf paths looks up the record of its current triangle or
// instance in the leaf copy of the node cache. Triangle lines pass through a
// line queue whose room is reserved at issue, so the cache result never waits,
// and a triangle's best hit is read from HIT one cycle before its tri pipe
// result reaches commit. Instance records have a queue of their own toward the
// instance step, and a record that finds it full is held until it is picked
// again by weight. A resumed ray issues from the leaf lists like any other, skips
// the lookup and takes its issue slot down to commit, where it decides in place
// of a triangle.
`include "jrt_defs.vh"

module jrt_leaf_ctrl #(
    parameter AGE_W         = 11,
    parameter CACHE_LATENCY = 6,
    parameter TRI_LATENCY   = 18,
    parameter TRI_TAG_W     = 83
) (
    input clk,
    input rst_n,

    // Leaf scheduler pick
    input                    s_pick_valid,
    output                   s_pick_ready,
    input  [`JRT_SLOT_W-1:0] s_pick_slot,
    input  [      AGE_W-1:0] s_pick_age,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the checker compares it with the issue order
    input                    s_pick_escalated,
    /* verilator lint_on UNUSEDSIGNAL */
    input                    s_oldest_valid,
    input  [      AGE_W-1:0] s_oldest_age,

    // Issues from the other paths, charged to the context's deficit, and
    // escalated issues of every path
    output                  m_charge_valid,
    output [`JRT_CTX_W-1:0] m_charge_ctx,
    output                  m_esc_valid,
    output [`JRT_CTX_W-1:0] m_esc_ctx,

    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    // Control state read at issue
    output [`JRT_SLOT_W-1:0] m_ctl_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Leaf issue needs only some fields of the record
    input  [ `JRT_CTL_W-1:0] s_ctl_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context configuration
    input [`JRT_NUM_CTX*`JRT_ADDR_W-1:0] s_ctx_root,
    input [ `JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,

    // Leaf lookup port of the node cache
    output                   m_look_valid,
    output [`JRT_SLOT_W-1:0] m_look_slot,
    output [ `JRT_CTX_W-1:0] m_look_ctx,
    output [`JRT_ADDR_W-1:0] m_look_addr,
    output                   m_look_reissue,
    input                    s_look_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot is carried here as well and only compared by the checker
    input  [`JRT_SLOT_W-1:0] s_look_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [            1:0] s_look_outcome,
    input  [`JRT_LINE_W-1:0] s_look_data,

    // Chained ray handed back by the cache, reissued beside the scheduler
    input                   s_reissue_valid,
    input [`JRT_SLOT_W-1:0] s_reissue_slot,

    // Resumed slots, and the issue of one
    input  [`JRT_NUM_SLOTS-1:0] s_resumed,
    output                      m_resume_take_valid,
    output [   `JRT_SLOT_W-1:0] m_resume_take_slot,

    // tmin of each slot, written at world setup
    input                   s_tmin_wr_valid,
    input [`JRT_SLOT_W-1:0] s_tmin_wr_slot,
    input [  `JRT_FP_W-1:0] s_tmin_wr_data,

    // Triangle record read
    output                   m_tri_rd_valid,
    output                   m_tri_rd_object,
    output [`JRT_SLOT_W-1:0] m_tri_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above the instance ID are spare
    input  [ `JRT_REQ_W-1:0] s_tri_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tri pipe
    output                    m_pipe_valid,
    output [   TRI_TAG_W-1:0] m_pipe_tag,
    output [ `JRT_LINE_W-1:0] m_pipe_tri,
    output [            95:0] m_pipe_org,
    output [             5:0] m_pipe_axes,
    output [            95:0] m_pipe_shear,
    output [`JRT_RFLAG_W-1:0] m_pipe_ray_flags,
    output [             7:0] m_pipe_inst_flags,

    input                 s_res_valid,
    input [TRI_TAG_W-1:0] s_res_tag,
    input                 s_res_candidate,
    input [         31:0] s_res_t,
    input [         31:0] s_res_det,
    input [         31:0] s_res_u,
    input [         31:0] s_res_v,
    input [         31:0] s_res_prim,
    input                 s_res_front,
    input                 s_res_opaque,

    // Best hit read one cycle before the pipe result
    output                   m_hit_rd_valid,
    output [`JRT_SLOT_W-1:0] m_hit_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the best-hit fields of the record are compared
    input  [ `JRT_REQ_W-1:0] s_hit_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output [`JRT_SLOT_W-1:0] m_cull_slot,
    input  [  `JRT_FP_W-1:0] s_cull,

    // Hit commit, which takes a triangle in every cycle
    output                    m_tri_valid,
    output [ `JRT_SLOT_W-1:0] m_tri_slot,
    output                    m_tri_candidate,
    output [            31:0] m_tri_t,
    output [            31:0] m_tri_det,
    output [            31:0] m_tri_u,
    output [            31:0] m_tri_v,
    output [            31:0] m_tri_prim,
    output [            31:0] m_tri_inst,
    output                    m_tri_front,
    output                    m_tri_opaque,
    output                    m_tri_best_empty,
    output [            31:0] m_tri_best_t,
    output [            31:0] m_tri_best_det,
    output [            31:0] m_tri_best_prim,
    output [            31:0] m_tri_best_inst,
    output [            31:0] m_tri_tmin,
    output [            31:0] m_tri_tmax,
    output [            31:0] m_tri_cull,
    output [`JRT_RFLAG_W-1:0] m_tri_flags,
    output                    m_tri_last,
    output                    m_tri_improved,
    output                    m_tri_resume,

    // Commit's next step
    input                    s_step_valid,
    input  [`JRT_SLOT_W-1:0] s_step_slot,
    input  [`JRT_STEP_W-1:0] s_step_kind,
    input                    s_step_improved,
    output [`JRT_SLOT_W-1:0] m_step_ctl_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // A step needs only the context and the leaf position
    input  [ `JRT_CTL_W-1:0] s_step_ctl_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Leaf end after a culling refresh
    input                    s_done_valid,
    output                   s_done_ready,
    input  [`JRT_SLOT_W-1:0] s_done_slot,
    input  [  `JRT_FP_W-1:0] s_done_cull,
    output                   m_cull_wr_valid,
    output [`JRT_SLOT_W-1:0] m_cull_wr_slot,
    output [  `JRT_FP_W-1:0] m_cull_wr_data,

    // Next triangle of the leaf on the leaf list priority lane
    output                   m_prio_valid,
    output [`JRT_SLOT_W-1:0] m_prio_slot,
    output [ `JRT_CTX_W-1:0] m_prio_ctx,
    output                   m_ctl_wr_valid,
    output [`JRT_SLOT_W-1:0] m_ctl_wr_slot,
    output [            6:0] m_ctl_wr_fields,
    output [ `JRT_CTL_W-1:0] m_ctl_wr_data,

    // Retries, pops at a leaf end, aborts
    output                   m_retry_valid,
    output [`JRT_SLOT_W-1:0] m_retry_slot,
    output [ `JRT_CTX_W-1:0] m_retry_ctx,
    output [      AGE_W-1:0] m_retry_age,
    output                   m_pop_valid,
    output [`JRT_SLOT_W-1:0] m_pop_slot,
    output                   m_done_pop_valid,
    output [`JRT_SLOT_W-1:0] m_done_pop_slot,
    output                   m_abort_valid,
    output [`JRT_SLOT_W-1:0] m_abort_slot,

    // Instance records toward the instance path, and every return of an
    // instance record from its lookup, held or not
    output                   m_inst_enter_valid,
    output [`JRT_SLOT_W-1:0] m_inst_enter_slot,
    output                   m_inst_valid,
    input                    m_inst_ready,
    output [`JRT_SLOT_W-1:0] m_inst_slot,
    output [            7:0] m_inst_mask,
    output [`JRT_LINE_W-1:0] m_inst_line,

    // Leaf issues per context
    output [`JRT_NUM_CTX-1:0] m_cnt_leaf
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam ADDR_W = `JRT_ADDR_W;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam CODE_W = `JRT_CODE_W;
  localparam OFFSET_W = `JRT_OFFSET_W;
  localparam LINE_W = `JRT_LINE_W;
  localparam FLAGS_W = `JRT_RFLAG_W;
  localparam MASK_W = 8;
  localparam FP_W = `JRT_FP_W;

  localparam [1:0] OUT_HIT = 2'd0;
  localparam [1:0] OUT_RETRY = 2'd3;

  localparam [6:0] FIELDS_LEAF = 7'b0010000;

  // Issue side fields, carried through the lookup
  localparam SIDE_SPACE = SLOT_W;
  localparam SIDE_INST = SLOT_W + 1;
  localparam SIDE_LAST = SLOT_W + 2;
  localparam SIDE_IMPROVED = SLOT_W + 3;
  localparam SIDE_FLAGS = SLOT_W + 4;
  localparam SIDE_MASK = SIDE_FLAGS + FLAGS_W;
  localparam SIDE_W = SIDE_MASK + MASK_W;

  // Line stage entry: the side fields, context and line. Room taken at an
  // issue comes back 11 cycles later, in the cycle after the line leaves the
  // stage, so 11 credits keep leaf issue going in every cycle. Commit takes a
  // line in every cycle, so one register holds the lines.
  localparam ROOM_CREDITS = CACHE_LATENCY + 5;
  localparam QUEUE_LINE = SIDE_W + CTX_W;
  localparam QUEUE_W = QUEUE_LINE + LINE_W;
  localparam CREDIT_W = 4;
  localparam INST_DEPTH = 2;
  localparam INST_CREDIT_W = 2;

  // Cycles from the issue to the first cycle back in the list
  localparam [AGE_W-1:0] RETRY_DELAY = CACHE_LATENCY + 4;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  integer i;

  // Line queue room, taken at the issue and returned when the lookup ends or
  // the line leaves the queue
  reg [CREDIT_W-1:0] credit_reg;
  wire credit_take;
  wire [1:0] credit_back;
  wire has_credit = credit_reg != {CREDIT_W{1'b0}};

  reg [INST_CREDIT_W-1:0] inst_credit_reg;
  wire inst_room = inst_credit_reg != {INST_CREDIT_W{1'b0}};

  // Issue order over the paths into leaf issue
  wire hold_enter;
  wire [SLOT_W-1:0] hold_enter_slot;
  wire [CTX_W-1:0] hold_enter_ctx;
  wire hold_any;
  wire issue_valid;
  wire [SLOT_W-1:0] issue_slot;
  wire issue_reissue;
  wire issue_hold;
  wire issue_escalated;
  wire [AGE_W-1:0] issue_age;

  jrt_leaf_pick #(
      .AGE_W(AGE_W)
  ) u_leaf_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_weight         (s_weight),
      .s_esc_age        (s_esc_age),
      .s_pick_valid     (s_pick_valid),
      .s_pick_ready     (s_pick_ready),
      .s_pick_slot      (s_pick_slot),
      .s_pick_age       (s_pick_age),
      .s_oldest_valid   (s_oldest_valid),
      .s_oldest_age     (s_oldest_age),
      .s_reissue_valid  (s_reissue_valid),
      .s_reissue_slot   (s_reissue_slot),
      .s_hold_valid     (hold_enter),
      .s_hold_slot      (hold_enter_slot),
      .s_hold_ctx       (hold_enter_ctx),
      .m_hold_any       (hold_any),
      .s_room           (has_credit),
      .s_inst_room      (inst_room),
      .m_issue_valid    (issue_valid),
      .m_issue_slot     (issue_slot),
      .m_issue_reissue  (issue_reissue),
      .m_issue_hold     (issue_hold),
      .m_issue_escalated(issue_escalated),
      .m_issue_age      (issue_age)
  );

  assign credit_take = issue_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= ROOM_CREDITS[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, credit_take} +
                    {{(CREDIT_W - 1) {1'b0}}, credit_back[0]} +
                    {{(CREDIT_W - 1) {1'b0}}, credit_back[1]};
    end
  end

  // A: picked slot
  reg a_valid_reg;
  reg a_reissue_reg;
  reg a_hold_reg;
  reg a_escalated_reg;
  reg [SLOT_W-1:0] a_slot_reg;
  reg [AGE_W-1:0] a_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue_valid;
    end
    a_reissue_reg   <= issue_reissue;
    a_hold_reg      <= issue_hold;
    a_escalated_reg <= issue_escalated;
    a_slot_reg      <= issue_slot;
    a_age_reg       <= issue_age;
  end

  // B: leaf position and record index
  reg [NUM_SLOTS-1:0] improved_reg;

  assign m_ctl_rd_slot = a_slot_reg;

  wire [CTX_W-1:0] ctl_ctx = s_ctl_rd_data[`JRT_CTL_CTX];
  wire ctl_space = s_ctl_rd_data[`JRT_CTL_SPACE];
  wire [OFFSET_W-1:0] ctl_offset = s_ctl_rd_data[`JRT_CTL_NEXT_OFFSET];
  wire [CODE_W-1:0] ctl_code = s_ctl_rd_data[`JRT_CTL_NEXT_CODE];
  wire [2:0] ctl_index = s_ctl_rd_data[`JRT_CTL_LEAF_INDEX];
  wire [ADDR_W-7:0] ctl_blas = s_ctl_rd_data[`JRT_CTL_BLAS];

  // Instance records take room in their own queue once the control state shows
  // them. Without room the record is looked up and then held, so an instance
  // step that waits on setup never holds triangles behind it. A new record is
  // also held while others are held or on their way to the held lists, so
  // that it does not pass them.
  wire [1:0] inst_credit_back;
  reg b_valid_reg;
  reg b_held_reg;
  reg c_valid_reg;
  reg c_held_reg;
  reg [CACHE_LATENCY:1] d_valid_reg;
  reg [CACHE_LATENCY:1] d_held_reg;

  wire hold_busy = hold_any || (b_valid_reg && b_held_reg) || (c_valid_reg && c_held_reg) ||
      ((d_valid_reg & d_held_reg) != {CACHE_LATENCY{1'b0}});
  wire a_resume = a_valid_reg && !a_reissue_reg && !a_hold_reg && s_resumed[a_slot_reg];
  wire a_inst = ctl_code == `JRT_CODE_INSTANCE && !a_resume;
  wire inst_new_take = a_valid_reg && !a_hold_reg && a_inst && inst_room && !hold_busy;
  wire inst_credit_take = issue_hold || inst_new_take;
  wire a_owned = a_hold_reg || inst_new_take;
  wire a_held = a_inst && !a_owned;

  assign m_resume_take_valid = a_resume;
  assign m_resume_take_slot  = a_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_credit_reg <= INST_DEPTH[INST_CREDIT_W-1:0];
    end else begin
      inst_credit_reg <= inst_credit_reg - {{(INST_CREDIT_W - 1) {1'b0}}, inst_credit_take} +
                         {{(INST_CREDIT_W - 1) {1'b0}}, inst_credit_back[0]} +
                         {{(INST_CREDIT_W - 1) {1'b0}}, inst_credit_back[1]};
    end
  end

  reg b_reissue_reg;
  reg b_resume_reg;
  reg b_charged_reg;
  reg b_escalated_reg;
  reg b_owned_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  reg b_space_reg;
  reg b_inst_reg;
  reg b_last_reg;
  reg b_improved_reg;
  reg [FLAGS_W-1:0] b_flags_reg;
  reg [MASK_W-1:0] b_mask_reg;
  reg [OFFSET_W-1:0] b_record_reg;
  reg [ADDR_W-1:0] b_base_reg;
  reg [AGE_W-1:0] b_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_reissue_reg   <= a_reissue_reg;
    b_resume_reg    <= a_resume;
    b_charged_reg   <= a_reissue_reg || a_hold_reg;
    b_escalated_reg <= a_escalated_reg;
    b_owned_reg     <= a_owned;
    b_held_reg      <= a_held;
    b_slot_reg      <= a_slot_reg;
    b_ctx_reg       <= ctl_ctx;
    b_space_reg     <= ctl_space;
    b_inst_reg      <= a_inst;
    b_last_reg      <= {1'b0, ctl_index} + 4'd1 == ctl_code;
    b_improved_reg  <= improved_reg[a_slot_reg] && ctl_index != 3'd0;
    b_flags_reg     <= s_ctl_rd_data[`JRT_CTL_FLAGS];
    b_mask_reg      <= s_ctl_rd_data[`JRT_CTL_MASK];
    b_record_reg    <= ctl_offset + {{(OFFSET_W - 3) {1'b0}}, ctl_index};
    b_base_reg      <= ctl_space ? {ctl_blas, 6'b0} : s_ctx_root[ctl_ctx*ADDR_W+:ADDR_W];
    b_age_reg       <= a_age_reg;
  end

  // C: record address

  reg [SLOT_W-1:0] c_slot_reg;
  reg [CTX_W-1:0] c_ctx_reg;
  reg [ADDR_W-1:0] c_addr_reg;
  reg c_reissue_reg;
  reg c_resume_reg;
  reg c_owned_reg;
  reg [SIDE_W-1:0] c_side_reg;
  reg [AGE_W-1:0] c_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_slot_reg <= b_slot_reg;
    c_ctx_reg <= b_ctx_reg;
    c_addr_reg <= b_base_reg + {{(ADDR_W - OFFSET_W - 6) {1'b0}}, b_record_reg, 6'b0};
    c_reissue_reg <= b_reissue_reg;
    c_resume_reg <= b_resume_reg;
    c_owned_reg <= b_owned_reg;
    c_held_reg <= b_held_reg;
    c_age_reg <= b_age_reg;
    c_side_reg <= {
      b_mask_reg, b_flags_reg, b_improved_reg, b_last_reg, b_inst_reg, b_space_reg, b_slot_reg
    };
  end

  // A resume has no record to look up
  wire c_look = c_valid_reg && !c_resume_reg;

  assign m_look_valid   = c_look;
  assign m_look_slot    = c_slot_reg;
  assign m_look_ctx     = c_ctx_reg;
  assign m_look_addr    = c_addr_reg;
  assign m_look_reissue = c_reissue_reg;

  reg [`JRT_NUM_CTX-1:0] cnt_leaf;

  always @(*) begin
    cnt_leaf = {`JRT_NUM_CTX{1'b0}};
    cnt_leaf[c_ctx_reg] = c_look;
  end

  assign m_cnt_leaf = cnt_leaf;

  // Charges and escalations, once the context is known
  assign m_charge_valid = b_valid_reg && b_charged_reg;
  assign m_charge_ctx = b_ctx_reg;
  assign m_esc_valid = b_valid_reg && b_escalated_reg;
  assign m_esc_ctx = b_ctx_reg;

  // Lookup delay line
  reg [CACHE_LATENCY:1] d_owned_reg;
  reg [CACHE_LATENCY:1] d_resume_reg;
  reg [SIDE_W-1:0] d_side_reg[1:CACHE_LATENCY];
  reg [CTX_W-1:0] d_ctx_reg[1:CACHE_LATENCY];
  reg [AGE_W-1:0] d_age_reg[1:CACHE_LATENCY];

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg  <= {CACHE_LATENCY{1'b0}};
      d_resume_reg <= {CACHE_LATENCY{1'b0}};
    end else begin
      d_valid_reg  <= {d_valid_reg[CACHE_LATENCY-1:1], c_look};
      d_resume_reg <= {d_resume_reg[CACHE_LATENCY-1:1], c_valid_reg && c_resume_reg};
    end
    d_held_reg    <= {d_held_reg[CACHE_LATENCY-1:1], c_held_reg};
    d_owned_reg   <= {d_owned_reg[CACHE_LATENCY-1:1], c_owned_reg};
    d_side_reg[1] <= c_side_reg;
    d_ctx_reg[1]  <= c_ctx_reg;
    d_age_reg[1]  <= c_age_reg;
    for (i = 2; i <= CACHE_LATENCY; i = i + 1) begin
      d_side_reg[i] <= d_side_reg[i-1];
      d_ctx_reg[i]  <= d_ctx_reg[i-1];
      d_age_reg[i]  <= d_age_reg[i-1];
    end
  end

  // R: lookup result
  wire [SIDE_W-1:0] r_side = d_side_reg[CACHE_LATENCY];
  wire [SLOT_W-1:0] r_slot = r_side[SLOT_W-1:0];
  wire [CTX_W-1:0] r_ctx = d_ctx_reg[CACHE_LATENCY];
  wire [`JRT_CST_W-1:0] r_state = s_ctx_state[r_ctx*`JRT_CST_W+:`JRT_CST_W];
  wire r_stopped = r_state != `JRT_CST_RUNNING && r_state != `JRT_CST_DRAINING;
  wire r_hit = s_look_valid && s_look_outcome == OUT_HIT;
  wire r_retry = s_look_valid && s_look_outcome == OUT_RETRY;
  wire r_inst = r_side[SIDE_INST];
  wire r_held = d_held_reg[CACHE_LATENCY];
  wire r_owned = d_owned_reg[CACHE_LATENCY];
  wire r_resume = d_resume_reg[CACHE_LATENCY];
  wire r_push = ((r_hit && !r_inst) || r_resume) && !r_stopped;
  wire r_push_inst = r_hit && !r_stopped && r_inst && r_owned;

  assign m_abort_valid = (r_hit || r_retry || r_resume) && r_stopped;
  assign m_abort_slot = r_slot;
  assign m_retry_valid = r_retry && !r_stopped;
  assign m_retry_slot = r_slot;
  assign m_retry_ctx = r_ctx;

  // A retry goes back in front of its context's leaf list with the age it had
  // at its issue, so it keeps its place and its wait counts for escalation
  wire [AGE_W-1:0] r_age = d_age_reg[CACHE_LATENCY];
  wire [AGE_W:0] retry_age = {1'b0, r_age} + {1'b0, RETRY_DELAY};

  assign m_retry_age = retry_age[AGE_W] ? AGE_MAX : retry_age[AGE_W-1:0];
  assign hold_enter = r_hit && r_held && !r_stopped;
  assign m_inst_enter_valid = r_hit && r_inst && !r_stopped;
  assign m_inst_enter_slot = r_slot;
  assign hold_enter_slot = r_slot;
  assign hold_enter_ctx = r_ctx;
  assign credit_back[0] = (d_valid_reg[CACHE_LATENCY] || r_resume) && !r_push;
  assign inst_credit_back[0] = d_valid_reg[CACHE_LATENCY] && r_owned && !r_push_inst;

  // Line stage
  reg queue_valid_reg;
  reg queue_resume_reg;
  reg [QUEUE_W-1:0] queue_head_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= 1'b0;
    end else begin
      queue_valid_reg <= r_push;
    end
    if (r_push) begin
      queue_resume_reg <= r_resume;
      queue_head_reg   <= {s_look_data, r_ctx, r_side};
    end
  end

  wire queue_valid = queue_valid_reg;
  wire [QUEUE_W-1:0] queue_head = queue_head_reg;

  wire [SLOT_W-1:0] q_slot = queue_head[SLOT_W-1:0];
  wire q_space = queue_head[SIDE_SPACE];
  wire q_last = queue_head[SIDE_LAST];
  wire q_improved = queue_head[SIDE_IMPROVED];
  wire [FLAGS_W-1:0] q_flags = queue_head[SIDE_FLAGS+:FLAGS_W];
  wire [LINE_W-1:0] q_line = queue_head[QUEUE_LINE+:LINE_W];

  wire tri_take = queue_valid;

  assign credit_back[1] = tri_take;

  // Instance queue
  wire inst_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The instance step needs only the slot, mask and line
  wire [QUEUE_W-1:0] inst_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign inst_credit_back[1] = inst_valid && m_inst_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // Room is tracked by the instance credits
  jrt_fifo #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (INST_DEPTH),
      .PTR_W  (1),
      .COUNT_W(2)
  ) u_inst_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_push_inst),
      .s_ready(),
      .s_data ({s_look_data, r_ctx, r_side}),
      .m_valid(inst_valid),
      .m_ready(m_inst_ready),
      .m_data (inst_head),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_inst_valid    = inst_valid;
  assign m_inst_slot     = inst_head[SLOT_W-1:0];
  assign m_inst_mask     = inst_head[SIDE_MASK+:MASK_W];
  assign m_inst_line     = inst_head[QUEUE_LINE+:LINE_W];

  // T0: triangle record and tmin reads
  assign m_tri_rd_valid  = tri_take;
  assign m_tri_rd_object = q_space;
  assign m_tri_rd_slot   = q_slot;

  wire [31:0] tmin_rdata;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (32),
      .ADDR_W(SLOT_W)
  ) u_tmin (
      .clk    (clk),
      .s_we   (s_tmin_wr_valid),
      .s_waddr(s_tmin_wr_slot),
      .s_wdata(s_tmin_wr_data),
      .s_re   (tri_take),
      .s_raddr(q_slot),
      .m_rdata(tmin_rdata)
  );

  // A resume rides the tri pipe as an item whose result is ignored, so its HIT and
  // culling reads and its decision take the cycles its slot left free
  reg t1_valid_reg;
  reg t1_resume_reg;
  reg [SLOT_W-1:0] t1_slot_reg;
  reg t1_last_reg;
  reg t1_improved_reg;
  reg [FLAGS_W-1:0] t1_flags_reg;
  reg [LINE_W-1:0] t1_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= tri_take;
    end
    t1_resume_reg   <= queue_resume_reg;
    t1_slot_reg     <= q_slot;
    t1_last_reg     <= q_last;
    t1_improved_reg <= q_improved;
    t1_flags_reg    <= q_flags;
    t1_line_reg     <= q_line;
  end

  // T1: into the tri pipe, with the fields that commit needs in the tag
  localparam TAG_LAST = SLOT_W;
  localparam TAG_IMPROVED = SLOT_W + 1;
  localparam TAG_TMIN = SLOT_W + 2;
  localparam TAG_INST = TAG_TMIN + FP_W;
  localparam TAG_FLAGS = TAG_INST + `JRT_ID32_W;
  localparam TAG_RESUME = TAG_FLAGS + FLAGS_W;

  wire [`JRT_ID32_W-1:0] t1_inst_id = s_tri_rd_data[`JRT_WTRI_INST_ID];

  assign m_pipe_valid = t1_valid_reg;
  assign m_pipe_tag = {
    t1_resume_reg, t1_flags_reg, t1_inst_id, tmin_rdata, t1_improved_reg, t1_last_reg, t1_slot_reg
  };
  assign m_pipe_tri = t1_line_reg;
  assign m_pipe_org = s_tri_rd_data[`JRT_WTRI_ORG];
  assign m_pipe_shear = s_tri_rd_data[`JRT_WTRI_SHEAR];
  assign m_pipe_axes = s_tri_rd_data[`JRT_WTRI_AXES];
  assign m_pipe_inst_flags = s_tri_rd_data[`JRT_WTRI_INST_FLAGS];
  assign m_pipe_ray_flags = t1_flags_reg;

  // Slot delay beside the pipe for the HIT read
  reg [TRI_LATENCY-1:1] h_valid_reg;
  reg [SLOT_W-1:0] h_slot_reg[1:TRI_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      h_valid_reg <= {(TRI_LATENCY - 1) {1'b0}};
    end else begin
      h_valid_reg <= {h_valid_reg[TRI_LATENCY-2:1], t1_valid_reg};
    end
    h_slot_reg[1] <= t1_slot_reg;
    for (i = 2; i < TRI_LATENCY; i = i + 1) begin
      h_slot_reg[i] <= h_slot_reg[i-1];
    end
  end

  assign m_hit_rd_valid = h_valid_reg[TRI_LATENCY-1];
  assign m_hit_rd_slot  = h_slot_reg[TRI_LATENCY-1];

  // Commit input, with the best hit that was just read
  wire [SLOT_W-1:0] e_slot = s_res_tag[SLOT_W-1:0];

  assign m_cull_slot      = e_slot;

  assign m_tri_valid      = s_res_valid;
  assign m_tri_slot       = e_slot;
  assign m_tri_last       = s_res_tag[TAG_LAST];
  assign m_tri_improved   = s_res_tag[TAG_IMPROVED];
  assign m_tri_tmin       = s_res_tag[TAG_TMIN+:FP_W];
  assign m_tri_inst       = s_res_tag[TAG_INST+:`JRT_ID32_W];
  assign m_tri_flags      = s_res_tag[TAG_FLAGS+:FLAGS_W];
  assign m_tri_resume     = s_res_tag[TAG_RESUME];
  assign m_tri_candidate  = s_res_candidate && !m_tri_resume;
  assign m_tri_t          = s_res_t;
  assign m_tri_det        = s_res_det;
  assign m_tri_u          = s_res_u;
  assign m_tri_v          = s_res_v;
  assign m_tri_prim       = s_res_prim;
  assign m_tri_front      = s_res_front;
  assign m_tri_opaque     = s_res_opaque;
  assign m_tri_best_t     = s_hit_rd_data[`JRT_HIT_T];
  assign m_tri_best_det   = s_hit_rd_data[`JRT_HIT_DET];
  assign m_tri_best_prim  = s_hit_rd_data[`JRT_HIT_PRIM];
  assign m_tri_best_inst  = s_hit_rd_data[`JRT_HIT_INST];
  assign m_tri_best_empty = s_hit_rd_data[`JRT_HIT_EMPTY];
  assign m_tri_tmax       = s_hit_rd_data[`JRT_HIT_T];
  assign m_tri_cull       = s_cull;

  // Commit steps: the next triangle goes straight back to the leaf list
  wire step_next = s_step_valid && s_step_kind == `JRT_STEP_NEXT;
  wire [2:0] step_index = s_step_ctl_data[`JRT_CTL_LEAF_INDEX];

  assign m_step_ctl_slot = s_step_slot;

  reg [`JRT_CTL_W-1:0] step_data;

  always @(*) begin
    step_data = {`JRT_CTL_W{1'b0}};
    step_data[`JRT_CTL_LEAF_INDEX] = step_index + 3'd1;
  end

  assign m_prio_valid    = step_next;
  assign m_prio_slot     = s_step_slot;
  assign m_prio_ctx      = s_step_ctl_data[`JRT_CTL_CTX];
  assign m_ctl_wr_valid  = step_next;
  assign m_ctl_wr_slot   = s_step_slot;
  assign m_ctl_wr_fields = FIELDS_LEAF;
  assign m_ctl_wr_data   = step_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      improved_reg <= {NUM_SLOTS{1'b0}};
    end else if (step_next) begin
      improved_reg[s_step_slot] <= s_step_improved;
    end
  end

  assign m_pop_valid      = s_step_valid && s_step_kind == `JRT_STEP_POP;
  assign m_pop_slot       = s_step_slot;

  // Refreshed culling distance, then the pop
  assign s_done_ready     = 1'b1;
  assign m_cull_wr_valid  = s_done_valid;
  assign m_cull_wr_slot   = s_done_slot;
  assign m_cull_wr_data   = s_done_cull;
  assign m_done_pop_valid = s_done_valid;
  assign m_done_pop_slot  = s_done_slot;

endmodule
