`include "jrt_defs.vh"

// IEEE 754 binary32 add and subtract in two pipeline stages.
// Stage one orders the operands by magnitude, aligns the smaller significand with a
// sticky bit and forms the 28-bit sum. Stage two normalizes with a leading-zero count
// that stops at the subnormal boundary, rounds by s_rm and packs the result.
module jrt_fp_add (
    input                  clk,
    input  [         31:0] s_a,
    input  [         31:0] s_b,
    input                  s_sub,
    input  [`JRT_RM_W-1:0] s_rm,
    output [         31:0] m_y
);

  localparam EXP_W = `JRT_FP_EXP_W;
  localparam MAN_W = `JRT_FP_MAN_W;
  localparam SIG_W = MAN_W + 1;
  localparam SUM_W = SIG_W + 4;
  localparam ALIGN_W = SIG_W + SUM_W - 2;
  localparam ALIGN_MAX = SUM_W - 2;

  // Unpack
  wire a_sign = s_a[31];
  wire b_sign = s_b[31] ^ s_sub;
  wire [EXP_W-1:0] a_exp = s_a[30:23];
  wire [EXP_W-1:0] b_exp = s_b[30:23];
  wire a_exp_zero = (a_exp == {EXP_W{1'b0}});
  wire b_exp_zero = (b_exp == {EXP_W{1'b0}});
  wire a_exp_max = &a_exp;
  wire b_exp_max = &b_exp;
  wire a_frac_zero = (s_a[MAN_W-1:0] == {MAN_W{1'b0}});
  wire b_frac_zero = (s_b[MAN_W-1:0] == {MAN_W{1'b0}});
  wire [EXP_W-1:0] a_exp_eff = {a_exp[EXP_W-1:1], a_exp[0] | a_exp_zero};
  wire [EXP_W-1:0] b_exp_eff = {b_exp[EXP_W-1:1], b_exp[0] | b_exp_zero};
  wire [SIG_W-1:0] a_sig = {~a_exp_zero, s_a[MAN_W-1:0]};
  wire [SIG_W-1:0] b_sig = {~b_exp_zero, s_b[MAN_W-1:0]};

  // Special operands
  wire a_nan = a_exp_max & ~a_frac_zero;
  wire b_nan = b_exp_max & ~b_frac_zero;
  wire a_inf = a_exp_max & a_frac_zero;
  wire b_inf = b_exp_max & b_frac_zero;
  wire effective_sub = a_sign ^ b_sign;
  wire nan_next = a_nan | b_nan | (a_inf & b_inf & effective_sub);
  wire inf_next = a_inf | b_inf;

  // Order by magnitude
  wire swap = (s_b[30:0] > s_a[30:0]);
  wire [EXP_W-1:0] diff_ab = a_exp_eff - b_exp_eff;
  wire [EXP_W-1:0] diff_ba = b_exp_eff - a_exp_eff;
  wire [EXP_W-1:0] exp_diff = swap ? diff_ba : diff_ab;
  wire big_sign = swap ? b_sign : a_sign;
  wire [EXP_W-1:0] big_exp = swap ? b_exp_eff : a_exp_eff;
  wire [SIG_W-1:0] big_sig = swap ? b_sig : a_sig;
  wire [SIG_W-1:0] small_sig = swap ? a_sig : b_sig;

  // Align smaller operand
  wire [4:0] align_shift = (exp_diff > ALIGN_MAX) ? ALIGN_MAX[4:0] : exp_diff[4:0];
  wire [ALIGN_W-1:0] aligned = {small_sig, {(SUM_W - 2) {1'b0}}} >> align_shift;
  wire align_sticky = |aligned[SIG_W-1:0];

  // Add or subtract
  wire [SUM_W-1:0] big_ext = {1'b0, big_sig, 3'b000};
  wire [SUM_W-1:0] small_ext = {1'b0, aligned[ALIGN_W-1:SIG_W], align_sticky};
  wire [SUM_W-1:0] sum_next = big_ext + (small_ext ^ {SUM_W{effective_sub}}) +
      {{(SUM_W - 1) {1'b0}}, effective_sub};

  reg [SUM_W-1:0] sum_reg;
  reg [EXP_W-1:0] exp_reg;
  reg sign_reg;
  reg effective_sub_reg;
  reg nan_reg;
  reg inf_reg;
  reg [`JRT_RM_W-1:0] rm_reg;

  always @(posedge clk) begin
    sum_reg <= sum_next;
    exp_reg <= big_exp;
    sign_reg <= big_sign;
    effective_sub_reg <= effective_sub;
    nan_reg <= nan_next;
    inf_reg <= inf_next;
    rm_reg <= s_rm;
  end

  // Normalize
  wire [SUM_W-1:0] limit = (exp_reg < SUM_W) ? ({1'b1, {(SUM_W - 1) {1'b0}}} >> exp_reg[4:0]) :
      {SUM_W{1'b0}};
  wire [4:0] lead_zeros;

  jrt_fp_lzc #(
      .LOG_WIDTH(5)
  ) u_lzc (
      .s_bits ({sum_reg | limit, 4'b1000}),
      .m_count(lead_zeros)
  );

  wire [SUM_W-1:0] normalized = sum_reg << lead_zeros;
  wire [SIG_W-1:0] sig = normalized[SUM_W-1:4];
  wire round_bit = normalized[3];
  wire sticky_bit = |normalized[2:0];
  wire sum_zero = (sum_reg == {SUM_W{1'b0}});

  // Round
  wire round_down = (rm_reg == `JRT_RM_RDN);
  wire round_up = (rm_reg == `JRT_RM_RUP);
  wire inexact = round_bit | sticky_bit;
  wire increment = round_down ? (sign_reg & inexact) :
      round_up ? (~sign_reg & inexact) : (round_bit & (sticky_bit | sig[0]));
  wire [EXP_W:0] exp_base = {1'b0, exp_reg} - {{(EXP_W - 4) {1'b0}}, lead_zeros};
  wire [EXP_W+MAN_W:0] rounded = {exp_base, {MAN_W{1'b0}}} + {{EXP_W{1'b0}}, sig} +
      {{(EXP_W + MAN_W) {1'b0}}, increment};
  wire overflow = (rounded[EXP_W+MAN_W:MAN_W] >= {1'b0, {EXP_W{1'b1}}});

  // Pack
  wire overflow_to_inf = round_down ? sign_reg : round_up ? ~sign_reg : 1'b1;
  wire zero_sign = effective_sub_reg ? round_down : sign_reg;
  reg [31:0] y_next;
  reg [31:0] y_reg;

  always @(*) begin
    if (nan_reg) begin
      y_next = `JRT_FP_QNAN;
    end else if (inf_reg || (overflow && overflow_to_inf)) begin
      y_next = {sign_reg, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else if (overflow) begin
      y_next = {sign_reg, {(EXP_W - 1) {1'b1}}, 1'b0, {MAN_W{1'b1}}};
    end else if (sum_zero) begin
      y_next = {zero_sign, 31'd0};
    end else begin
      y_next = {sign_reg, rounded[30:0]};
    end
  end

  always @(posedge clk) begin
    y_reg <= y_next;
  end

  assign m_y = y_reg;

endmodule
