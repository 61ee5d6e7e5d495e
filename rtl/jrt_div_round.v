`include "jrt_defs.vh"

// Divider rounding and packing
//
// The sign and zero test of the final carry-save residual picks Q or Q - ulp
// as the truncated quotient and gives the sticky bit. The quotient is then
// shifted right by an amount prepared ahead (two for a normal result with the
// leading one at the top, one with it a place lower, more for a subnormal
// result), rounded to nearest even and packed, so a rounding carry moves the
// exponent up on its own.
module jrt_div_round (
    input  [26:0] s_sum,
    input  [26:0] s_carry,
    input  [25:0] s_quotient,
    input  [25:0] s_quotient_minus,
    input         s_sign,
    input         s_special_nan,
    input         s_special_inf,
    input         s_special_zero,
    input  [ 4:0] s_shift_high,
    input  [ 4:0] s_shift_low,
    input  [ 7:0] s_base_high,
    input  [ 7:0] s_base_low,
    input         s_overflow_high,
    input         s_overflow_low,
    output [31:0] m_result
);

  localparam RES_W = 27;
  localparam QUO_W = 26;
  localparam SHIFT_W = QUO_W + 32;
  localparam SIG_W = `JRT_FP_MAN_W + 1;
  localparam MAG_W = 31;
  localparam [31:0] QNAN = `JRT_FP_QNAN;
  localparam [31:0] PINF = `JRT_FP_PINF;

  // Final residual sign and zero
  wire [RES_W-1:0] residual = s_sum + s_carry;
  wire residual_negative = residual[RES_W-1];
  wire residual_zero = ((s_sum ^ s_carry) == {s_sum[RES_W-2:0] | s_carry[RES_W-2:0], 1'b0});

  wire [QUO_W-1:0] quotient = residual_negative ? s_quotient_minus : s_quotient;
  wire quotient_high = quotient[QUO_W-1];

  wire [4:0] shift = quotient_high ? s_shift_high : s_shift_low;
  wire [7:0] base = quotient_high ? s_base_high : s_base_low;
  wire overflow = quotient_high ? s_overflow_high : s_overflow_low;

  // Alignment and rounding
  // The shift is at least one, and at least two when the top quotient bit is
  // set, so the two top bits of the aligned value are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] aligned = {quotient, 32'd0} >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SIG_W-1:0] significand = aligned[SHIFT_W-3:32];
  wire round_bit = aligned[31];
  wire sticky = (|aligned[30:0]) | ~residual_zero;
  wire round_up = round_bit & (sticky | significand[0]);

  wire [MAG_W-1:0] magnitude = {base, 23'd0} + {7'd0, significand} + {30'd0, round_up};

  // Special results
  wire [31:0] finite_result = overflow ? {s_sign, PINF[30:0]} : {s_sign, magnitude};

  assign m_result = s_special_nan  ? QNAN :
                    s_special_inf  ? {s_sign, PINF[30:0]} :
                    s_special_zero ? {s_sign, 31'd0} :
                    finite_result;

endmodule
