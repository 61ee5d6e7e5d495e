`include "jrt_defs.vh"

// Divider operand unpack, normalization and selection constants
//
// Both operands are classified, and subnormal significands are normalized
// through the leading-one normalizer, so the recurrence always starts from
// significands in [1, 2). The quotient exponent is formed here, and the digit
// selection thresholds for the divisor's interval are looked up once per divide.
module jrt_div_unpack (
    input  [31:0] s_a,
    input  [31:0] s_b,
    output        m_special_nan,
    output        m_special_inf,
    output        m_special_zero,
    output        m_sign,
    output [ 9:0] m_exponent,
    output [23:0] m_dividend,
    output [23:0] m_divisor,
    output [ 8:0] m_high_plus_limit,
    output [ 8:0] m_high_minus_limit,
    output [ 7:0] m_low_plus_limit,
    output [ 7:0] m_low_minus_limit
);

  localparam EXP_W = `JRT_FP_EXP_W;
  localparam MAN_W = `JRT_FP_MAN_W;
  localparam SIG_W = MAN_W + 1;
  localparam RESULT_EXP_W = 10;
  localparam [RESULT_EXP_W-1:0] BIAS = `JRT_FP_BIAS;

  // Field split
  wire a_sign = s_a[31];
  wire b_sign = s_b[31];
  wire [EXP_W-1:0] a_exp = s_a[30:23];
  wire [EXP_W-1:0] b_exp = s_b[30:23];
  wire [MAN_W-1:0] a_man = s_a[22:0];
  wire [MAN_W-1:0] b_man = s_b[22:0];

  // Operand classes
  wire a_exp_zero = (a_exp == {EXP_W{1'b0}});
  wire b_exp_zero = (b_exp == {EXP_W{1'b0}});
  wire a_exp_ones = (a_exp == {EXP_W{1'b1}});
  wire b_exp_ones = (b_exp == {EXP_W{1'b1}});
  wire a_man_zero = (a_man == {MAN_W{1'b0}});
  wire b_man_zero = (b_man == {MAN_W{1'b0}});

  wire a_zero = a_exp_zero & a_man_zero;
  wire b_zero = b_exp_zero & b_man_zero;
  wire a_inf = a_exp_ones & a_man_zero;
  wire b_inf = b_exp_ones & b_man_zero;
  wire a_nan = a_exp_ones & ~a_man_zero;
  wire b_nan = b_exp_ones & ~b_man_zero;

  assign m_special_nan  = a_nan | b_nan | (a_zero & b_zero) | (a_inf & b_inf);
  assign m_special_inf  = ~m_special_nan & (a_inf | b_zero);
  assign m_special_zero = ~m_special_nan & (a_zero | b_inf);
  assign m_sign         = a_sign ^ b_sign;

  // Significand normalization
  wire [SIG_W-1:0] a_sig = {~a_exp_zero, a_man};
  wire [SIG_W-1:0] b_sig = {~b_exp_zero, b_man};
  wire [4:0] a_shift;
  wire [4:0] b_shift;

  // A zero significand only reaches a special result, so its flag is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire a_sig_zero;
  wire b_sig_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_lzc #(
      .WIDTH  (SIG_W),
      .COUNT_W(5)
  ) u_lzc_dividend (
      .s_value(a_sig),
      .m_count(a_shift),
      .m_zero (a_sig_zero)
  );

  jrt_lzc #(
      .WIDTH  (SIG_W),
      .COUNT_W(5)
  ) u_lzc_divisor (
      .s_value(b_sig),
      .m_count(b_shift),
      .m_zero (b_sig_zero)
  );

  assign m_dividend = a_sig << a_shift;
  assign m_divisor  = b_sig << b_shift;

  // Quotient exponent, biased, before the quotient's own normalization
  wire [RESULT_EXP_W-1:0] a_exp_wide = {2'b00, a_exp[7:1], a_exp[0] | a_exp_zero};
  wire [RESULT_EXP_W-1:0] b_exp_wide = {2'b00, b_exp[7:1], b_exp[0] | b_exp_zero};
  wire [RESULT_EXP_W-1:0] a_exp_norm = a_exp_wide - {5'd0, a_shift};
  wire [RESULT_EXP_W-1:0] b_exp_norm = b_exp_wide - {5'd0, b_shift};

  assign m_exponent = a_exp_norm - b_exp_norm + BIAS;

  // Selection thresholds per divisor interval, in eighths of the divisor unit.
  // The interval is the three fraction bits below the divisor's leading one.
  reg [8:0] high_plus_limit;
  reg [8:0] high_minus_limit;
  reg [7:0] low_plus_limit;
  reg [7:0] low_minus_limit;

  always @(*) begin
    case (m_divisor[22:20])
      3'd0: begin
        high_plus_limit  = 9'd50;
        high_minus_limit = -9'sd51;
        low_plus_limit   = 8'd12;
        low_minus_limit  = -8'sd13;
      end
      3'd1: begin
        high_plus_limit  = 9'd56;
        high_minus_limit = -9'sd57;
        low_plus_limit   = 8'd13;
        low_minus_limit  = -8'sd15;
      end
      3'd2: begin
        high_plus_limit  = 9'd62;
        high_minus_limit = -9'sd63;
        low_plus_limit   = 8'd15;
        low_minus_limit  = -8'sd16;
      end
      3'd3: begin
        high_plus_limit  = 9'd68;
        high_minus_limit = -9'sd69;
        low_plus_limit   = 8'd16;
        low_minus_limit  = -8'sd18;
      end
      3'd4: begin
        high_plus_limit  = 9'd74;
        high_minus_limit = -9'sd75;
        low_plus_limit   = 8'd18;
        low_minus_limit  = -8'sd19;
      end
      3'd5: begin
        high_plus_limit  = 9'd80;
        high_minus_limit = -9'sd81;
        low_plus_limit   = 8'd19;
        low_minus_limit  = -8'sd21;
      end
      3'd6: begin
        high_plus_limit  = 9'd86;
        high_minus_limit = -9'sd87;
        low_plus_limit   = 8'd21;
        low_minus_limit  = -8'sd22;
      end
      default: begin
        high_plus_limit  = 9'd92;
        high_minus_limit = -9'sd93;
        low_plus_limit   = 8'd22;
        low_minus_limit  = -8'sd24;
      end
    endcase
  end

  assign m_high_plus_limit  = high_plus_limit;
  assign m_high_minus_limit = high_minus_limit;
  assign m_low_plus_limit   = low_plus_limit;
  assign m_low_minus_limit  = low_minus_limit;

endmodule
