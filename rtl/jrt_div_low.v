// Low part of a radix-8 division step and on-the-fly conversion
//
// The weight-1 part, in {-2..2}, is selected from the residual that the high
// part left and capped so that the whole digit stays in [-7, 7] (radix 8) or
// [-3, 3] (radix 4). The quotient is kept as Q and Q - ulp. In the radix-4 step
// the residual is 4w - 2 q_high d, half of what the high part produced, so the
// estimate is halved and twice the low multiple is subtracted, which leaves 2w
// with the sign and zero of w.
module jrt_div_low (
    input  [28:0] s_sum,
    input  [28:0] s_carry,
    input         s_high_plus2,
    input         s_high_plus1,
    input         s_high_minus1,
    input         s_high_minus2,
    input  [23:0] s_divisor,
    input  [ 7:0] s_plus_limit,
    input  [ 7:0] s_minus_limit,
    input         s_last,
    input  [23:0] s_quotient,
    input  [23:0] s_quotient_minus,
    output [26:0] m_sum,
    output [26:0] m_carry,
    output [25:0] m_quotient,
    output [25:0] m_quotient_minus
);

  localparam RES_W = 27;
  localparam QUO_W = 26;

  // Fixed thresholds, in eighths of the divisor unit
  localparam signed [7:0] PLUS_ONE = 8'sd4;
  localparam signed [7:0] ZERO = -8'sd4;

  wire [RES_W-1:0] divisor_x1 = {2'd0, s_divisor, 1'b0};
  wire [RES_W-1:0] divisor_x2 = {1'd0, s_divisor, 2'b00};
  wire [RES_W-1:0] divisor_x4 = {s_divisor, 3'b000};

  wire signed [7:0] estimate_full = s_sum[28:21] + s_carry[28:21];
  wire signed [7:0] estimate = s_last ? (estimate_full >>> 1) : estimate_full;

  wire ge_plus2 = estimate >= $signed(s_plus_limit);
  wire ge_plus1 = estimate >= PLUS_ONE;
  wire ge_zero = estimate >= ZERO;
  wire ge_minus1 = estimate >= $signed(s_minus_limit);

  wire select_plus2 = ge_plus2;
  wire select_plus1 = ge_plus1 & ~ge_plus2;
  wire select_minus1 = ge_minus1 & ~ge_zero;
  wire select_minus2 = ~ge_minus1;

  // Digit caps. The residual bound already makes the capped part a valid choice.
  wire cap_plus_radix8 = s_high_plus2;
  wire cap_minus_radix8 = s_high_minus2;
  wire cap_plus_radix4 = s_last & s_high_plus1;
  wire cap_minus_radix4 = s_last & s_high_minus1;

  wire plus2 = select_plus2 & ~cap_plus_radix8 & ~cap_plus_radix4;
  wire plus1 = (select_plus1 & ~cap_plus_radix8) | (select_plus2 & cap_plus_radix4) |
               (~select_plus2 & cap_minus_radix8);
  wire minus1 = (select_minus1 & ~cap_minus_radix8) | (select_minus2 & cap_minus_radix4) |
                (~select_minus2 & cap_plus_radix8);
  wire minus2 = select_minus2 & ~cap_minus_radix8 & ~cap_minus_radix4;
  wire positive = plus2 | plus1;

  wire [RES_W-1:0] multiple_one = s_last ? divisor_x2 : divisor_x1;
  wire [RES_W-1:0] multiple_two = s_last ? divisor_x4 : divisor_x2;
  wire [RES_W-1:0] magnitude = ({RES_W{plus2 | minus2}} & multiple_two) |
                               ({RES_W{plus1 | minus1}} & multiple_one);
  wire [RES_W-1:0] operand = positive ? ~magnitude : magnitude;

  wire [RES_W-2:0] majority = (s_sum[RES_W-2:0] & s_carry[RES_W-2:0]) |
                              (s_sum[RES_W-2:0] & operand[RES_W-2:0]) |
                              (s_carry[RES_W-2:0] & operand[RES_W-2:0]);

  assign m_sum   = s_sum[RES_W-1:0] ^ s_carry[RES_W-1:0] ^ operand;
  assign m_carry = {majority, positive};

  // Digit value
  wire [3:0] high_value = s_high_plus2  ? 4'd2 :
                          s_high_plus1  ? 4'd1 :
                          s_high_minus1 ? 4'hf :
                          s_high_minus2 ? 4'he : 4'd0;
  wire [4:0] low_value = plus2 ? 5'd2 : plus1 ? 5'd1 : minus1 ? 5'h1f : minus2 ? 5'h1e : 5'd0;
  wire [4:0] digit = (s_last ? {high_value, 1'b0} : {high_value[2:0], 2'b00}) + low_value;
  wire [2:0] digit_minus_one = digit[2:0] - 3'd1;

  wire digit_negative = digit[4];
  wire digit_positive = ~digit[4] & (|digit);

  // On-the-fly conversion
  wire [QUO_W-3:0] quotient_base = digit_negative ? s_quotient_minus : s_quotient;
  wire [QUO_W-3:0] quotient_minus_base = digit_positive ? s_quotient : s_quotient_minus;

  assign m_quotient = s_last ? {quotient_base, digit[1:0]} : {quotient_base[QUO_W-4:0], digit[2:0]};
  assign m_quotient_minus = s_last ? {quotient_minus_base, digit_minus_one[1:0]} :
                                     {quotient_minus_base[QUO_W-4:0], digit_minus_one};

endmodule
