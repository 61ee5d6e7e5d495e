// Bounded wait of the leaf issue order over its three paths
`include "jrt_defs.vh"

module jrt_leaf_pick_prove (
    input                                  clk,
    input                                  rst_n,
    input  [                          0:0] s_push,
    input                                  s_reissue_push,
    input                                  s_hold_push,
    input  [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [                `JRT_CTX_W-1:0] s_charge_ctx,
    input                                  s_room,
    input                                  s_inst_room
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam AGE_W = 11;

  // Small configuration: one context list, the reissue queue and the held
  // records of one context, each a queue of two rays, escalation after two
  // cycles. Held records use slots 4 and 5.
  localparam USED = 1;
  localparam HOLD_USED = 1;
  localparam REISSUE_SRC = USED;
  localparam HOLD_SRC = USED + 1;
  localparam NUM_SRC = USED + 1 + HOLD_USED;
  localparam DEPTH = 2;
  localparam NUM_RAY = NUM_SRC * DEPTH;
  localparam HOLD_SLOT = 4;
  localparam ESC_AGE = 2;
  localparam BOUND = ESC_AGE + NUM_RAY;
  localparam RAY_AGE_W = 10;
  localparam WAIT_W = 6;

  reg  [        NUM_RAY-1:0] valid_reg;
  reg  [      RAY_AGE_W-1:0] age_reg       [0:NUM_RAY-1];
  reg  [         WAIT_W-1:0] wait_reg      [0:NUM_RAY-1];
  reg  [      HOLD_USED-1:0] hold_seq_reg;
  reg                        inst_room_reg;

  wire [  NUM_CTX*AGE_W-1:0] head_age;
  wire [        NUM_CTX-1:0] list_ready;
  wire                       pick_valid;
  wire                       pick_ready;
  wire [          CTX_W-1:0] pick_ctx;
  wire                       pick_escalated;
  wire                       oldest_valid;
  wire [          AGE_W-1:0] oldest_age;
  wire                       issue_valid;
  wire [         SLOT_W-1:0] issue_slot;
  wire                       issue_reissue;
  wire                       issue_hold;
  wire                       issue_escalated;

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
  endgenerate

  wire take = pick_valid && pick_ready;
  wire [AGE_W-1:0] pick_age = head_age[pick_ctx*AGE_W+:AGE_W];

  // Leaf scheduler, charged for every reissue and held record as at the top level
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
      .s_charge_valid  (issue_reissue || issue_hold),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_ctx      (pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (oldest_valid),
      .m_oldest_age    (oldest_age)
  );

  // Held records of context 0, two slots in turn
  wire [SLOT_W-1:0] hold_slot = HOLD_SLOT[SLOT_W-1:0] + {{(SLOT_W - 1) {1'b0}}, hold_seq_reg[0]};

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_leaf_pick #(
      .AGE_W(AGE_W)
  ) u_leaf_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_weight         (s_weight),
      .s_esc_age        (ESC_AGE[`JRT_ESC_AGE_W-1:0]),
      .s_pick_valid     (pick_valid),
      .s_pick_ready     (pick_ready),
      .s_pick_slot      ({SLOT_W{1'b0}}),
      .s_pick_age       (pick_age),
      .s_oldest_valid   (oldest_valid),
      .s_oldest_age     (oldest_age),
      .s_reissue_valid  (s_reissue_push),
      .s_reissue_slot   ({SLOT_W{1'b0}}),
      .s_hold_valid     (s_hold_push),
      .s_hold_slot      (hold_slot),
      .s_hold_ctx       ({CTX_W{1'b0}}),
      .m_hold_any       (),
      .s_room           (s_room),
      .s_inst_room      (s_inst_room),
      .m_issue_valid    (issue_valid),
      .m_issue_slot     (issue_slot),
      .m_issue_reissue  (issue_reissue),
      .m_issue_hold     (issue_hold),
      .m_issue_escalated(issue_escalated),
      .m_issue_age      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reset in the first cycle only. Weights are registers, so they hold, and
  // only the contexts in use have rays to charge.
  reg first_reg = 1'b1;
  reg [NUM_CTX*`JRT_WEIGHT_W-1:0] weight_reg;

  always @(posedge clk) begin
    first_reg  <= 1'b0;
    weight_reg <= s_weight;
  end

  integer k;

  always @(*) begin
    assume (rst_n == !first_reg);
    if (!first_reg) assume (s_weight == weight_reg);
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      if (k >= USED) assume (s_weight[k*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] == 4'd1);
      else assume (s_weight[k*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] != 4'd0);
    end
    assume (s_charge_ctx < USED);
  end

  // Issue and arrival per source
  wire [NUM_SRC-1:0] issue;
  wire [NUM_SRC-1:0] push;
  wire [NUM_SRC-1:0] counted;
  wire hold_counted = s_room && s_inst_room && inst_room_reg;

  generate
    for (g = 0; g < NUM_SRC; g = g + 1) begin : g_source
      if (g < USED) begin : g_list_source
        assign issue[g]   = take && pick_ctx == g;
        assign push[g]    = s_push[g];
        assign counted[g] = s_room;
      end else if (g == REISSUE_SRC) begin : g_reissue_source
        assign issue[g]   = issue_reissue;
        assign push[g]    = s_reissue_push;
        assign counted[g] = s_room;
      end else begin : g_hold_source
        localparam [SLOT_W-2:0] PAIR = HOLD_SLOT / 2 + g - HOLD_SRC;
        assign issue[g] = issue_hold && issue_slot[SLOT_W-1:1] == PAIR;
        assign push[g] = s_hold_push;
        assign counted[g] = hold_counted;
      end
    end
  endgenerate

  // Environment: a ray joins only a queue with room
  integer e;

  always @(*) begin
    for (e = 0; e < NUM_SRC; e = e + 1) begin
      if (push[e]) assume (!valid_reg[e*DEPTH+DEPTH-1] || issue[e]);
    end
  end

  // Queues shift on an issue and every waiting ray ages. A wait counts the
  // cycles in which the line queue has room, and for a held record also the
  // instance queue, since this cycle and the one before.
  wire [NUM_RAY-1:0] kept_valid;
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

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[g] <= 1'b0;
        end else begin
          valid_reg[g] <= from_valid || fill[g];
        end
        age_reg[g] <= fill[g] ? {RAY_AGE_W{1'b0}} :
            (from_age == {RAY_AGE_W{1'b1}}) ? from_age : from_age + 1'b1;
        wait_reg[g] <= fill[g] ? {WAIT_W{1'b0}} :
            (from_wait == {WAIT_W{1'b1}} || !counted[SRC]) ? from_wait : from_wait + 1'b1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_seq_reg  <= {HOLD_USED{1'b0}};
      inst_room_reg <= 1'b0;
    end else begin
      if (s_hold_push) hold_seq_reg <= ~hold_seq_reg;
      inst_room_reg <= s_inst_room;
    end
  end

  // Properties: every ray issues within the bound, and one ray per cycle
  reg late;
  reg long_wait;
  integer w;

  always @(*) begin
    late = 1'b0;
    long_wait = 1'b0;
    for (w = 0; w < NUM_RAY; w = w + 1) begin
      if (valid_reg[w] && wait_reg[w] >= BOUND) late = 1'b1;
      if (valid_reg[w] && wait_reg[w] >= BOUND - 2) long_wait = 1'b1;
    end
    if (rst_n) begin
      wait_bounded : assert (!late);
      cover_long_wait : cover (long_wait);
      one_issue : assert ({1'b0, take} + {1'b0, issue_reissue} + {1'b0, issue_hold} ==
                          {1'b0, issue_valid});
    end
  end

  // Once the oldest ray that may issue is two cycles past the escalation age,
  // a counted cycle issues a ray at most one cycle younger than it. The reissue
  // queue and the held-record lists stamp a ray in the cycle it enters, a cycle
  // before the ray model starts its age, so their rays look a cycle older.
  reg model_oldest_any;
  reg [RAY_AGE_W-1:0] model_oldest_age;
  reg issued_any;
  reg [RAY_AGE_W-1:0] issued_age;
  integer o;

  always @(*) begin
    model_oldest_any = 1'b0;
    model_oldest_age = {RAY_AGE_W{1'b0}};
    issued_any = 1'b0;
    issued_age = {RAY_AGE_W{1'b0}};
    for (o = 0; o < NUM_SRC; o = o + 1) begin
      if (valid_reg[o*DEPTH] && counted[o] && age_reg[o*DEPTH] >= model_oldest_age) begin
        model_oldest_any = 1'b1;
        model_oldest_age = age_reg[o*DEPTH];
      end
      if (issue[o]) begin
        issued_any = 1'b1;
        issued_age = age_reg[o*DEPTH];
      end
    end
    if (rst_n && s_room && model_oldest_any && model_oldest_age >= ESC_AGE + 2) begin
      oldest_first : assert (issued_any && {1'b0, issued_age} + 1'b1 >= {1'b0, model_oldest_age});
    end
  end

endmodule
