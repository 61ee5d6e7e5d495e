// Deficit round-robin scheduler over the sixteen contexts, one pick per cycle.
// A context spends one unit of deficit per issue, and the pointer moves past
// every context it picks, so the contexts with credit take one issue each in
// turn. When no ready context has credit left, every context gets its weight
// back at once, and a context that sat out the round banks it, up to a credit
// of 15. The oldest list head is found a cycle ahead, and once it has waited
// the escalation age it is issued ahead of the round-robin choice. Escalated
// picks and the pipeline's own issues from other paths (charges) are paid from
// the context's deficit, down to a debt of what the context earns in 256
// issues.
`include "jrt_defs.vh"

module jrt_sched #(
    parameter AGE_W      = 11,
    parameter NUM_CHARGE = 1
) (
    input clk,
    input rst_n,

    // Context state
    input [              `JRT_NUM_CTX-1:0] s_ready,
    input [              `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [        `JRT_NUM_CTX*AGE_W-1:0] s_head_age,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    // Issues from the other paths of the pipeline
    input [           NUM_CHARGE-1:0] s_charge_valid,
    input [NUM_CHARGE*`JRT_CTX_W-1:0] s_charge_ctx,

    // Pick
    output                  m_pick_valid,
    input                   m_pick_ready,
    output [`JRT_CTX_W-1:0] m_pick_ctx,
    output                  m_pick_escalated,

    // Escalation candidate
    output             m_oldest_valid,
    output [AGE_W-1:0] m_oldest_age
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam WEIGHT_W = `JRT_WEIGHT_W;
  localparam DEFICIT_W = 6;
  localparam [DEFICIT_W-1:0] DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};
  localparam [DEFICIT_W-1:0] CREDIT_MAX = 6'd15;
  localparam SUM_OF_WEIGHTS_W = WEIGHT_W + 4;
  localparam DEBT_SPAN = 256;
  localparam CHARGE_W = $clog2(NUM_CHARGE + 1);
  localparam SUM_W = DEFICIT_W + CHARGE_W + 1;

  integer                 i;
  integer                 j;

  reg     [DEFICIT_W-1:0] deficit_reg                 [0:NUM_CTX-1];
  reg     [DEFICIT_W-1:0] deficit_next                [0:NUM_CTX-1];
  reg     [    CTX_W-1:0] pointer_reg;
  reg                     last_valid_reg;
  reg     [    CTX_W-1:0] last_ctx_reg;
  reg                     first_valid_reg;
  reg     [    CTX_W-1:0] first_ctx_reg;
  reg     [    AGE_W-1:0] first_age_reg;
  reg                     second_valid_reg;
  reg     [    CTX_W-1:0] second_ctx_reg;
  reg     [    AGE_W-1:0] second_age_reg;

  // Credit per context
  // Credit and weight are both at most 15, so their sum fits the signed
  // deficit and only needs clamping back to 15.
  wire    [  NUM_CTX-1:0] want = s_ready & s_eligible;
  reg     [DEFICIT_W-1:0] weight                      [0:NUM_CTX-1];
  reg     [DEFICIT_W-1:0] refill_sum                  [0:NUM_CTX-1];
  reg     [DEFICIT_W-1:0] refilled                    [0:NUM_CTX-1];
  reg     [  NUM_CTX-1:0] credit;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      weight[i] = {{(DEFICIT_W - WEIGHT_W) {1'b0}}, s_weight[i*WEIGHT_W+:WEIGHT_W]};
      credit[i] = ~deficit_reg[i][DEFICIT_W-1] & (|deficit_reg[i]);
      refill_sum[i] = deficit_reg[i] + weight[i];
      refilled[i] = (~refill_sum[i][DEFICIT_W-1] & (refill_sum[i] > CREDIT_MAX)) ? CREDIT_MAX :
          refill_sum[i];
    end
  end

  // Refill debt
  // Without credit the deficit is zero or a debt, and the refilled deficit
  // is positive exactly when the weight exceeds the debt. A debt of 16 or
  // more is never covered by a weight.
  reg [DEFICIT_W-1:0] debt_now;
  reg [NUM_CTX-1:0] refill_open;
  reg [NUM_CTX*WEIGHT_W-1:0] refill_debt;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      debt_now = {DEFICIT_W{1'b0}} - deficit_reg[i];
      refill_open[i] = ~credit[i] & (debt_now[DEFICIT_W-1:WEIGHT_W] == {(DEFICIT_W - WEIGHT_W) {1'b0}});
      refill_debt[i*WEIGHT_W+:WEIGHT_W] = debt_now[WEIGHT_W-1:0];
    end
  end

  // Debt limit
  // A debt stops growing once it is worth 256 issues at the context's share,
  // that is once debt * W reaches 256 * w, with W the weight sum of the
  // contexts wanted in the last round. A light context whose escalations
  // alone keep it at its share can never pay back a deep debt, and a window
  // would then follow the debt instead of the weights.
  reg [                   NUM_CTX-1:0] seen_reg;
  reg [          SUM_OF_WEIGHTS_W-1:0] weight_sum_reg;
  reg [          SUM_OF_WEIGHTS_W-1:0] seen_sum;
  reg [                   NUM_CTX-1:0] debt_full;
  reg [                 DEFICIT_W-1:0] debt;
  reg [DEFICIT_W+SUM_OF_WEIGHTS_W-1:0] debt_worth;

  always @(*) begin
    seen_sum = {SUM_OF_WEIGHTS_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (seen_reg[i]) begin
        seen_sum = seen_sum + {{(SUM_OF_WEIGHTS_W - WEIGHT_W) {1'b0}}, s_weight[i*WEIGHT_W+:WEIGHT_W]};
      end
      debt = {DEFICIT_W{1'b0}} - deficit_reg[i];
      debt_worth = debt * weight_sum_reg;
      debt_full[i] = (deficit_reg[i] == DEFICIT_FLOOR) | (~credit[i] &
          (debt_worth >= DEBT_SPAN * s_weight[i*WEIGHT_W+:WEIGHT_W]));
    end
  end

  // Every round-robin choice starts after the context picked last, so a
  // context with credit waits for every other context with credit before its
  // next turn.
  wire [CTX_W-1:0] pointer_after = pointer_reg + 1'b1;

  // Escalation candidates
  // The context picked last cycle has a new head, so its old head is dropped
  // from the tree result and its new head age is compared on its own. A head
  // whose context lost eligibility since is dropped the same way. A context's
  // head can also change without a pick, when its deep and box lists swap
  // heads, so a candidate whose current age is not the one the tree saw is
  // dropped too.
  wire first_live = first_valid_reg & ~(last_valid_reg & (first_ctx_reg == last_ctx_reg));
  wire second_live = second_valid_reg & ~(last_valid_reg & (second_ctx_reg == last_ctx_reg));
  reg [NUM_CTX-1:0] first_sel;
  reg [NUM_CTX-1:0] second_sel;
  reg [NUM_CTX-1:0] last_sel;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      first_sel[i]  = first_live & (first_ctx_reg == i[CTX_W-1:0]);
      second_sel[i] = second_live & (second_ctx_reg == i[CTX_W-1:0]);
      last_sel[i]   = last_valid_reg & (last_ctx_reg == i[CTX_W-1:0]);
    end
  end

  // Same-cycle pick
  // The register terms above are worked out ahead of the context inputs, and
  // the pick module holds every path from those inputs to the pick outputs.
  // An escalated pick and a round-robin pick both leave their context on
  // m_pick_ctx, which the updates below use.
  wire any_credit;
  wire escalate;

  jrt_sched_pick #(
      .AGE_W(AGE_W)
  ) u_pick (
      .s_ready         (s_ready),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (s_head_age),
      .s_esc_age       (s_esc_age),
      .s_credit        (credit),
      .s_refill_open   (refill_open),
      .s_refill_debt   (refill_debt),
      .s_pointer       (pointer_after),
      .s_first_sel     (first_sel),
      .s_first_ctx     (first_ctx_reg),
      .s_first_age     (first_age_reg),
      .s_second_sel    (second_sel),
      .s_second_ctx    (second_ctx_reg),
      .s_second_age    (second_age_reg),
      .s_last_sel      (last_sel),
      .s_last_ctx      (last_ctx_reg),
      .m_pick_valid    (m_pick_valid),
      .m_pick_ctx      (m_pick_ctx),
      .m_pick_escalated(escalate),
      .m_any_credit    (any_credit),
      .m_oldest_valid  (m_oldest_valid),
      .m_oldest_age    (m_oldest_age)
  );

  assign m_pick_escalated = escalate;

  // Oldest heads for the next cycle
  wire             tree_first_valid;
  wire [CTX_W-1:0] tree_first_ctx;
  wire             tree_second_valid;
  wire [CTX_W-1:0] tree_second_ctx;
  wire [AGE_W-1:0] tree_first_next_age;
  wire [AGE_W-1:0] tree_second_next_age;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_sched_oldest #(
      .AGE_W(AGE_W)
  ) u_oldest (
      .s_valid       (want),
      .s_age         (s_head_age),
      .m_first_valid (tree_first_valid),
      .m_first_ctx   (tree_first_ctx),
      .m_first_age   (),
      .m_second_valid(tree_second_valid),
      .m_second_ctx  (tree_second_ctx),
      .m_second_age  (),
      .m_first_next_age (tree_first_next_age),
      .m_second_next_age(tree_second_next_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Charges per context
  reg [CHARGE_W-1:0] charge_count[0:NUM_CTX-1];

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      charge_count[i] = {CHARGE_W{1'b0}};
      for (j = 0; j < NUM_CHARGE; j = j + 1) begin
        if (s_charge_valid[j] && s_charge_ctx[j*CTX_W+:CTX_W] == i[CTX_W-1:0]) begin
          charge_count[i] = charge_count[i] + 1'b1;
        end
      end
    end
  end

  wire take = m_pick_valid & m_pick_ready;

  // Deficit update
  // A context keeps its deficit while it has no ready ray, and every context
  // is refilled at the end of a round, so one that sits out rounds banks their
  // weight up to a credit of 15. A light context often has its few rays in a
  // pipeline, or none in the block while admission hands freed slots to
  // others, and the bank lets it make up those issues once its rays are back.
  reg [SUM_W-1:0] charged_deficit;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      deficit_next[i] = deficit_reg[i];
      if (take) begin
        if (escalate) begin
          if (m_pick_ctx == i[CTX_W-1:0] && !debt_full[i]) begin
            deficit_next[i] = deficit_reg[i] - 1'b1;
          end
        end else if (any_credit) begin
          if (m_pick_ctx == i[CTX_W-1:0]) begin
            deficit_next[i] = deficit_reg[i] - 1'b1;
          end
        end else if (m_pick_ctx == i[CTX_W-1:0] && weight[i] != {DEFICIT_W{1'b0}}) begin
          deficit_next[i] = refilled[i] - 1'b1;
        end else begin
          deficit_next[i] = refilled[i];
        end
      end

      // Charges saturate at the debt limit
      charged_deficit = {{(SUM_W - DEFICIT_W) {deficit_next[i][DEFICIT_W-1]}}, deficit_next[i]} -
          {{(SUM_W - CHARGE_W) {1'b0}}, charge_count[i]};
      if (charge_count[i] != {CHARGE_W{1'b0}} && !debt_full[i]) begin
        if (charged_deficit[SUM_W-1] &&
            charged_deficit[SUM_W-2:DEFICIT_W-1] != {(SUM_W - DEFICIT_W) {1'b1}}) begin
          deficit_next[i] = DEFICIT_FLOOR;
        end else begin
          deficit_next[i] = charged_deficit[DEFICIT_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        deficit_reg[i] <= {DEFICIT_W{1'b0}};
      end
      pointer_reg      <= {CTX_W{1'b0}};
      seen_reg         <= {NUM_CTX{1'b0}};
      weight_sum_reg   <= {SUM_OF_WEIGHTS_W{1'b0}};
      last_valid_reg   <= 1'b0;
      last_ctx_reg     <= {CTX_W{1'b0}};
      first_valid_reg  <= 1'b0;
      first_ctx_reg    <= {CTX_W{1'b0}};
      first_age_reg    <= {AGE_W{1'b0}};
      second_valid_reg <= 1'b0;
      second_ctx_reg   <= {CTX_W{1'b0}};
      second_age_reg   <= {AGE_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        deficit_reg[i] <= deficit_next[i];
      end
      if (take && !escalate) begin
        pointer_reg <= m_pick_ctx;
      end
      if (take && !escalate && !any_credit) begin
        seen_reg       <= want;
        weight_sum_reg <= seen_sum;
      end else begin
        seen_reg <= seen_reg | want;
      end
      last_valid_reg   <= take;
      last_ctx_reg     <= m_pick_ctx;

      // Ages are stored as they will be next cycle
      first_valid_reg  <= tree_first_valid;
      first_ctx_reg    <= tree_first_ctx;
      first_age_reg    <= tree_first_next_age;
      second_valid_reg <= tree_second_valid;
      second_ctx_reg   <= tree_second_ctx;
      second_age_reg   <= tree_second_next_age;
    end
  end

endmodule
