`include "jrt_defs.vh"

// Quantized bound times step for the slab test, in two pipeline stages. The
// bound is an 8-bit integer, doubled when s_double is set, so the product
// tree has 8 rows against the 24 of jrt_fp_mul. The result is bit for bit
// that of jrt_fp_mul fed the bound as an FP32 value, with the same rounding,
// subnormal results, overflow and special cases.
module jrt_box_mul (
    input                  clk,
    input  [          7:0] s_bound,
    input                  s_double,
    input  [         31:0] s_step,
    input  [`JRT_RM_W-1:0] s_rm,
    output [         31:0] m_y
);

  localparam EXP_W = `JRT_FP_EXP_W;
  localparam MAN_W = `JRT_FP_MAN_W;
  localparam SIG_W = MAN_W + 1;
  localparam BOUND_W = 8;
  localparam PROD_W = SIG_W + BOUND_W;
  localparam LOW_W = PROD_W - SIG_W - 2;
  localparam HIGH_W = PROD_W - LOW_W;
  localparam ROWS = BOUND_W;
  localparam CSAS = ROWS - 2;
  localparam E_W = EXP_W + 2;
  localparam TINY_MAX = HIGH_W - 1;
  localparam TINY_W = HIGH_W + TINY_MAX;

  // The bound as FP32 has the biased exponent 134 + s_double less its leading
  // zeros. Taking off the bias and the one of exp_minus_one leaves 6.
  localparam [E_W-1:0] BOUND_EXP_OFFSET = 6;

  // Unpack
  wire step_sign = s_step[31];
  wire [EXP_W-1:0] step_exp = s_step[30:23];
  wire step_exp_zero = (step_exp == {EXP_W{1'b0}});
  wire step_exp_max = &step_exp;
  wire step_frac_zero = (s_step[MAN_W-1:0] == {MAN_W{1'b0}});
  wire [EXP_W-1:0] step_exp_eff = {step_exp[EXP_W-1:1], step_exp[0] | step_exp_zero};
  wire [SIG_W-1:0] step_sig = {~step_exp_zero, s_step[MAN_W-1:0]};

  // Special operands
  wire step_nan = step_exp_max & ~step_frac_zero;
  wire step_inf = step_exp_max & step_frac_zero;
  wire step_zero = step_exp_zero & step_frac_zero;
  wire bound_zero = (s_bound == {BOUND_W{1'b0}});
  wire nan_next = step_nan | (bound_zero & step_inf);
  wire inf_next = step_inf;
  wire zero_next = bound_zero | step_zero;

  // Normalize both operands
  wire [4:0] step_lead_zeros;
  wire [2:0] bound_lead_zeros;

  jrt_fp_lzc #(
      .LOG_WIDTH(5)
  ) u_step_lzc (
      .s_bits ({step_sig, 8'hff}),
      .m_count(step_lead_zeros)
  );

  jrt_fp_lzc #(
      .LOG_WIDTH(3)
  ) u_bound_lzc (
      .s_bits (s_bound),
      .m_count(bound_lead_zeros)
  );

  wire [SIG_W-1:0] step_norm = step_sig << step_lead_zeros;
  wire [BOUND_W-1:0] bound_norm = s_bound << bound_lead_zeros;

  // Product exponent
  wire [E_W-1:0] exp_minus_one = {2'b00, step_exp_eff} -
      {{(E_W - 5) {1'b0}}, step_lead_zeros} - {{(E_W - 3) {1'b0}}, bound_lead_zeros} +
      {{(E_W - 1) {1'b0}}, s_double} + BOUND_EXP_OFFSET;
  wire tiny_next = exp_minus_one[E_W-1];
  wire [E_W-1:0] tiny_amount = {E_W{1'b0}} - exp_minus_one - 1'b1;
  wire [4:0] tiny_shift_next = (tiny_amount > TINY_MAX) ? TINY_MAX[4:0] : tiny_amount[4:0];

  // Partial products
  wire [PROD_W-1:0] row[0:ROWS+2*CSAS-1];

  genvar index;
  generate
    for (index = 0; index < ROWS; index = index + 1) begin : g_row
      assign row[index] = bound_norm[index] ?
          ({{BOUND_W{1'b0}}, step_norm} << index) : {PROD_W{1'b0}};
    end

    for (index = 0; index < CSAS; index = index + 1) begin : g_csa
      wire [PROD_W-1:0] x = row[3*index];
      wire [PROD_W-1:0] y = row[3*index+1];
      wire [PROD_W-1:0] z = row[3*index+2];

      assign row[ROWS+2*index] = x ^ y ^ z;
      assign row[ROWS+2*index+1] = {
        (x[PROD_W-2:0] & y[PROD_W-2:0]) | (x[PROD_W-2:0] & z[PROD_W-2:0]) |
            (y[PROD_W-2:0] & z[PROD_W-2:0]),
        1'b0
      };
    end
  endgenerate

  wire [PROD_W-1:0] sum_row = row[ROWS+2*CSAS-2];
  wire [PROD_W-1:0] carry_row = row[ROWS+2*CSAS-1];

  // Low half of the final add
  wire [LOW_W:0] low_sum = {1'b0, sum_row[LOW_W-1:0]} + {1'b0, carry_row[LOW_W-1:0]};

  reg [HIGH_W-1:0] high_sum_reg;
  reg [HIGH_W-1:0] high_carry_reg;
  reg low_carry_reg;
  reg low_sticky_reg;
  reg [E_W-1:0] exp_reg;
  reg tiny_reg;
  reg [4:0] tiny_shift_reg;
  reg sign_reg;
  reg nan_reg;
  reg inf_reg;
  reg zero_reg;
  reg [`JRT_RM_W-1:0] rm_reg;

  always @(posedge clk) begin
    high_sum_reg <= sum_row[PROD_W-1:LOW_W];
    high_carry_reg <= carry_row[PROD_W-1:LOW_W];
    low_carry_reg <= low_sum[LOW_W];
    low_sticky_reg <= |low_sum[LOW_W-1:0];
    exp_reg <= exp_minus_one;
    tiny_reg <= tiny_next;
    tiny_shift_reg <= tiny_shift_next;
    sign_reg <= step_sign;
    nan_reg <= nan_next;
    inf_reg <= inf_next;
    zero_reg <= zero_next;
    rm_reg <= s_rm;
  end

  // High half of the final add
  wire [HIGH_W-1:0] high = high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_carry_reg};
  wire top = high[HIGH_W-1];

  // Normal result
  wire [SIG_W-1:0] normal_sig = top ? high[HIGH_W-1:2] : high[HIGH_W-2:1];
  wire normal_round = top ? high[1] : high[0];
  wire normal_sticky = (top & high[0]) | low_sticky_reg;

  // Subnormal result
  wire [TINY_W-1:0] tiny_shifted = {high, {TINY_MAX{1'b0}}} >> tiny_shift_reg;
  wire [SIG_W-1:0] tiny_sig = tiny_shifted[TINY_W-1:TINY_W-SIG_W];
  wire tiny_round = tiny_shifted[TINY_MAX+1];
  wire tiny_sticky = (|tiny_shifted[TINY_MAX:0]) | low_sticky_reg;

  // Round
  wire [SIG_W-1:0] sig = tiny_reg ? tiny_sig : normal_sig;
  wire round_bit = tiny_reg ? tiny_round : normal_round;
  wire sticky_bit = tiny_reg ? tiny_sticky : normal_sticky;
  wire round_down = (rm_reg == `JRT_RM_RDN);
  wire round_up = (rm_reg == `JRT_RM_RUP);
  wire inexact = round_bit | sticky_bit;
  wire increment = round_down ? (sign_reg & inexact) :
      round_up ? (~sign_reg & inexact) : (round_bit & (sticky_bit | sig[0]));
  wire [E_W-1:0] exp_base = tiny_reg ? {E_W{1'b0}} : exp_reg + {{(E_W - 1) {1'b0}}, top};
  wire [E_W+MAN_W-1:0] rounded = {exp_base, {MAN_W{1'b0}}} + {{(E_W - 1) {1'b0}}, sig} +
      {{(E_W + MAN_W - 1) {1'b0}}, increment};
  wire overflow = ~tiny_reg & (rounded[E_W+MAN_W-1:MAN_W] >= {2'b00, {EXP_W{1'b1}}});

  // Pack
  wire overflow_to_inf = round_down ? sign_reg : round_up ? ~sign_reg : 1'b1;
  reg [31:0] y_next;
  reg [31:0] y_reg;

  always @(*) begin
    if (nan_reg) begin
      y_next = `JRT_FP_QNAN;
    end else if (inf_reg || (overflow && overflow_to_inf)) begin
      y_next = {sign_reg, {EXP_W{1'b1}}, {MAN_W{1'b0}}};
    end else if (zero_reg) begin
      y_next = {sign_reg, 31'd0};
    end else if (overflow) begin
      y_next = {sign_reg, {(EXP_W - 1) {1'b1}}, 1'b0, {MAN_W{1'b1}}};
    end else begin
      y_next = {sign_reg, rounded[30:0]};
    end
  end

  always @(posedge clk) begin
    y_reg <= y_next;
  end

  assign m_y = y_reg;

endmodule
