// Bounded wait of the DWRR scheduler with age escalation over several paths
`include "jrt_defs.vh"

module jrt_sched_prove (
    input                                  clk,
    input                                  rst_n,
    input  [             `JRT_NUM_CTX-1:0] s_push,
    input  [                          1:0] s_path_push,
    input  [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [                `JRT_CTX_W-1:0] s_charge_ctx,
    input                                  s_stall
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam AGE_W = `JRT_ESC_AGE_W;
  localparam NUM_PATH = 2;

  // Small configuration: four contexts and two paths, each a queue of two
  // rays, escalation after four cycles, stalls of at most 31 cycles in a row.
  localparam USED = 4;
  localparam NUM_SRC = USED + NUM_PATH;
  localparam DEPTH = 2;
  localparam NUM_RAY = NUM_SRC * DEPTH;
  localparam ESC_AGE = 4;
  localparam STALL_MAX = 31;
  localparam BOUND = ESC_AGE + NUM_RAY;
  localparam LONG_WAIT = 8;
  localparam RAY_AGE_W = 10;
  localparam WAIT_W = 5;
  localparam COUNT_W = 4;

  // Rays of every source, entry 0 at the head. Sources 0 to 3 are the
  // context lists and sources 4 and 5 the two paths.
  reg  [      NUM_RAY-1:0] valid_reg;
  reg  [    RAY_AGE_W-1:0] age_reg     [0:NUM_RAY-1];
  reg  [       WAIT_W-1:0] wait_reg    [0:NUM_RAY-1];
  reg  [              4:0] stall_run_reg;

  wire [NUM_CTX*AGE_W-1:0] head_age;
  wire [ NUM_PATH*AGE_W-1:0] path_age;
  wire [      NUM_CTX-1:0] list_ready;
  wire [     NUM_PATH-1:0] path_ready;
  wire                     pick_valid;
  wire                     pick_ready;
  wire [        CTX_W-1:0] pick_ctx;
  wire                     pick_escalated;
  wire                     oldest_valid;
  wire [        AGE_W-1:0] oldest_age;
  wire [     NUM_PATH-1:0] path_take;
  wire                     path_escalated;

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_list
      if (g < USED) begin : g_used
        assign list_ready[g] = valid_reg[g*DEPTH];
        assign head_age[g*AGE_W+:AGE_W] = {{(AGE_W - RAY_AGE_W) {1'b0}}, age_reg[g*DEPTH]};
      end else begin : g_unused
        assign list_ready[g] = 1'b0;
        assign head_age[g*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end
    end
    for (g = 0; g < NUM_PATH; g = g + 1) begin : g_path
      assign path_ready[g] = valid_reg[(USED+g)*DEPTH];
      assign path_age[g*AGE_W+:AGE_W] = {{(AGE_W - RAY_AGE_W) {1'b0}}, age_reg[(USED+g)*DEPTH]};
    end
  endgenerate

  wire take = pick_valid && pick_ready;

  // Every path issue is charged to some context, as the pipeline does
  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (list_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (s_weight),
      .s_head_age      (head_age),
      .s_esc_age       (ESC_AGE[`JRT_ESC_AGE_W-1:0]),
      .s_charge_valid  (|path_take),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_ctx      (pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (oldest_valid),
      .m_oldest_age    (oldest_age)
  );

  jrt_sched_paths #(
      .NUM_PATH(NUM_PATH),
      .AGE_W   (AGE_W)
  ) u_paths (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_stall         (s_stall),
      .s_esc_age       (ESC_AGE[`JRT_ESC_AGE_W-1:0]),
      .s_pick_valid    (pick_valid),
      .s_pick_escalated(pick_escalated),
      .s_oldest_valid  (oldest_valid),
      .s_oldest_age    (oldest_age),
      .m_pick_ready    (pick_ready),
      .s_path_valid    (path_ready),
      .s_path_age      (path_age),
      .m_path_take     (path_take),
      .m_path_escalated(path_escalated)
  );

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) assume (rst_n == !first_reg);

  // Issue and arrival per source
  wire [NUM_SRC-1:0] issue;
  wire [NUM_SRC-1:0] push;

  generate
    for (g = 0; g < NUM_SRC; g = g + 1) begin : g_source
      if (g < USED) begin : g_list_source
        assign issue[g] = take && pick_ctx == g;
        assign push[g]  = s_push[g];
      end else begin : g_path_source
        assign issue[g] = path_take[g-USED];
        assign push[g]  = s_path_push[g-USED];
      end
    end
  endgenerate

  // Environment: a ray joins only a queue with room, one per source and
  // cycle, and a stall lasts at most 31 cycles
  integer e;

  always @(*) begin
    for (e = 0; e < NUM_SRC; e = e + 1) begin
      if (push[e]) assume (!valid_reg[e*DEPTH+DEPTH-1] || issue[e]);
    end
    if (stall_run_reg == STALL_MAX[4:0]) assume (!s_stall);
  end

  // Queues shift on an issue, every waiting ray ages, and its wait counts
  // the cycles that are not stalled. A new ray takes the first free entry.
  wire [NUM_RAY-1:0] kept_valid;
  wire [RAY_AGE_W-1:0] kept_age[0:NUM_RAY-1];
  wire [WAIT_W-1:0] kept_wait[0:NUM_RAY-1];
  wire [NUM_RAY-1:0] fill;

  generate
    for (g = 0; g < NUM_RAY; g = g + 1) begin : g_ray
      localparam SRC = g / DEPTH;
      localparam POS = g % DEPTH;
      wire from_valid;
      wire [RAY_AGE_W-1:0] from_age;
      wire [WAIT_W-1:0] from_wait;

      if (POS == DEPTH - 1) begin : g_tail
        assign from_valid = !issue[SRC] && valid_reg[g];
        assign from_age   = age_reg[g];
        assign from_wait  = wait_reg[g];
      end else begin : g_inner
        assign from_valid = issue[SRC] ? valid_reg[g+1] : valid_reg[g];
        assign from_age   = issue[SRC] ? age_reg[g+1] : age_reg[g];
        assign from_wait  = issue[SRC] ? wait_reg[g+1] : wait_reg[g];
      end
      if (POS == 0) begin : g_first
        assign fill[g] = push[SRC] && !from_valid;
      end else begin : g_later
        assign fill[g] = push[SRC] && !from_valid && kept_valid[g-1];
      end

      assign kept_valid[g] = from_valid;
      assign kept_age[g] = (from_age == {RAY_AGE_W{1'b1}}) ? from_age : from_age + 1'b1;
      assign kept_wait[g] = (from_wait == {WAIT_W{1'b1}} || s_stall) ? from_wait :
          from_wait + 1'b1;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[g] <= 1'b0;
        end else begin
          valid_reg[g] <= from_valid || fill[g];
        end
        age_reg[g]  <= fill[g] ? {RAY_AGE_W{1'b0}} : kept_age[g];
        wait_reg[g] <= fill[g] ? {WAIT_W{1'b0}} : kept_wait[g];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_run_reg <= 5'd0;
    end else begin
      stall_run_reg <= s_stall ? stall_run_reg + 5'd1 : 5'd0;
    end
  end

  // Properties: every ray issues within the bound, one ray per cycle
  reg late;
  reg long_wait;
  integer w;

  always @(*) begin
    late = 1'b0;
    long_wait = 1'b0;
    for (w = 0; w < NUM_RAY; w = w + 1) begin
      if (valid_reg[w] && wait_reg[w] >= BOUND) late = 1'b1;
      if (valid_reg[w] && wait_reg[w] >= LONG_WAIT) long_wait = 1'b1;
    end
    if (rst_n) begin
      wait_bounded : assert (!late);
      one_issue : assert (!(take && (|path_take)));
    end
  end

  // Covers, reached by sched_cover.sby: both kinds of escalation, a head that
  // arrives past the escalation age, and a long wait
  wire old_arrival = issue[0] && valid_reg[1] && age_reg[1] >= ESC_AGE;

  always @(*) begin
    if (rst_n) begin
      cover_list_escalated : cover (take && pick_escalated);
      cover_path_escalated : cover (path_escalated);
      cover_old_arrival : cover (old_arrival);
      cover_long_wait : cover (long_wait);
    end
  end

  // Invariants of the ray model. Queues are packed and strictly older toward
  // the head, and an age counts every cycle a wait counts. Once a ray has
  // reached the escalation age, every issue is of a ray at least as old, so
  // its wait and the rays at least as old as it never sum past the bound.
  reg [COUNT_W-1:0] ahead;
  reg packed_wrong;
  reg order_wrong;
  reg age_wrong;
  reg rank_wrong;
  integer s;
  integer i;
  integer r;
  integer x;

  always @(*) begin
    packed_wrong = 1'b0;
    order_wrong  = 1'b0;
    age_wrong    = 1'b0;
    rank_wrong   = 1'b0;
    for (s = 0; s < NUM_SRC; s = s + 1) begin
      for (i = 0; i + 1 < DEPTH; i = i + 1) begin
        r = s * DEPTH + i;
        if (valid_reg[r+1] && !valid_reg[r]) packed_wrong = 1'b1;
        if (valid_reg[r+1] && age_reg[r] <= age_reg[r+1]) order_wrong = 1'b1;
      end
    end
    for (r = 0; r < NUM_RAY; r = r + 1) begin
      if (valid_reg[r]) begin
        if ({1'b0, wait_reg[r]} > {1'b0, age_reg[r]}) age_wrong = 1'b1;
        if ({1'b0, age_reg[r]} > (STALL_MAX + 1) * wait_reg[r] + stall_run_reg) age_wrong = 1'b1;
        ahead = {COUNT_W{1'b0}};
        for (x = 0; x < NUM_RAY; x = x + 1) begin
          if (x != r && valid_reg[x] && age_reg[x] >= age_reg[r]) ahead = ahead + 1'b1;
        end
        if (age_reg[r] >= ESC_AGE && wait_reg[r] + ahead > BOUND - 1) rank_wrong = 1'b1;
      end
    end
    if (rst_n) begin
      queue_packed : assert (!packed_wrong);
      queue_in_age_order : assert (!order_wrong);
      age_counts_wait : assert (!age_wrong);
      wait_and_rays_ahead : assert (!rank_wrong);
    end
  end

endmodule
