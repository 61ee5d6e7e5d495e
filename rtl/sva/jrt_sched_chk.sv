// Pick and escalation checks for jrt_sched
`include "jrt_defs.vh"

module jrt_sched_chk #(
    parameter AGE_W = 11
) (
    input                          clk,
    input                          rst_n,
    input [      `JRT_NUM_CTX-1:0] s_ready,
    input [      `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*AGE_W-1:0] s_head_age,
    input [    `JRT_ESC_AGE_W-1:0] s_esc_age,
    input                          m_pick_valid,
    input                          m_pick_ready,
    input [        `JRT_CTX_W-1:0] m_pick_ctx,
    input                          m_pick_escalated,
    input                          m_oldest_valid,
    input [             AGE_W-1:0] m_oldest_age,
    input [        `JRT_CTX_W-1:0] pointer_reg,
    input [      `JRT_NUM_CTX-1:0] credit
);

  wire [AGE_W-1:0] pick_age = s_head_age[m_pick_ctx*AGE_W+:AGE_W];

  // Only ready and eligible contexts are picked
  pick_is_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid |-> s_ready[m_pick_ctx] && s_eligible[m_pick_ctx]);

  // Work conserving
  pick_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (|(s_ready & s_eligible)) |-> m_pick_valid);

  escalated_head_is_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && m_pick_escalated |-> pick_age >= {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age});

  // The candidate given to the pipeline is the one escalated here
  escalation_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && m_pick_escalated |-> m_oldest_valid && m_oldest_age == pick_age);

  oldest_escalates :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_oldest_valid && m_oldest_age >= {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age}
      |-> m_pick_valid && m_pick_escalated);

  // The round-robin pointer only moves to a context it picked
  pointer_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && m_pick_ready && !m_pick_escalated |=> pointer_reg == $past(
      m_pick_ctx
  ));

  pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(m_pick_valid && m_pick_ready && !m_pick_escalated) |=> $stable(
      pointer_reg
  ));

  // Turns within a round: a round-robin pick with credit is the first wanted
  // context with credit after the last round-robin pick
  wire [`JRT_NUM_CTX-1:0] credit_wanted = s_ready & s_eligible & credit;
  wire [`JRT_CTX_W-1:0] pick_distance = m_pick_ctx - pointer_reg - 1'b1;
  reg turn_skipped;
  integer t;

  always @(*) begin
    turn_skipped = 1'b0;
    for (t = 0; t < `JRT_NUM_CTX; t = t + 1) begin
      if (credit_wanted[t] && t[`JRT_CTX_W-1:0] - pointer_reg - 1'b1 < pick_distance) begin
        turn_skipped = 1'b1;
      end
    end
  end

  pick_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && !m_pick_escalated && (|credit_wanted) |-> credit_wanted[m_pick_ctx]);

  turn_passes_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pick_valid && !m_pick_escalated |-> !turn_skipped);

  // Wait bound of the scheduler proof, counted in cycles the pick can be
  // taken. A head that takes over without a pick starts its own count again.
  // A head that arrives already past the escalation age, or a new escalation
  // age, starts every count again, because the proof assumes neither and the
  // wait budget adds the rays such a head puts ahead.
  localparam NUM_CTX_WAIT = `JRT_NUM_CTX;
  localparam WAIT_W = 12;
  localparam [AGE_W-1:0] HEAD_AGE_MAX = {AGE_W{1'b1}};

  wire [NUM_CTX_WAIT-1:0] wanted = s_ready & s_eligible;
  wire [AGE_W-1:0] esc_age_wide = {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age};
  wire [WAIT_W-1:0] wait_bound = {{(WAIT_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age} + 2 * NUM_CTX_WAIT;

  reg [NUM_CTX_WAIT-1:0] wanted_reg;
  reg [NUM_CTX_WAIT-1:0] taken_reg;
  reg [AGE_W-1:0] seen_age_reg[0:NUM_CTX_WAIT-1];
  reg [`JRT_ESC_AGE_W-1:0] seen_esc_reg;
  reg [WAIT_W-1:0] head_wait_reg[0:NUM_CTX_WAIT-1];
  reg [NUM_CTX_WAIT-1:0] taken;
  reg [NUM_CTX_WAIT-1:0] new_head;
  reg [NUM_CTX_WAIT-1:0] over_bound;
  reg old_arrival;
  integer c;

  always @(*) begin
    old_arrival = 1'b0;
    for (c = 0; c < NUM_CTX_WAIT; c = c + 1) begin
      taken[c] = m_pick_valid && m_pick_ready && m_pick_ctx == c[`JRT_CTX_W-1:0];
      new_head[c] = wanted[c] && (!wanted_reg[c] || taken_reg[c] ||
          s_head_age[c*AGE_W+:AGE_W] != ((seen_age_reg[c] == HEAD_AGE_MAX) ? HEAD_AGE_MAX :
                                                                              seen_age_reg[c] + 1'b1));
      if (new_head[c] && s_head_age[c*AGE_W+:AGE_W] >= esc_age_wide) old_arrival = 1'b1;
      over_bound[c] = head_wait_reg[c] >= wait_bound;
    end
  end

  wire wait_restart = old_arrival || s_esc_age != seen_esc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wanted_reg <= {NUM_CTX_WAIT{1'b0}};
      taken_reg  <= {NUM_CTX_WAIT{1'b0}};
    end else begin
      wanted_reg <= wanted;
      taken_reg  <= taken;
    end
    seen_esc_reg <= s_esc_age;
    for (c = 0; c < NUM_CTX_WAIT; c = c + 1) begin
      seen_age_reg[c] <= s_head_age[c*AGE_W+:AGE_W];
      if (!rst_n || wait_restart || !wanted[c] || taken[c] || new_head[c]) begin
        head_wait_reg[c] <= {WAIT_W{1'b0}};
      end else if (m_pick_ready && !over_bound[c]) begin
        head_wait_reg[c] <= head_wait_reg[c] + 1'b1;
      end
    end
  end

  head_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) over_bound == {NUM_CTX_WAIT{1'b0}});

endmodule

bind jrt_sched jrt_sched_chk #(
    .AGE_W(AGE_W)
) u_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_ready         (s_ready),
    .s_eligible      (s_eligible),
    .s_head_age      (s_head_age),
    .s_esc_age       (s_esc_age),
    .m_pick_valid    (m_pick_valid),
    .m_pick_ready    (m_pick_ready),
    .m_pick_ctx      (m_pick_ctx),
    .m_pick_escalated(m_pick_escalated),
    .m_oldest_valid  (m_oldest_valid),
    .m_oldest_age    (m_oldest_age),
    .pointer_reg     (pointer_reg),
    .credit          (credit)
);

// Escalation debt of jrt_sched, limited to 32 issues
module jrt_sched_debt_chk (
    input                  clk,
    input                  rst_n,
    input                  m_pick_valid,
    input                  m_pick_ready,
    input [`JRT_CTX_W-1:0] m_pick_ctx,
    input                  m_pick_escalated,
    input [      16*6-1:0] deficit
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam [5:0] DEBT_LIMIT = 6'b100000;

  wire take_escalated = m_pick_valid && m_pick_ready && m_pick_escalated;
  wire [5:0] picked_deficit = deficit[m_pick_ctx*6+:6];

  reg [NUM_CTX-1:0] above_credit;
  reg [NUM_CTX-1:0] at_limit;
  reg [5:0] debt_now;
  integer c;

  // A deficit above the largest weight can only come from a debt that wrapped
  always @(*) begin
    debt_now = 6'd0;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      above_credit[c] = !deficit[c*6+5] && deficit[c*6+:6] > 6'd15;
      at_limit[c] = deficit[c*6+:6] == DEBT_LIMIT;
      if (deficit[c*6+5] && 6'd0 - deficit[c*6+:6] > debt_now) begin
        debt_now = 6'd0 - deficit[c*6+:6];
      end
    end
  end

  escalation_debt_within_32 :
  assert property (@(posedge clk) disable iff (!rst_n) above_credit == {NUM_CTX{1'b0}});

  escalation_debt_holds_at_32 :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_escalated && picked_deficit == DEBT_LIMIT |=> deficit[$past(
      m_pick_ctx
  )*6+:6] == DEBT_LIMIT);

  // Deepest debt over the run, kept through resets for the report
  reg [5:0] debt_max_reg;

  initial debt_max_reg = 6'd0;

  always @(posedge clk) begin
    if (rst_n && debt_now > debt_max_reg) begin
      debt_max_reg <= debt_now;
    end
  end

  cover_escalation_debt_at_32 :
  cover property (@(posedge clk) disable iff (!rst_n) at_limit != {NUM_CTX{1'b0}});

  final begin
    if (debt_max_reg != 6'd0) begin
      $display("sched-bound: deepest escalation debt %0d issues (stated 32)", debt_max_reg);
    end
  end

endmodule

bind jrt_sched jrt_sched_debt_chk u_sched_debt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_pick_valid(m_pick_valid),
    .m_pick_ready(m_pick_ready),
    .m_pick_ctx(m_pick_ctx),
    .m_pick_escalated(m_pick_escalated),
    .deficit({
      deficit_reg[15],
      deficit_reg[14],
      deficit_reg[13],
      deficit_reg[12],
      deficit_reg[11],
      deficit_reg[10],
      deficit_reg[9],
      deficit_reg[8],
      deficit_reg[7],
      deficit_reg[6],
      deficit_reg[5],
      deficit_reg[4],
      deficit_reg[3],
      deficit_reg[2],
      deficit_reg[1],
      deficit_reg[0]
    })
);
