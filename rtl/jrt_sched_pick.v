// Same-cycle part of the scheduler pick. Every term that only depends on the
// scheduler's registers comes in already worked out (credit, refill debt,
// pointer, candidate selects and ages), so what is left here is the AND with
// the context inputs, the age compares of the current heads and short picks.
`include "jrt_defs.vh"

// Kept as a module of its own so that ABC maps it alone. In the whole
// scheduler ABC sees every input at time zero, takes the oldest-head tree as
// the critical path and gives the port-to-port paths here up for area.
(* keep_hierarchy *)
module jrt_sched_pick #(
    parameter AGE_W = 11
) (
    // Context state
    input [              `JRT_NUM_CTX-1:0] s_ready,
    input [              `JRT_NUM_CTX-1:0] s_eligible,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [        `JRT_NUM_CTX*AGE_W-1:0] s_head_age,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    // Round-robin state
    input [              `JRT_NUM_CTX-1:0] s_credit,
    input [              `JRT_NUM_CTX-1:0] s_refill_open,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_refill_debt,
    input [                `JRT_CTX_W-1:0] s_pointer,

    // Escalation candidates, each select one-hot or zero
    input [`JRT_NUM_CTX-1:0] s_first_sel,
    input [  `JRT_CTX_W-1:0] s_first_ctx,
    input [       AGE_W-1:0] s_first_age,
    input [`JRT_NUM_CTX-1:0] s_second_sel,
    input [  `JRT_CTX_W-1:0] s_second_ctx,
    input [       AGE_W-1:0] s_second_age,
    input [`JRT_NUM_CTX-1:0] s_last_sel,
    input [  `JRT_CTX_W-1:0] s_last_ctx,

    // Pick
    output                  m_pick_valid,
    output [`JRT_CTX_W-1:0] m_pick_ctx,
    output                  m_pick_escalated,
    output                  m_any_credit,
    output                  m_oldest_valid,
    output [     AGE_W-1:0] m_oldest_age
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam WEIGHT_W = `JRT_WEIGHT_W;

  integer i;

  wire [NUM_CTX-1:0] want = s_ready & s_eligible;

  // Refill
  // A context without credit ends the round with credit when its weight
  // exceeds its debt, which the register side gives as four bits.
  reg [NUM_CTX-1:0] refill_ok;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      refill_ok[i] = s_refill_open[i] &
          (s_weight[i*WEIGHT_W+:WEIGHT_W] > s_refill_debt[i*WEIGHT_W+:WEIGHT_W]);
    end
  end

  // Round-robin choices
  // Each tier is picked on its own, and the first tier with a request wins.
  wire [NUM_CTX-1:0] credit_request = want & s_credit;
  wire [NUM_CTX-1:0] refill_request = want & refill_ok;
  wire               credit_any;
  wire [  CTX_W-1:0] credit_ctx;
  wire               refill_any;
  wire [  CTX_W-1:0] refill_ctx;
  wire               want_any;
  wire [  CTX_W-1:0] want_ctx;

  jrt_sched_rotate u_credit_pick (
      .s_request(credit_request),
      .s_pointer(s_pointer),
      .m_valid  (credit_any),
      .m_index  (credit_ctx)
  );

  jrt_sched_rotate u_refill_pick (
      .s_request(refill_request),
      .s_pointer(s_pointer),
      .m_valid  (refill_any),
      .m_index  (refill_ctx)
  );

  jrt_sched_rotate u_want_pick (
      .s_request(want),
      .s_pointer(s_pointer),
      .m_valid  (want_any),
      .m_index  (want_ctx)
  );

  wire [CTX_W-1:0] rr_ctx = credit_any ? credit_ctx : refill_any ? refill_ctx : want_ctx;

  // Current heads of the candidates
  // The selects are registers, so each head is out of its select after an
  // AND-OR, and the compares follow on the selected heads.
  wire [AGE_W-1:0] esc_age = {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age};
  reg  [AGE_W-1:0] first_head;
  reg  [AGE_W-1:0] second_head;
  reg  [AGE_W-1:0] fresh_age;

  always @(*) begin
    first_head  = {AGE_W{1'b0}};
    second_head = {AGE_W{1'b0}};
    fresh_age   = {AGE_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      first_head  = first_head | (s_head_age[i*AGE_W+:AGE_W] & {AGE_W{s_first_sel[i]}});
      second_head = second_head | (s_head_age[i*AGE_W+:AGE_W] & {AGE_W{s_second_sel[i]}});
      fresh_age   = fresh_age | (s_head_age[i*AGE_W+:AGE_W] & {AGE_W{s_last_sel[i]}});
    end
  end

  // Escalation
  // The fresh head wins over the first valid candidate only when it is older.
  // When it wins and escalation fires it is old itself, and when it loses and
  // escalation fires the candidate is old, so the pick splits on these two.
  wire first_ok = (|(s_first_sel & want)) & (first_head == s_first_age);
  wire second_ok = (|(s_second_sel & want)) & (second_head == s_second_age);
  wire fresh_ok = |(s_last_sel & want);
  wire fresh_is_old = fresh_ok & (fresh_age >= esc_age);
  wire base_old = first_ok ? (s_first_age >= esc_age) : second_ok & (s_second_age >= esc_age);
  wire fresh_wins = fresh_ok & (first_ok ? (fresh_age > s_first_age) :
      ~second_ok | (fresh_age > s_second_age));
  wire [CTX_W-1:0] base_ctx = first_ok ? s_first_ctx : s_second_ctx;
  wire [AGE_W-1:0] base_age = first_ok ? s_first_age : s_second_age;
  wire pick_fresh = fresh_wins & fresh_is_old;
  wire pick_base = ~fresh_wins & base_old;

  // Outputs
  // A pick is there whenever a context is wanted, because an escalated head
  // is always wanted.
  assign m_pick_valid     = want_any;
  assign m_pick_ctx       = pick_fresh ? s_last_ctx : pick_base ? base_ctx : rr_ctx;
  assign m_pick_escalated = base_old | fresh_is_old;
  assign m_any_credit     = credit_any;
  assign m_oldest_valid   = first_ok | second_ok | fresh_ok;
  assign m_oldest_age     = fresh_wins ? fresh_age : base_age;

endmodule
