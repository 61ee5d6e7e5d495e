// Two copies of jrt_sched_started, the design's (gold) and the mutant's (gate),
// on the same inputs from a reset onwards, for the proof of mutant M125
module jrt_sched_miter (
    input         clk,
    input         rst_n,
    input  [15:0] s_ready,
    input  [15:0] s_eligible,
    input  [63:0] s_weight,
    input [175:0] s_head_age,
    input   [9:0] s_esc_age,
    input         s_charge_valid,
    input   [3:0] s_charge_ctx,
    input         m_pick_ready
);

  wire        gold_valid, gate_valid;
  wire  [3:0] gold_ctx, gate_ctx;
  wire        gold_escalated, gate_escalated;
  wire        gold_oldest_valid, gate_oldest_valid;
  wire [10:0] gold_oldest_age, gate_oldest_age;

  gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (s_ready),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (s_head_age),
      .s_esc_age       (s_esc_age),
      .s_charge_valid  (s_charge_valid),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (gold_valid),
      .m_pick_ready    (m_pick_ready),
      .m_pick_ctx      (gold_ctx),
      .m_pick_escalated(gold_escalated),
      .m_oldest_valid  (gold_oldest_valid),
      .m_oldest_age    (gold_oldest_age)
  );

  gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (s_ready),
      .s_eligible      (s_eligible),
      .s_weight        (s_weight),
      .s_head_age      (s_head_age),
      .s_esc_age       (s_esc_age),
      .s_charge_valid  (s_charge_valid),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (gate_valid),
      .m_pick_ready    (m_pick_ready),
      .m_pick_ctx      (gate_ctx),
      .m_pick_escalated(gate_escalated),
      .m_oldest_valid  (gate_oldest_valid),
      .m_oldest_age    (gate_oldest_age)
  );

  // Reset in the first cycle, then every output the same
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) begin
      assert (gold_valid == gate_valid);
      assert (gold_ctx == gate_ctx);
      assert (gold_escalated == gate_escalated);
      assert (gold_oldest_valid == gate_oldest_valid);
      assert (gold_oldest_age == gate_oldest_age);
    end
  end

endmodule
