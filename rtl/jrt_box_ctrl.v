// Box issue and box writeback. A ray picked by the box scheduler has its node
// address formed from the control state, is looked up in the box copy of the
// node cache and, on a hit, goes down the box pipe with its box record, which
// is read from WBOX or OBOX one cycle before the line arrives. Writeback makes
// the nearest passing child the next item, pushes the others and sends the
// ray to its box list, its leaf queue, the pop queue or a final status.
// Chained rays handed back by fills wait in a reissue queue beside the
// scheduler and take turns with its picks, and once the oldest head of either
// path has waited the escalation age it goes first.
`include "jrt_defs.vh"

module jrt_box_ctrl #(
    parameter CACHE_LATENCY = 6,
    parameter TAG_W         = 13,
    parameter AGE_W         = 11
) (
    input clk,
    input rst_n,

    // Box scheduler pick, taking turns with chained reissues
    input                       s_pick_valid,
    output                      s_pick_ready,
    input  [   `JRT_SLOT_W-1:0] s_pick_slot,
    input                       s_pick_deep,
    input                       s_pick_escalated,
    input  [         AGE_W-1:0] s_pick_age,
    input                       s_oldest_valid,
    input  [         AGE_W-1:0] s_oldest_age,
    input  [`JRT_ESC_AGE_W-1:0] s_esc_age,

    // Reissues charged to the scheduler, escalations counted per context
    output                  m_charge_valid,
    output [`JRT_CTX_W-1:0] m_charge_ctx,
    output                  m_esc_valid,
    output [`JRT_CTX_W-1:0] m_esc_ctx,

    // Control state read
    output [`JRT_SLOT_W-1:0] m_ctl_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Box issue needs only the context, space, next node and BLAS base
    input  [ `JRT_CTL_W-1:0] s_ctl_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context configuration
    input [`JRT_NUM_CTX*`JRT_ADDR_W-1:0] s_ctx_root,
    input [ `JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,

    // Box lookup port of the node cache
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

    // Spill staging: a ray deep enough to spill issues only with a staging
    // block reserved, which it holds until its writeback
    input  [`JRT_NUM_SLOTS-1:0] s_deep,
    input  [  `JRT_NUM_CTX-1:0] s_deep_ok,
    input  [  `JRT_NUM_CTX-1:0] s_deep_waiting,
    output                      m_reserve_valid,
    output [   `JRT_SLOT_W-1:0] m_reserve_slot,
    output                      m_release_valid,
    output [   `JRT_SLOT_W-1:0] m_release_slot,

    // A stack fill waits for its banks, so one pick is left empty
    input s_gap_valid,

    // Box record and culling distance reads
    output                   m_rec_valid,
    output                   m_rec_object,
    output [`JRT_SLOT_W-1:0] m_rec_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above tmin are spare
    input  [ `JRT_REQ_W-1:0] s_rec_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output [`JRT_SLOT_W-1:0] m_cull_slot,
    input  [  `JRT_FP_W-1:0] s_cull,

    // Box pipe
    output                   m_pipe_valid,
    output [      TAG_W-1:0] m_pipe_tag,
    output [`JRT_LINE_W-1:0] m_pipe_node,
    output [           95:0] m_pipe_org,
    output [           95:0] m_pipe_inv,
    output [           31:0] m_pipe_tmin,
    output [           31:0] m_pipe_tcull,
    output                   m_pipe_object,

    input                         s_res_valid,
    input [            TAG_W-1:0] s_res_tag,
    input [                  3:0] s_res_child_valid,
    input [    4*`JRT_CODE_W-1:0] s_res_child_code,
    input [  4*`JRT_OFFSET_W-1:0] s_res_child_offset,
    input [4*`JRT_STK_DIST_W-1:0] s_res_child_dist,
    input                         s_res_malformed,

    // Stack push
    output                          m_push_valid,
    output [       `JRT_SLOT_W-1:0] m_push_slot,
    output [                   1:0] m_push_count,
    output [3*`JRT_STK_ENTRY_W-1:0] m_push_entries,
    input                           s_push_overflow,

    // Next item into the control state
    output                   m_ctl_wr_valid,
    output [`JRT_SLOT_W-1:0] m_ctl_wr_slot,
    output [            6:0] m_ctl_wr_fields,
    output [ `JRT_CTL_W-1:0] m_ctl_wr_data,

    // Box list priority lane
    output                   m_prio_valid,
    output [`JRT_SLOT_W-1:0] m_prio_slot,
    output [ `JRT_CTX_W-1:0] m_prio_ctx,

    // Retry on the box queue, leaf items on the leaf queue, pops
    output                   m_retry_valid,
    output [`JRT_SLOT_W-1:0] m_retry_slot,
    output [      AGE_W-1:0] m_retry_age,
    output                   m_retry_front,
    output [ `JRT_CTX_W-1:0] m_retry_ctx,
    output                   m_leaf_valid,
    output [`JRT_SLOT_W-1:0] m_leaf_slot,
    output                   m_pop_valid,
    output [`JRT_SLOT_W-1:0] m_pop_slot,

    // Final statuses: aborts at the lookup result, errors at writeback
    output                     m_abort_valid,
    output [  `JRT_SLOT_W-1:0] m_abort_slot,
    output                     m_end_valid,
    output [  `JRT_SLOT_W-1:0] m_end_slot,
    output [`JRT_STATUS_W-1:0] m_end_status,

    // Box issues per context
    output [`JRT_NUM_CTX-1:0] m_cnt_box
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam ADDR_W = `JRT_ADDR_W;
  localparam CODE_W = `JRT_CODE_W;
  localparam OFFSET_W = `JRT_OFFSET_W;
  localparam DIST_W = `JRT_STK_DIST_W;
  localparam ENTRY_W = `JRT_STK_ENTRY_W;

  localparam ORDER_DEPTH = 16;
  localparam ORDER_W = 4;

  localparam [1:0] OUT_HIT = 2'd0;
  localparam [1:0] OUT_RETRY = 2'd3;

  localparam [6:0] FIELDS_NEXT = 7'b0011000;

  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // A lookup retry is timed from its pick, this many cycles earlier
  localparam [AGE_W-1:0] RETRY_DELAY = CACHE_LATENCY + 4;

  integer i;

  // Chained rays hold a pinned line and an MSHR until they look up again, so
  // they skip the lists and wait in a queue of their own, in the order the
  // fills handed them back
  wire reissue_q_valid;
  wire reissue_go;
  wire [SLOT_W-1:0] reissue_q_slot;
  wire [AGE_W-1:0] reissue_age;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_ready_lists #(
      .NUM_SRC(1),
      .AGE_W  (AGE_W),
      .NUM_CTX(1),
      .CTX_W  (1)
  ) u_reissue_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (s_reissue_valid),
      .s_prio_slot  (s_reissue_slot),
      .s_prio_ctx   (1'b0),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({SLOT_W{1'b0}}),
      .s_front_ctx  (1'b0),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid  (1'b0),
      .s_enq_ready  (),
      .s_enq_slot   ({SLOT_W{1'b0}}),
      .s_enq_ctx    (1'b0),
      .s_enq_age    ({AGE_W{1'b0}}),
      .s_deq_valid  (reissue_go),
      .s_deq_ctx    (1'b0),
      .m_deq_slot   (reissue_q_slot),
      .m_ready      (reissue_q_valid),
      .m_head_age   (reissue_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue turn
  // The empty pick of a gap reaches box writeback 22 cycles later as a cycle
  // without a push, which lets a landing stack fill have every bank.
  wire reissue_first;

  jrt_sched_paths #(
      .NUM_PATH(1),
      .AGE_W   (AGE_W)
  ) u_paths (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_stall         (s_gap_valid),
      .s_esc_age       (s_esc_age),
      .s_pick_valid    (s_pick_valid),
      .s_pick_escalated(s_pick_escalated),
      .s_oldest_valid  (s_oldest_valid),
      .s_oldest_age    (s_oldest_age),
      .m_pick_ready    (s_pick_ready),
      .s_path_valid    (reissue_q_valid),
      .s_path_age      (reissue_age),
      .m_path_take     (reissue_go),
      .m_path_escalated(reissue_first)
  );

  // A: picked slot
  reg a_valid_reg;
  reg a_reissue_reg;
  reg a_escalated_reg;
  reg a_pick_deep_reg;
  reg [SLOT_W-1:0] a_slot_reg;
  reg [AGE_W-1:0] a_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= !s_gap_valid && (s_pick_valid || reissue_go);
    end
    a_reissue_reg   <= reissue_go;
    a_escalated_reg <= reissue_go ? reissue_first : s_pick_escalated;
    a_pick_deep_reg <= !reissue_go && s_pick_deep;
    a_slot_reg      <= reissue_go ? reissue_q_slot : s_pick_slot;
    a_age_reg       <= reissue_go ? reissue_age : s_pick_age;
  end

  // B: control state of the ray
  assign m_ctl_rd_slot = a_slot_reg;

  wire [CTX_W-1:0] ctl_ctx = s_ctl_rd_data[`JRT_CTL_CTX];
  wire ctl_space = s_ctl_rd_data[`JRT_CTL_SPACE];
  wire [OFFSET_W-1:0] ctl_offset = s_ctl_rd_data[`JRT_CTL_NEXT_OFFSET];
  wire [ADDR_W-7:0] ctl_blas = s_ctl_rd_data[`JRT_CTL_BLAS];

  // The slot and the context select as one-hot words, so the stack's deep
  // flags and the context's staging flags reach the reserve output through
  // one AND-OR each, and the context's two flags are read in one select
  reg [`JRT_NUM_SLOTS-1:0] a_slot_hot;
  reg [`JRT_NUM_CTX-1:0] ctl_ctx_hot;

  always @(*) begin
    a_slot_hot = {`JRT_NUM_SLOTS{1'b0}};
    a_slot_hot[a_slot_reg] = 1'b1;
    ctl_ctx_hot = {`JRT_NUM_CTX{1'b0}};
    ctl_ctx_hot[ctl_ctx] = 1'b1;
  end

  wire a_deep = |(s_deep & a_slot_hot);

  // A deep ray reserves when it comes from its deep list, or is a reissued
  // chained ray of a context with no deep ray waiting. A reissued deep ray
  // that does not reserve looks up to settle its MSHR and then retries into
  // its deep list, behind the rays that waited there first. While a reissued
  // deep ray reserves, the deep lists offer no head of its context, so no
  // deep pick in the same cycle counts on that block.
  //
  // A ray whose previous block still waits in the release order does not
  // reserve, because the stack keeps one reservation per slot. It is held
  // and retries like a ray without a block.
  reg [ORDER_DEPTH-1:0] order_valid_reg;
  reg [SLOT_W-1:0] order_slot_reg[0:ORDER_DEPTH-1];
  reg a_release_waits;

  always @(*) begin
    a_release_waits = 1'b0;
    for (i = 0; i < ORDER_DEPTH; i = i + 1) begin
      if (order_valid_reg[i] && order_slot_reg[i] == a_slot_reg) a_release_waits = 1'b1;
    end
  end

  wire [`JRT_NUM_CTX-1:0] ctx_reserve = s_deep_ok &
      ({`JRT_NUM_CTX{a_pick_deep_reg}} | ({`JRT_NUM_CTX{a_reissue_reg}} & ~s_deep_waiting));
  wire a_reserve = a_deep && !a_release_waits && |(ctx_reserve & ctl_ctx_hot);

  assign m_reserve_valid = a_valid_reg && a_reserve;
  assign m_reserve_slot  = a_slot_reg;

  reg b_valid_reg;
  reg b_held_reg;
  reg b_reserved_reg;
  reg b_reissue_reg;
  reg b_escalated_reg;
  reg [AGE_W-1:0] b_age_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  reg b_space_reg;
  reg [OFFSET_W-1:0] b_offset_reg;
  reg [ADDR_W-1:0] b_base_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_reissue_reg   <= a_reissue_reg;
    b_escalated_reg <= a_escalated_reg;
    b_age_reg       <= a_age_reg;
    b_held_reg      <= a_deep && !a_reserve;
    b_reserved_reg  <= a_reserve;
    b_slot_reg      <= a_slot_reg;
    b_ctx_reg       <= ctl_ctx;
    b_space_reg     <= ctl_space;
    b_offset_reg    <= ctl_offset;
    b_base_reg      <= ctl_space ? {ctl_blas, 6'b0} : s_ctx_root[ctl_ctx*ADDR_W+:ADDR_W];
  end

  // Reissues and escalations by context, known once the control state is read
  assign m_charge_valid = b_valid_reg && b_reissue_reg;
  assign m_charge_ctx   = b_ctx_reg;
  assign m_esc_valid    = b_valid_reg && b_escalated_reg;
  assign m_esc_ctx      = b_ctx_reg;

  // C: node address

  reg c_valid_reg;
  reg [SLOT_W-1:0] c_slot_reg;
  reg [CTX_W-1:0] c_ctx_reg;
  reg c_space_reg;
  reg c_held_reg;
  reg c_reserved_reg;
  reg [ADDR_W-1:0] c_addr_reg;
  reg c_reissue_reg;
  reg [AGE_W-1:0] c_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_slot_reg     <= b_slot_reg;
    c_ctx_reg      <= b_ctx_reg;
    c_space_reg    <= b_space_reg;
    c_held_reg     <= b_held_reg;
    c_reserved_reg <= b_reserved_reg;
    c_addr_reg     <= b_base_reg + {{(ADDR_W - OFFSET_W - 6) {1'b0}}, b_offset_reg, 6'b0};
    c_reissue_reg  <= b_reissue_reg;
    c_age_reg      <= b_age_reg;
  end

  assign m_look_valid   = c_valid_reg;
  assign m_look_slot    = c_slot_reg;
  assign m_look_ctx     = c_ctx_reg;
  assign m_look_addr    = c_addr_reg;
  assign m_look_reissue = c_reissue_reg;

  reg [`JRT_NUM_CTX-1:0] cnt_box;

  always @(*) begin
    cnt_box = {`JRT_NUM_CTX{1'b0}};
    cnt_box[c_ctx_reg] = c_valid_reg;
  end

  assign m_cnt_box = cnt_box;

  // Lookup delay line, stage k holds the lookup of k cycles ago
  reg [CACHE_LATENCY:1] d_valid_reg;
  reg [SLOT_W-1:0] d_slot_reg[1:CACHE_LATENCY];
  reg [CTX_W-1:0] d_ctx_reg[1:CACHE_LATENCY];
  reg [CACHE_LATENCY:1] d_space_reg;
  reg [CACHE_LATENCY:1] d_held_reg;
  reg [CACHE_LATENCY:1] d_reserved_reg;
  reg [AGE_W-1:0] d_age_reg[1:CACHE_LATENCY];
  reg [CACHE_LATENCY:1] d_reissue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= {CACHE_LATENCY{1'b0}};
    end else begin
      d_valid_reg <= {d_valid_reg[CACHE_LATENCY-1:1], c_valid_reg};
    end
    d_slot_reg[1] <= c_slot_reg;
    d_ctx_reg[1]  <= c_ctx_reg;
    d_age_reg[1]  <= c_age_reg;
    d_space_reg   <= {d_space_reg[CACHE_LATENCY-1:1], c_space_reg};
    d_held_reg    <= {d_held_reg[CACHE_LATENCY-1:1], c_held_reg};
    d_reserved_reg <= {d_reserved_reg[CACHE_LATENCY-1:1], c_reserved_reg};
    d_reissue_reg <= {d_reissue_reg[CACHE_LATENCY-1:1], c_reissue_reg};
    for (i = 2; i <= CACHE_LATENCY; i = i + 1) begin
      d_slot_reg[i] <= d_slot_reg[i-1];
      d_ctx_reg[i]  <= d_ctx_reg[i-1];
      d_age_reg[i]  <= d_age_reg[i-1];
    end
  end

  // Record read one cycle ahead of the line
  localparam PRE = CACHE_LATENCY - 1;

  assign m_rec_valid  = d_valid_reg[PRE];
  assign m_rec_object = d_space_reg[PRE];
  assign m_rec_slot   = d_slot_reg[PRE];
  assign m_cull_slot  = d_slot_reg[PRE];

  reg [31:0] cull_reg;

  always @(posedge clk) begin
    cull_reg <= s_cull;
  end

  // R: lookup result
  wire [SLOT_W-1:0] r_slot = d_slot_reg[CACHE_LATENCY];
  wire [CTX_W-1:0] r_ctx = d_ctx_reg[CACHE_LATENCY];
  wire r_space = d_space_reg[CACHE_LATENCY];
  // Every context state is decoded first and the result's context picks one
  // flag, so the states pass a short gate and one AND-OR to the outputs
  reg [`JRT_NUM_CTX-1:0] ctx_stopped;
  reg [`JRT_NUM_CTX-1:0] r_ctx_hot;
  reg [`JRT_CST_W-1:0] state_c;

  always @(*) begin
    for (i = 0; i < `JRT_NUM_CTX; i = i + 1) begin
      state_c = s_ctx_state[i*`JRT_CST_W+:`JRT_CST_W];
      ctx_stopped[i] = state_c != `JRT_CST_RUNNING && state_c != `JRT_CST_DRAINING;
    end
    r_ctx_hot = {`JRT_NUM_CTX{1'b0}};
    r_ctx_hot[r_ctx] = 1'b1;
  end

  wire r_stopped = |(ctx_stopped & r_ctx_hot);
  wire r_hit = s_look_valid && s_look_outcome == OUT_HIT;
  wire r_retry = s_look_valid && s_look_outcome == OUT_RETRY;

  // A ray held back by the staging rule still looks up, so that a reissued
  // chained ray settles its MSHR, and then retries
  wire r_held = d_held_reg[CACHE_LATENCY];
  wire r_reserved = d_reserved_reg[CACHE_LATENCY];

  assign m_pipe_valid  = r_hit && !r_stopped && !r_held;
  assign m_pipe_tag    = {r_reserved, r_ctx, r_slot};
  assign m_pipe_node   = s_look_data;
  assign m_pipe_org    = s_rec_data[`JRT_WBOX_ORG];
  assign m_pipe_inv    = s_rec_data[`JRT_WBOX_INV];
  assign m_pipe_tmin   = s_rec_data[`JRT_WBOX_TMIN];
  assign m_pipe_tcull  = cull_reg;
  assign m_pipe_object = r_space;

  assign m_abort_valid = (r_hit || r_retry) && r_stopped;
  assign m_abort_slot  = r_slot;
  assign m_retry_valid = (r_retry || (r_hit && r_held)) && !r_stopped;
  assign m_retry_slot  = r_slot;

  // A retry keeps the wait it had at its pick. A ray picked from a list goes
  // back in front of it, because every ray behind it there is younger. A
  // reissued ray joins the box queue.
  assign m_retry_front = !d_reissue_reg[CACHE_LATENCY];
  assign m_retry_ctx   = r_ctx;

  wire [AGE_W-1:0] r_age = d_age_reg[CACHE_LATENCY];
  wire [  AGE_W:0] retry_age = {1'b0, r_age} + {1'b0, RETRY_DELAY};

  assign m_retry_age = retry_age[AGE_W] ? AGE_MAX : retry_age[AGE_W-1:0];

  // W0: writeback, the pushes go out at once
  wire [SLOT_W-1:0] w_slot = s_res_tag[SLOT_W-1:0];
  wire [CTX_W-1:0] w_ctx = s_res_tag[SLOT_W+:CTX_W];
  wire w_none = !s_res_child_valid[0];
  wire [1:0] w_push_count = {
    s_res_child_valid[2], s_res_child_valid[3] | (s_res_child_valid[1] & ~s_res_child_valid[2])
  };

  // Entry k is lane n-1-k, so the farthest child is deepest
  reg [3*ENTRY_W-1:0] w_entries;
  reg [ENTRY_W-1:0] lane_entry[0:3];

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      lane_entry[i] = {
        s_res_child_dist[i*DIST_W+:DIST_W],
        s_res_child_code[i*CODE_W+:CODE_W],
        s_res_child_offset[i*OFFSET_W+:OFFSET_W]
      };
    end
    w_entries = {3 * ENTRY_W{1'b0}};
    case (w_push_count)
      2'd1: w_entries[0+:ENTRY_W] = lane_entry[1];
      2'd2: w_entries[0+:2*ENTRY_W] = {lane_entry[1], lane_entry[2]};
      2'd3: w_entries = {lane_entry[1], lane_entry[2], lane_entry[3]};
      default: w_entries = {3 * ENTRY_W{1'b0}};
    endcase
  end

  assign m_push_valid   = s_res_valid && !s_res_malformed && w_push_count != 2'd0;
  assign m_push_slot    = w_slot;
  assign m_push_count   = w_push_count;
  assign m_push_entries = w_entries;

  // W1: route the ray
  reg w1_valid_reg;
  reg [SLOT_W-1:0] w1_slot_reg;
  reg [CTX_W-1:0] w1_ctx_reg;
  reg w1_reserved_reg;
  reg w1_malformed_reg;
  reg w1_none_reg;
  reg w1_overflow_reg;
  reg [CODE_W-1:0] w1_code_reg;
  reg [OFFSET_W-1:0] w1_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= s_res_valid;
    end
    w1_slot_reg      <= w_slot;
    w1_ctx_reg       <= w_ctx;
    w1_reserved_reg  <= s_res_tag[SLOT_W+CTX_W];
    w1_malformed_reg <= s_res_malformed;
    w1_none_reg      <= w_none;
    w1_overflow_reg  <= m_push_valid && s_push_overflow;
    w1_code_reg      <= s_res_child_code[0+:CODE_W];
    w1_offset_reg    <= s_res_child_offset[0+:OFFSET_W];
  end

  wire w1_error = w1_malformed_reg || w1_overflow_reg;
  wire w1_next = w1_valid_reg && !w1_error && !w1_none_reg;
  wire w1_node = w1_code_reg == `JRT_CODE_NODE;

  reg [`JRT_CTL_W-1:0] next_data;

  always @(*) begin
    next_data = {`JRT_CTL_W{1'b0}};
    next_data[`JRT_CTL_NEXT_OFFSET] = w1_offset_reg;
    next_data[`JRT_CTL_NEXT_CODE] = w1_code_reg;
  end

  assign m_ctl_wr_valid  = w1_next;
  assign m_ctl_wr_slot   = w1_slot_reg;
  assign m_ctl_wr_fields = FIELDS_NEXT;
  assign m_ctl_wr_data   = next_data;

  assign m_prio_valid    = w1_next && w1_node;
  assign m_prio_slot     = w1_slot_reg;
  assign m_prio_ctx      = w1_ctx_reg;
  assign m_leaf_valid    = w1_next && !w1_node;
  assign m_leaf_slot     = w1_slot_reg;
  assign m_pop_valid     = w1_valid_reg && !w1_error && w1_none_reg;
  assign m_pop_slot      = w1_slot_reg;

  // Staging releases: at the lookup result for a ray that does not enter the
  // pipe, at writeback for one that does. A writeback release goes out at
  // once. Lookup releases wait in pick order for a cycle without one, and the
  // pick of each such ray left its own writeback cycle empty, so every block
  // is released by the cycle after its pick reaches W1.
  wire r_release = d_valid_reg[CACHE_LATENCY] && r_reserved && !m_pipe_valid;
  wire w1_release = w1_valid_reg && w1_reserved_reg;

  reg [ORDER_W-1:0] order_head_reg;
  reg [ORDER_W-1:0] order_tail_reg;
  reg release_valid_reg;
  reg [SLOT_W-1:0] release_slot_reg;

  wire order_any = order_valid_reg != {ORDER_DEPTH{1'b0}};
  wire order_pop = order_any && !w1_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid_reg   <= {ORDER_DEPTH{1'b0}};
      order_head_reg    <= {ORDER_W{1'b0}};
      order_tail_reg    <= {ORDER_W{1'b0}};
      release_valid_reg <= 1'b0;
    end else begin
      if (order_pop) begin
        order_valid_reg[order_head_reg] <= 1'b0;
        order_head_reg <= order_head_reg + 1'b1;
      end
      if (r_release) begin
        order_valid_reg[order_tail_reg] <= 1'b1;
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      release_valid_reg <= w1_release || order_any;
    end
    if (r_release) order_slot_reg[order_tail_reg] <= r_slot;
    release_slot_reg <= w1_release ? w1_slot_reg : order_slot_reg[order_head_reg];
  end

  assign m_release_valid = release_valid_reg;
  assign m_release_slot  = release_slot_reg;

  // Slots in the reissue queue, only for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`JRT_NUM_SLOTS-1:0] reissue_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      reissue_pending <= {`JRT_NUM_SLOTS{1'b0}};
    end else begin
      if (reissue_go) reissue_pending[reissue_q_slot] <= 1'b0;
      if (s_reissue_valid) reissue_pending[s_reissue_slot] <= 1'b1;
    end
  end

  // Slots whose release waits in the order, only for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`JRT_NUM_SLOTS-1:0] order_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    order_pending = {`JRT_NUM_SLOTS{1'b0}};
    for (i = 0; i < ORDER_DEPTH; i = i + 1) begin
      if (order_valid_reg[i]) order_pending[order_slot_reg[i]] = 1'b1;
    end
  end

  assign m_end_valid  = w1_valid_reg && w1_error;
  assign m_end_slot   = w1_slot_reg;
  assign m_end_status = w1_malformed_reg ? `JRT_ST_BVH_ERROR : `JRT_ST_STACK_OVF;

endmodule
