`include "jrt_defs.vh"

// FP32 divider engine, round to nearest even
//
// A divide is unpacked in the cycle it is accepted, runs eight radix-8 steps
// and one radix-4 step on a carry-save residual, one and a half steps per
// cycle over six cycles, and is rounded and packed in the cycle after the last
// step, so the result appears 8 cycles after the request. The engine takes its
// next divide in the cycle of the last step, which keeps the recurrence busy
// six cycles out of six. Zero, infinity and NaN operands skip the recurrence
// but keep the same latency.
module jrt_div_engine #(
    parameter TAG_W = `JRT_DIV_TAG_W
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [     31:0] s_a,
    input  [     31:0] s_b,
    input  [TAG_W-1:0] s_tag,
    output             m_valid,
    output [     31:0] m_q,
    output [TAG_W-1:0] m_tag,
    output             m_busy
);

  localparam STEPS = 6;
  localparam STEP_W = 3;
  localparam RES_W = 27;
  localparam MID_W = 29;
  localparam QUO_W = 26;
  localparam SIG_W = `JRT_FP_MAN_W + 1;
  localparam EXP_W = 10;

  // Step control
  reg  [STEP_W-1:0] step_reg;
  reg  [STEP_W-1:0] step_next;
  reg               round_valid_reg;
  reg               m_valid_reg;

  wire              running = (step_reg != {STEP_W{1'b0}});
  wire              first_step = (step_reg == 3'd1);
  wire              last_step = (step_reg == STEPS[STEP_W-1:0]);
  wire              start = s_valid & s_ready;

  assign s_ready = ~running | last_step;
  assign m_busy  = running;

  always @(*) begin
    if (start) begin
      step_next = 3'd1;
    end else if (running & ~last_step) begin
      step_next = step_reg + 3'd1;
    end else begin
      step_next = {STEP_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg        <= {STEP_W{1'b0}};
      round_valid_reg <= 1'b0;
      m_valid_reg     <= 1'b0;
    end else begin
      step_reg        <= step_next;
      round_valid_reg <= last_step;
      m_valid_reg     <= round_valid_reg;
    end
  end

  // Unpack stage
  wire             unpack_special_nan;
  wire             unpack_special_inf;
  wire             unpack_special_zero;
  wire             unpack_sign;
  wire [EXP_W-1:0] unpack_exponent;
  wire [SIG_W-1:0] unpack_dividend;
  wire [SIG_W-1:0] unpack_divisor;
  wire [      8:0] unpack_high_plus_limit;
  wire [      8:0] unpack_high_minus_limit;
  wire [      7:0] unpack_low_plus_limit;
  wire [      7:0] unpack_low_minus_limit;

  jrt_div_unpack u_unpack (
      .s_a               (s_a),
      .s_b               (s_b),
      .m_special_nan     (unpack_special_nan),
      .m_special_inf     (unpack_special_inf),
      .m_special_zero    (unpack_special_zero),
      .m_sign            (unpack_sign),
      .m_exponent        (unpack_exponent),
      .m_dividend        (unpack_dividend),
      .m_divisor         (unpack_divisor),
      .m_high_plus_limit (unpack_high_plus_limit),
      .m_high_minus_limit(unpack_high_minus_limit),
      .m_low_plus_limit  (unpack_low_plus_limit),
      .m_low_minus_limit (unpack_low_minus_limit)
  );

  // Unpacked operands, held for the whole recurrence
  wire             unpack_clk;
  reg              u_special_nan_reg;
  reg              u_special_inf_reg;
  reg              u_special_zero_reg;
  reg              u_sign_reg;
  reg  [EXP_W-1:0] u_exponent_reg;
  reg  [SIG_W-1:0] u_dividend_reg;
  reg  [SIG_W-1:0] u_divisor_reg;
  reg  [      8:0] u_high_plus_limit_reg;
  reg  [      8:0] u_high_minus_limit_reg;
  reg  [      7:0] u_low_plus_limit_reg;
  reg  [      7:0] u_low_minus_limit_reg;
  reg  [TAG_W-1:0] u_tag_reg;

  jrt_clock_gate u_unpack_gate (
      .clk    (clk),
      .en     (start),
      .test_en(1'b0),
      .gclk   (unpack_clk)
  );

  always @(posedge unpack_clk) begin
    u_special_nan_reg      <= unpack_special_nan;
    u_special_inf_reg      <= unpack_special_inf;
    u_special_zero_reg     <= unpack_special_zero;
    u_sign_reg             <= unpack_sign;
    u_exponent_reg         <= unpack_exponent;
    u_dividend_reg         <= unpack_dividend;
    u_divisor_reg          <= unpack_divisor;
    u_high_plus_limit_reg  <= unpack_high_plus_limit;
    u_high_minus_limit_reg <= unpack_high_minus_limit;
    u_low_plus_limit_reg   <= unpack_low_plus_limit;
    u_low_minus_limit_reg  <= unpack_low_minus_limit;
    u_tag_reg              <= s_tag;
  end

  wire u_special = u_special_nan_reg | u_special_inf_reg | u_special_zero_reg;

  // Recurrence. Each cycle runs three half steps, so two cycles make three
  // radix-8 steps: an odd cycle ends in the middle of a step and keeps the
  // high part of its digit for the even cycle, which finishes that step and
  // runs a whole one. The registers of each phase stop with their gated clock
  // outside their own cycles and whenever no finite divide is in the steps.
  wire phase_odd = step_reg[0];
  wire odd_clk;
  wire even_clk;

  jrt_clock_gate u_odd_gate (
      .clk    (clk),
      .en     (running & ~u_special & phase_odd),
      .test_en(1'b0),
      .gclk   (odd_clk)
  );

  jrt_clock_gate u_even_gate (
      .clk    (clk),
      .en     (running & ~u_special & ~phase_odd),
      .test_en(1'b0),
      .gclk   (even_clk)
  );

  // Whole residual and quotient, written by even cycles
  reg [RES_W-1:0] r_sum_reg;
  reg [RES_W-1:0] r_carry_reg;
  reg [QUO_W-1:0] r_quotient_reg;
  reg [QUO_W-1:0] r_quotient_minus_reg;

  // Half-step residual, pending high part and quotient, written by odd
  // cycles. The top two quotient bits of a mid-divide step shift out unused.
  reg [MID_W-1:0] h_sum_reg;
  reg [MID_W-1:0] h_carry_reg;
  reg h_plus2_reg;
  reg h_plus1_reg;
  reg h_minus1_reg;
  reg h_minus2_reg;
  reg [QUO_W-3:0] h_quotient_reg;
  reg [QUO_W-3:0] h_quotient_minus_reg;

  // Odd cycle: high, low, high
  wire [RES_W-1:0] odd_sum_in = first_step ? {3'b000, u_dividend_reg} : r_sum_reg;
  wire [RES_W-1:0] odd_carry_in = first_step ? {RES_W{1'b0}} : r_carry_reg;
  wire [QUO_W-3:0] odd_quotient_in = first_step ? {(QUO_W - 2) {1'b0}} : r_quotient_reg[QUO_W-3:0];
  wire [QUO_W-3:0] odd_quotient_minus_in = first_step ? {(QUO_W - 2) {1'b0}} :
                                                      r_quotient_minus_reg[QUO_W-3:0];

  wire [MID_W-1:0] odd_first_sum;
  wire [MID_W-1:0] odd_first_carry;
  wire odd_first_plus2;
  wire odd_first_plus1;
  wire odd_first_minus1;
  wire odd_first_minus2;

  jrt_div_high u_odd_first_high (
      .s_sum        (odd_sum_in),
      .s_carry      (odd_carry_in),
      .s_divisor    (u_divisor_reg),
      .s_plus_limit (u_high_plus_limit_reg),
      .s_minus_limit(u_high_minus_limit_reg),
      .s_last       (1'b0),
      .m_sum        (odd_first_sum),
      .m_carry      (odd_first_carry),
      .m_plus2      (odd_first_plus2),
      .m_plus1      (odd_first_plus1),
      .m_minus1     (odd_first_minus1),
      .m_minus2     (odd_first_minus2)
  );

  wire [RES_W-1:0] odd_step_sum;
  wire [RES_W-1:0] odd_step_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUO_W-1:0] odd_step_quotient;
  wire [QUO_W-1:0] odd_step_quotient_minus;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_div_low u_odd_low (
      .s_sum           (odd_first_sum),
      .s_carry         (odd_first_carry),
      .s_high_plus2    (odd_first_plus2),
      .s_high_plus1    (odd_first_plus1),
      .s_high_minus1   (odd_first_minus1),
      .s_high_minus2   (odd_first_minus2),
      .s_divisor       (u_divisor_reg),
      .s_plus_limit    (u_low_plus_limit_reg),
      .s_minus_limit   (u_low_minus_limit_reg),
      .s_last          (1'b0),
      .s_quotient      (odd_quotient_in),
      .s_quotient_minus(odd_quotient_minus_in),
      .m_sum           (odd_step_sum),
      .m_carry         (odd_step_carry),
      .m_quotient      (odd_step_quotient),
      .m_quotient_minus(odd_step_quotient_minus)
  );

  wire [MID_W-1:0] odd_second_sum;
  wire [MID_W-1:0] odd_second_carry;
  wire odd_second_plus2;
  wire odd_second_plus1;
  wire odd_second_minus1;
  wire odd_second_minus2;

  jrt_div_high u_odd_second_high (
      .s_sum        (odd_step_sum),
      .s_carry      (odd_step_carry),
      .s_divisor    (u_divisor_reg),
      .s_plus_limit (u_high_plus_limit_reg),
      .s_minus_limit(u_high_minus_limit_reg),
      .s_last       (1'b0),
      .m_sum        (odd_second_sum),
      .m_carry      (odd_second_carry),
      .m_plus2      (odd_second_plus2),
      .m_plus1      (odd_second_plus1),
      .m_minus1     (odd_second_minus1),
      .m_minus2     (odd_second_minus2)
  );

  always @(posedge odd_clk) begin
    h_sum_reg            <= odd_second_sum;
    h_carry_reg          <= odd_second_carry;
    h_plus2_reg          <= odd_second_plus2;
    h_plus1_reg          <= odd_second_plus1;
    h_minus1_reg         <= odd_second_minus1;
    h_minus2_reg         <= odd_second_minus2;
    h_quotient_reg       <= odd_step_quotient[QUO_W-3:0];
    h_quotient_minus_reg <= odd_step_quotient_minus[QUO_W-3:0];
  end

  // Even cycle: low, high, low. The last even cycle runs the radix-4 step.
  wire [RES_W-1:0] even_first_sum;
  wire [RES_W-1:0] even_first_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUO_W-1:0] even_first_quotient;
  wire [QUO_W-1:0] even_first_quotient_minus;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_div_low u_even_first_low (
      .s_sum           (h_sum_reg),
      .s_carry         (h_carry_reg),
      .s_high_plus2    (h_plus2_reg),
      .s_high_plus1    (h_plus1_reg),
      .s_high_minus1   (h_minus1_reg),
      .s_high_minus2   (h_minus2_reg),
      .s_divisor       (u_divisor_reg),
      .s_plus_limit    (u_low_plus_limit_reg),
      .s_minus_limit   (u_low_minus_limit_reg),
      .s_last          (1'b0),
      .s_quotient      (h_quotient_reg),
      .s_quotient_minus(h_quotient_minus_reg),
      .m_sum           (even_first_sum),
      .m_carry         (even_first_carry),
      .m_quotient      (even_first_quotient),
      .m_quotient_minus(even_first_quotient_minus)
  );

  wire [MID_W-1:0] even_mid_sum;
  wire [MID_W-1:0] even_mid_carry;
  wire even_plus2;
  wire even_plus1;
  wire even_minus1;
  wire even_minus2;

  jrt_div_high u_even_high (
      .s_sum        (even_first_sum),
      .s_carry      (even_first_carry),
      .s_divisor    (u_divisor_reg),
      .s_plus_limit (u_high_plus_limit_reg),
      .s_minus_limit(u_high_minus_limit_reg),
      .s_last       (last_step),
      .m_sum        (even_mid_sum),
      .m_carry      (even_mid_carry),
      .m_plus2      (even_plus2),
      .m_plus1      (even_plus1),
      .m_minus1     (even_minus1),
      .m_minus2     (even_minus2)
  );

  wire [RES_W-1:0] even_step_sum;
  wire [RES_W-1:0] even_step_carry;
  wire [QUO_W-1:0] even_step_quotient;
  wire [QUO_W-1:0] even_step_quotient_minus;

  jrt_div_low u_even_second_low (
      .s_sum           (even_mid_sum),
      .s_carry         (even_mid_carry),
      .s_high_plus2    (even_plus2),
      .s_high_plus1    (even_plus1),
      .s_high_minus1   (even_minus1),
      .s_high_minus2   (even_minus2),
      .s_divisor       (u_divisor_reg),
      .s_plus_limit    (u_low_plus_limit_reg),
      .s_minus_limit   (u_low_minus_limit_reg),
      .s_last          (last_step),
      .s_quotient      (even_first_quotient[QUO_W-3:0]),
      .s_quotient_minus(even_first_quotient_minus[QUO_W-3:0]),
      .m_sum           (even_step_sum),
      .m_carry         (even_step_carry),
      .m_quotient      (even_step_quotient),
      .m_quotient_minus(even_step_quotient_minus)
  );

  always @(posedge even_clk) begin
    r_sum_reg            <= even_step_sum;
    r_carry_reg          <= even_step_carry;
    r_quotient_reg       <= even_step_quotient;
    r_quotient_minus_reg <= even_step_quotient_minus;
  end

  // Result exponent cases, prepared during the first step because the unpack
  // registers are reloaded before rounding. "High" is a quotient with its
  // leading one in the top bit, "low" one with it a place lower.
  wire exponent_negative = u_exponent_reg[EXP_W-1];
  wire [EXP_W-2:0] exponent_value = u_exponent_reg[EXP_W-2:0];
  wire high_normal = ~exponent_negative & (exponent_value >= 9'd1);
  wire low_normal = ~exponent_negative & (exponent_value >= 9'd2);
  wire [EXP_W-1:0] subnormal_shift = 10'd3 - u_exponent_reg;
  wire [4:0] subnormal_shift_clamped = (subnormal_shift[EXP_W-1:5] != 5'd0) ? 5'd31 :
                                                                              subnormal_shift[4:0];
  wire [7:0] high_base = u_exponent_reg[7:0] - 8'd1;
  wire [7:0] low_base = u_exponent_reg[7:0] - 8'd2;

  wire info_clk;
  reg info_sign_reg;
  reg info_special_nan_reg;
  reg info_special_inf_reg;
  reg info_special_zero_reg;
  reg [4:0] info_shift_high_reg;
  reg [4:0] info_shift_low_reg;
  reg [7:0] info_base_high_reg;
  reg [7:0] info_base_low_reg;
  reg info_overflow_high_reg;
  reg info_overflow_low_reg;
  reg [TAG_W-1:0] info_tag_reg;

  jrt_clock_gate u_info_gate (
      .clk    (clk),
      .en     (first_step),
      .test_en(1'b0),
      .gclk   (info_clk)
  );

  always @(posedge info_clk) begin
    info_sign_reg          <= u_sign_reg;
    info_special_nan_reg   <= u_special_nan_reg;
    info_special_inf_reg   <= u_special_inf_reg;
    info_special_zero_reg  <= u_special_zero_reg;
    info_shift_high_reg    <= high_normal ? 5'd2 : subnormal_shift_clamped;
    info_shift_low_reg     <= low_normal ? 5'd1 : subnormal_shift_clamped;
    info_base_high_reg     <= high_normal ? high_base : 8'd0;
    info_base_low_reg      <= low_normal ? low_base : 8'd0;
    info_overflow_high_reg <= ~exponent_negative & (exponent_value >= 9'd255);
    info_overflow_low_reg  <= ~exponent_negative & (exponent_value >= 9'd256);
    info_tag_reg           <= u_tag_reg;
  end

  // Round and pack
  wire [31:0] round_result;

  jrt_div_round u_round (
      .s_sum           (r_sum_reg),
      .s_carry         (r_carry_reg),
      .s_quotient      (r_quotient_reg),
      .s_quotient_minus(r_quotient_minus_reg),
      .s_sign          (info_sign_reg),
      .s_special_nan   (info_special_nan_reg),
      .s_special_inf   (info_special_inf_reg),
      .s_special_zero  (info_special_zero_reg),
      .s_shift_high    (info_shift_high_reg),
      .s_shift_low     (info_shift_low_reg),
      .s_base_high     (info_base_high_reg),
      .s_base_low      (info_base_low_reg),
      .s_overflow_high (info_overflow_high_reg),
      .s_overflow_low  (info_overflow_low_reg),
      .m_result        (round_result)
  );

  reg [31:0] m_q_reg;
  reg [TAG_W-1:0] m_tag_reg;

  always @(posedge clk) begin
    if (round_valid_reg) begin
      m_q_reg   <= round_result;
      m_tag_reg <= info_tag_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_q     = m_q_reg;
  assign m_tag   = m_tag_reg;

endmodule
