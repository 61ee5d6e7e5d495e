// One radix-8 division step on a carry-save residual
//
// The radix-8 digit is a high part of weight 4 and a low part of weight 1,
// each in {-2..2} and together in [-7, 7], so only shifted divisor multiples
// are formed ("Low-power radix-4 and radix-8 division", section III). Each part
// is selected from a short carry-propagate estimate of the residual against
// thresholds of the divisor's interval, and the quotient is kept as Q and
// Q - ulp by on-the-fly conversion. The last step of a divide is radix 4.
module jrt_div_step (
    input  [26:0] s_sum,
    input  [26:0] s_carry,
    input  [23:0] s_quotient,
    input  [23:0] s_quotient_minus,
    input  [23:0] s_divisor,
    input  [ 8:0] s_high_plus_limit,
    input  [ 8:0] s_high_minus_limit,
    input  [ 7:0] s_low_plus_limit,
    input  [ 7:0] s_low_minus_limit,
    input         s_last,
    output [26:0] m_sum,
    output [26:0] m_carry,
    output [25:0] m_quotient,
    output [25:0] m_quotient_minus
);

  localparam RES_W = 27;
  localparam MID_W = 29;
  localparam QUO_W = 26;

  // Fixed thresholds, in eighths of the divisor unit
  localparam signed [8:0] HIGH_PLUS_ONE = 9'sd16;
  localparam signed [8:0] HIGH_ZERO = -9'sd20;
  localparam signed [7:0] LOW_PLUS_ONE = 8'sd4;
  localparam signed [7:0] LOW_ZERO = -8'sd4;

  // Divisor multiples. The residual unit is 2^-24, so the divisor d sits one
  // bit up from its significand.
  wire [RES_W-1:0] divisor_x1 = {2'd0, s_divisor, 1'b0};
  wire [RES_W-1:0] divisor_x2 = {1'd0, s_divisor, 2'b00};
  wire [RES_W-1:0] divisor_x4 = {s_divisor, 3'b000};

  // High part selection on 8w
  wire [MID_W-1:0] sum_x8 = {s_sum[MID_W-4:0], 3'b000};
  wire [MID_W-1:0] carry_x8 = {s_carry[MID_W-4:0], 3'b000};
  wire signed [8:0] high_estimate = s_sum[26:18] + s_carry[26:18];

  wire high_ge_plus2 = high_estimate >= $signed(s_high_plus_limit);
  wire high_ge_plus1 = high_estimate >= HIGH_PLUS_ONE;
  wire high_ge_zero = high_estimate >= HIGH_ZERO;
  wire high_ge_minus1 = high_estimate >= $signed(s_high_minus_limit);

  // The radix-4 step keeps the high part in {-1..1}
  wire high_plus2 = high_ge_plus2 & ~s_last;
  wire high_plus1 = high_ge_plus1 & (~high_ge_plus2 | s_last);
  wire high_minus1 = ~high_ge_zero & (high_ge_minus1 | s_last);
  wire high_minus2 = ~high_ge_minus1 & ~s_last;
  wire high_positive = high_plus2 | high_plus1;

  wire [MID_W-1:0] high_magnitude = ({MID_W{high_plus2 | high_minus2}} & {1'b0, s_divisor, 4'd0}) |
                                    ({MID_W{high_plus1 | high_minus1}} & {2'b00, s_divisor, 3'd0});
  wire [MID_W-1:0] high_operand = high_positive ? ~high_magnitude : high_magnitude;

  wire [MID_W-1:0] mid_sum = sum_x8 ^ carry_x8 ^ high_operand;
  wire [MID_W-2:0] mid_majority = (sum_x8[MID_W-2:0] & carry_x8[MID_W-2:0]) |
                                  (sum_x8[MID_W-2:0] & high_operand[MID_W-2:0]) |
                                  (carry_x8[MID_W-2:0] & high_operand[MID_W-2:0]);
  wire [MID_W-1:0] mid_carry = {mid_majority, high_positive};

  // Low part selection. In the radix-4 step the residual is 4w - 2 q_high d,
  // which is half of what the high part produced, so the estimate is halved.
  wire signed [7:0] low_estimate_full = mid_sum[28:21] + mid_carry[28:21];
  wire signed [7:0] low_estimate = s_last ? (low_estimate_full >>> 1) : low_estimate_full;

  wire low_ge_plus2 = low_estimate >= $signed(s_low_plus_limit);
  wire low_ge_plus1 = low_estimate >= LOW_PLUS_ONE;
  wire low_ge_zero = low_estimate >= LOW_ZERO;
  wire low_ge_minus1 = low_estimate >= $signed(s_low_minus_limit);

  wire low_select_plus2 = low_ge_plus2;
  wire low_select_plus1 = low_ge_plus1 & ~low_ge_plus2;
  wire low_select_minus1 = low_ge_minus1 & ~low_ge_zero;
  wire low_select_minus2 = ~low_ge_minus1;

  // Keep the digit in [-7, 7] (radix 8) or [-3, 3] (radix 4). The residual
  // bound already guarantees that the capped low part is a valid choice.
  wire cap_plus_radix8 = high_plus2;
  wire cap_minus_radix8 = high_minus2;
  wire cap_plus_radix4 = s_last & high_plus1;
  wire cap_minus_radix4 = s_last & high_minus1;

  wire low_plus2 = low_select_plus2 & ~cap_plus_radix8 & ~cap_plus_radix4;
  wire low_plus1 = (low_select_plus1 & ~cap_plus_radix8) | (low_select_plus2 & cap_plus_radix4) |
                   (~low_select_plus2 & cap_minus_radix8);
  wire low_minus1 = (low_select_minus1 & ~cap_minus_radix8) |
                    (low_select_minus2 & cap_minus_radix4) |
                    (~low_select_minus2 & cap_plus_radix8);
  wire low_minus2 = low_select_minus2 & ~cap_minus_radix8 & ~cap_minus_radix4;
  wire low_positive = low_plus2 | low_plus1;

  // The radix-4 step subtracts twice the low multiple, so its final residual
  // is 2w and keeps the sign and zero test of w.
  wire [RES_W-1:0] low_multiple_one = s_last ? divisor_x2 : divisor_x1;
  wire [RES_W-1:0] low_multiple_two = s_last ? divisor_x4 : divisor_x2;
  wire [RES_W-1:0] low_magnitude = ({RES_W{low_plus2 | low_minus2}} & low_multiple_two) |
                                   ({RES_W{low_plus1 | low_minus1}} & low_multiple_one);
  wire [RES_W-1:0] low_operand = low_positive ? ~low_magnitude : low_magnitude;

  wire [RES_W-2:0] next_majority = (mid_sum[RES_W-2:0] & mid_carry[RES_W-2:0]) |
                                   (mid_sum[RES_W-2:0] & low_operand[RES_W-2:0]) |
                                   (mid_carry[RES_W-2:0] & low_operand[RES_W-2:0]);

  assign m_sum   = mid_sum[RES_W-1:0] ^ mid_carry[RES_W-1:0] ^ low_operand;
  assign m_carry = {next_majority, low_positive};

  // Digit value
  wire [3:0] high_value = high_plus2  ? 4'd2 :
                          high_plus1  ? 4'd1 :
                          high_minus1 ? 4'hf :
                          high_minus2 ? 4'he : 4'd0;
  wire [4:0] low_value = low_plus2  ? 5'd2 :
                         low_plus1  ? 5'd1 :
                         low_minus1 ? 5'h1f :
                         low_minus2 ? 5'h1e : 5'd0;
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
