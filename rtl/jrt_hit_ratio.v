`include "jrt_defs.vh"

// Exact compare of a_num / a_den against b_num / b_den without dividing. We cross-multiply
// the normalized 24-bit significands and compare the products with their exponent sums,
// so the order is exact. Three register stages, and m_lt and m_eq come out of the last
// one through compare logic. The denominators must be finite and nonzero.
module jrt_hit_ratio (
    input         clk,
    input  [31:0] s_a_num,
    input  [31:0] s_a_den,
    input  [31:0] s_b_num,
    input  [31:0] s_b_den,
    output        m_lt,
    output        m_eq
);

  localparam SIG_W = `JRT_FP_MAN_W + 1;
  localparam EXP_W = 10;
  localparam SUM_W = EXP_W + 1;
  localparam HALF_W = SIG_W / 2;
  localparam PART_W = SIG_W + HALF_W;
  localparam PROD_W = 2 * SIG_W;

  // Unpack and normalize, cycle 0
  wire [SIG_W-1:0] a_num_sig;
  wire [SIG_W-1:0] a_den_sig;
  wire [SIG_W-1:0] b_num_sig;
  wire [SIG_W-1:0] b_den_sig;
  wire [EXP_W-1:0] a_num_exp;
  wire [EXP_W-1:0] a_den_exp;
  wire [EXP_W-1:0] b_num_exp;
  wire [EXP_W-1:0] b_den_exp;

  jrt_hit_unpack u_a_num (
      .s_value(s_a_num[30:0]),
      .m_sig  (a_num_sig),
      .m_exp  (a_num_exp)
  );

  jrt_hit_unpack u_a_den (
      .s_value(s_a_den[30:0]),
      .m_sig  (a_den_sig),
      .m_exp  (a_den_exp)
  );

  jrt_hit_unpack u_b_num (
      .s_value(s_b_num[30:0]),
      .m_sig  (b_num_sig),
      .m_exp  (b_num_exp)
  );

  jrt_hit_unpack u_b_den (
      .s_value(s_b_den[30:0]),
      .m_sig  (b_den_sig),
      .m_exp  (b_den_exp)
  );

  // Sign and class of each ratio
  wire a_zero = (s_a_num[30:0] == 31'd0);
  wire b_zero = (s_b_num[30:0] == 31'd0);
  wire a_inf = (s_a_num[30:0] == 31'h7f800000);
  wire b_inf = (s_b_num[30:0] == 31'h7f800000);
  wire a_negative = ~a_zero & (s_a_num[31] ^ s_a_den[31]);
  wire b_negative = ~b_zero & (s_b_num[31] ^ s_b_den[31]);

  reg [SIG_W-1:0] a_num_sig_reg;
  reg [SIG_W-1:0] a_den_sig_reg;
  reg [SIG_W-1:0] b_num_sig_reg;
  reg [SIG_W-1:0] b_den_sig_reg;
  reg [SUM_W-1:0] a_sum_reg;
  reg [SUM_W-1:0] b_sum_reg;
  reg [5:0] class1_reg;

  always @(posedge clk) begin
    a_num_sig_reg <= a_num_sig;
    a_den_sig_reg <= a_den_sig;
    b_num_sig_reg <= b_num_sig;
    b_den_sig_reg <= b_den_sig;
    a_sum_reg <= {a_num_exp[EXP_W-1], a_num_exp} + {b_den_exp[EXP_W-1], b_den_exp};
    b_sum_reg <= {b_num_exp[EXP_W-1], b_num_exp} + {a_den_exp[EXP_W-1], a_den_exp};
    class1_reg <= {a_zero, a_inf, a_negative, b_zero, b_inf, b_negative};
  end

  // Partial products, cycle 1
  reg [PART_W-1:0] a_low_reg;
  reg [PART_W-1:0] a_high_reg;
  reg [PART_W-1:0] b_low_reg;
  reg [PART_W-1:0] b_high_reg;
  reg [SUM_W:0] diff_reg;
  reg [5:0] class2_reg;

  always @(posedge clk) begin
    a_low_reg  <= a_num_sig_reg * b_den_sig_reg[HALF_W-1:0];
    a_high_reg <= a_num_sig_reg * b_den_sig_reg[SIG_W-1:HALF_W];
    b_low_reg  <= b_num_sig_reg * a_den_sig_reg[HALF_W-1:0];
    b_high_reg <= b_num_sig_reg * a_den_sig_reg[SIG_W-1:HALF_W];
    diff_reg   <= {a_sum_reg[SUM_W-1], a_sum_reg} - {b_sum_reg[SUM_W-1], b_sum_reg};
    class2_reg <= class1_reg;
  end

  // Products, cycle 2
  reg [PROD_W-1:0] a_prod_reg;
  reg [PROD_W-1:0] b_prod_reg;
  reg [SUM_W:0] diff3_reg;
  reg [5:0] class3_reg;

  always @(posedge clk) begin
    a_prod_reg <= {{HALF_W{1'b0}}, a_low_reg} + {a_high_reg, {HALF_W{1'b0}}};
    b_prod_reg <= {{HALF_W{1'b0}}, b_low_reg} + {b_high_reg, {HALF_W{1'b0}}};
    diff3_reg  <= diff_reg;
    class3_reg <= class2_reg;
  end

  // Magnitude order, cycle 3. Normalized products lie in [2^46, 2^48), so an exponent
  // gap of two or more decides alone.
  wire diff_negative = diff3_reg[SUM_W];
  wire diff_zero = (diff3_reg == {(SUM_W + 1) {1'b0}});
  wire diff_plus_one = (diff3_reg == {{SUM_W{1'b0}}, 1'b1});
  wire diff_minus_one = (diff3_reg == {(SUM_W + 1) {1'b1}});
  wire [PROD_W:0] a_aligned = diff_plus_one ? {a_prod_reg, 1'b0} : {1'b0, a_prod_reg};
  wire [PROD_W:0] b_aligned = diff_minus_one ? {b_prod_reg, 1'b0} : {1'b0, b_prod_reg};
  wire near = diff_zero | diff_plus_one | diff_minus_one;
  wire finite_lt = near ? (a_aligned < b_aligned) : diff_negative;
  wire finite_eq = near & (a_aligned == b_aligned);

  wire a_zero3 = class3_reg[5];
  wire a_inf3 = class3_reg[4];
  wire a_negative3 = class3_reg[3];
  wire b_zero3 = class3_reg[2];
  wire b_inf3 = class3_reg[1];
  wire b_negative3 = class3_reg[0];

  // Zero below finite below infinite
  wire [1:0] a_rank = a_zero3 ? 2'd0 : a_inf3 ? 2'd2 : 2'd1;
  wire [1:0] b_rank = b_zero3 ? 2'd0 : b_inf3 ? 2'd2 : 2'd1;
  wire both_finite = (a_rank == 2'd1) & (b_rank == 2'd1);
  wire magnitude_lt = both_finite ? finite_lt : (a_rank < b_rank);
  wire magnitude_eq = both_finite ? finite_eq : (a_rank == b_rank);
  wire magnitude_gt = ~magnitude_lt & ~magnitude_eq;

  assign m_lt = (a_negative3 != b_negative3) ? a_negative3 :
      a_negative3 ? magnitude_gt : magnitude_lt;
  assign m_eq = (a_negative3 == b_negative3) & magnitude_eq;

endmodule
