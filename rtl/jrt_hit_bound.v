`include "jrt_defs.vh"

// FP32 upper bound of T / det for the culling refresh, without the divider. We look up a
// reciprocal of det's top eight fraction bits, rounded up, and multiply it by T's significand
// rounded up to 12 bits. The 13 by 13 bit product has at most 24 significant bits, so only a
// subnormal result needs rounding. Four register stages, s_pass rides along unchanged.
module jrt_hit_bound #(
    parameter PASS_W = 1
) (
    input clk,
    input rst_n,

    input              s_valid,
    input [      31:0] s_t,
    input [      31:0] s_det,
    input [PASS_W-1:0] s_pass,

    output              m_valid,
    output [      31:0] m_bound,
    output [PASS_W-1:0] m_pass
);

  localparam SIG_W = `JRT_FP_MAN_W + 1;
  localparam EXP_W = 10;
  localparam DIFF_W = EXP_W + 1;
  localparam TERM_W = 13;
  localparam PROD_W = 2 * TERM_W;

  localparam [1:0] CLASS_FINITE = 2'd0;
  localparam [1:0] CLASS_INF = 2'd1;
  localparam [1:0] CLASS_ZERO = 2'd2;

  // Valid chain
  reg [3:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[3];

  // Unpack and classify, cycle 0
  wire [SIG_W-1:0] t_sig;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the table index is taken from det's significand
  wire [SIG_W-1:0] det_sig;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXP_W-1:0] t_exp;
  wire [EXP_W-1:0] det_exp;

  jrt_hit_unpack u_t (
      .s_value(s_t[30:0]),
      .m_sig  (t_sig),
      .m_exp  (t_exp)
  );

  jrt_hit_unpack u_det (
      .s_value(s_det[30:0]),
      .m_sig  (det_sig),
      .m_exp  (det_exp)
  );

  wire t_top = (s_t[30:23] == 8'hff);
  wire det_top = (s_det[30:23] == 8'hff);
  wire t_nan = t_top & (s_t[22:0] != 23'd0);
  wire det_nan = det_top & (s_det[22:0] != 23'd0);
  wire t_zero = (s_t[30:0] == 31'd0);
  wire det_zero = (s_det[30:0] == 31'd0);
  wire opposite = s_t[31] ^ s_det[31];
  wire to_inf = t_nan | det_nan | det_zero | t_top;
  wire to_zero = det_top | t_zero | opposite;
  wire [1:0] class0 = to_inf ? CLASS_INF : to_zero ? CLASS_ZERO : CLASS_FINITE;

  reg [SIG_W-1:0] t_sig1_reg;
  reg [7:0] index1_reg;
  reg [DIFF_W-1:0] diff1_reg;
  reg [1:0] class1_reg;
  reg [PASS_W-1:0] pass1_reg;

  always @(posedge clk) begin
    t_sig1_reg <= t_sig;
    index1_reg <= det_sig[SIG_W-2-:8];
    diff1_reg  <= {t_exp[EXP_W-1], t_exp} - {det_exp[EXP_W-1], det_exp};
    class1_reg <= class0;
    pass1_reg  <= s_pass;
  end

  // Table lookup and rounding of T, cycle 1
  wire [TERM_W-1:0] recip;

  jrt_hit_recip u_recip (
      .s_index(index1_reg),
      .m_value(recip)
  );

  wire t_rest = (t_sig1_reg[11:0] != 12'd0);

  reg [TERM_W-1:0] t_term2_reg;
  reg [TERM_W-1:0] recip2_reg;
  reg [DIFF_W-1:0] base2_reg;
  reg [1:0] class2_reg;
  reg [PASS_W-1:0] pass2_reg;

  // The biased exponent of a product whose leading one is at bit 22 is diff + 126
  always @(posedge clk) begin
    t_term2_reg <= {1'b0, t_sig1_reg[SIG_W-1:12]} + {{(TERM_W - 1) {1'b0}}, t_rest};
    recip2_reg  <= recip;
    base2_reg   <= diff1_reg + 11'd126;
    class2_reg  <= class1_reg;
    pass2_reg   <= pass1_reg;
  end

  // Product, cycle 2
  /* verilator lint_off UNUSEDSIGNAL */
  // The product never exceeds 2^24, so its top bit stays zero
  reg [PROD_W-1:0] prod3_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DIFF_W-1:0] base3_reg;
  reg [1:0] class3_reg;
  reg [PASS_W-1:0] pass3_reg;

  always @(posedge clk) begin
    prod3_reg  <= t_term2_reg * recip2_reg;
    base3_reg  <= base2_reg;
    class3_reg <= class2_reg;
    pass3_reg  <= pass2_reg;
  end

  // Pack, cycle 3. The product lies in (2^22, 2^24], so its leading one is at bit 22, 23 or 24.
  wire lead24 = prod3_reg[24];
  wire lead23 = prod3_reg[23];
  wire [SIG_W-1:0] sig = lead24 ? {1'b1, {(SIG_W - 1) {1'b0}}} :
      lead23 ? prod3_reg[23:0] : {prod3_reg[22:0], 1'b0};
  wire [DIFF_W-1:0] biased = base3_reg + {{(DIFF_W - 2) {1'b0}}, lead24, lead23 & ~lead24};
  wire negative = biased[DIFF_W-1];
  wire overflow = ~negative & (biased >= 11'd255);
  wire subnormal = negative | (biased == {DIFF_W{1'b0}});

  // A subnormal result shifts right by 1 - biased and rounds up on any lost bit. Shifts past 31
  // are clamped, which still leaves the leading one among the lost bits.
  wire [DIFF_W-1:0] shift_full = 11'd1 - biased;
  wire [4:0] shift = (shift_full > 11'd31) ? 5'd31 : shift_full[4:0];
  wire [2*SIG_W-1:0] shifted = {sig, {SIG_W{1'b0}}} >> shift;
  wire lost = (shifted[SIG_W-1:0] != {SIG_W{1'b0}});
  wire [SIG_W-1:0] tiny = shifted[2*SIG_W-1:SIG_W] + {{(SIG_W - 1) {1'b0}}, lost};

  wire [31:0] finite = overflow ? `JRT_FP_PINF :
      subnormal ? {8'd0, tiny} : {1'b0, biased[7:0], sig[SIG_W-2:0]};

  reg [31:0] bound4_reg;
  reg [PASS_W-1:0] pass4_reg;

  always @(posedge clk) begin
    bound4_reg <= (class3_reg == CLASS_INF) ? `JRT_FP_PINF :
        (class3_reg == CLASS_ZERO) ? 32'd0 : finite;
    pass4_reg <= pass3_reg;
  end

  assign m_bound = bound4_reg;
  assign m_pass  = pass4_reg;

endmodule
