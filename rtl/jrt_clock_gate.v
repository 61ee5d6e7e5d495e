// Clock gate wrapper. The flow's ASAP7 platform forbids its ICG cells, so the
// netlist keeps this level-low latch and AND gate, timed by the clock gating check.
module jrt_clock_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  reg en_latch;

  // Transparent while clk is low, so the enable cannot glitch the high phase.
  // This is the one intended latch of the design, and elab allows it here only.
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latch <= en | test_en;
    end
  end

  assign gclk = clk & en_latch;

endmodule
