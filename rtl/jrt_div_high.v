// High part of a radix-8 division step
//
// The weight-4 part of the digit, in {-2..2}, is selected from a short
// carry-propagate estimate of 8w against thresholds of the divisor's interval,
// and 4 q_high d is subtracted in carry-save form ("Low-power radix-4 and
// radix-8 division", section III). In the radix-4 step the part stays in
// {-1..1}.
module jrt_div_high (
    input  [26:0] s_sum,
    input  [26:0] s_carry,
    input  [23:0] s_divisor,
    input  [ 8:0] s_plus_limit,
    input  [ 8:0] s_minus_limit,
    input         s_last,
    output [28:0] m_sum,
    output [28:0] m_carry,
    output        m_plus2,
    output        m_plus1,
    output        m_minus1,
    output        m_minus2
);

  localparam MID_W = 29;

  // Fixed thresholds, in eighths of the divisor unit
  localparam signed [8:0] PLUS_ONE = 9'sd16;
  localparam signed [8:0] ZERO = -9'sd20;

  wire [MID_W-1:0] sum_x8 = {s_sum[MID_W-4:0], 3'b000};
  wire [MID_W-1:0] carry_x8 = {s_carry[MID_W-4:0], 3'b000};
  wire signed [8:0] estimate = s_sum[26:18] + s_carry[26:18];

  wire ge_plus2 = estimate >= $signed(s_plus_limit);
  wire ge_plus1 = estimate >= PLUS_ONE;
  wire ge_zero = estimate >= ZERO;
  wire ge_minus1 = estimate >= $signed(s_minus_limit);

  assign m_plus2  = ge_plus2 & ~s_last;
  assign m_plus1  = ge_plus1 & (~ge_plus2 | s_last);
  assign m_minus1 = ~ge_zero & (ge_minus1 | s_last);
  assign m_minus2 = ~ge_minus1 & ~s_last;

  wire positive = m_plus2 | m_plus1;

  wire [MID_W-1:0] magnitude = ({MID_W{m_plus2 | m_minus2}} & {1'b0, s_divisor, 4'd0}) |
                               ({MID_W{m_plus1 | m_minus1}} & {2'b00, s_divisor, 3'd0});
  wire [MID_W-1:0] operand = positive ? ~magnitude : magnitude;

  wire [MID_W-2:0] majority = (sum_x8[MID_W-2:0] & carry_x8[MID_W-2:0]) |
                              (sum_x8[MID_W-2:0] & operand[MID_W-2:0]) |
                              (carry_x8[MID_W-2:0] & operand[MID_W-2:0]);

  assign m_sum   = sum_x8 ^ carry_x8 ^ operand;
  assign m_carry = {majority, positive};

endmodule
