// Clock gate wrapper: latch-based model, replaced by the PDK's ICG cell in implementation
module jrt_clock_gate (
    input  clk,
    input  en,
    input  test_en,
    output gclk
);

  reg en_latch;

  // Transparent while clk is low, so the enable cannot glitch the high phase.
  // The latch is intended, and elab allows it in this module only.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;

endmodule
