// Result checks for jrt_fp_mul
`include "jrt_defs.vh"

module jrt_fp_mul_chk (
    input                 clk,
    input [         31:0] s_a,
    input [         31:0] s_b,
    input [`JRT_RM_W-1:0] s_rm,
    input [         31:0] m_y
);

  wire a_nan = (&s_a[30:23]) && (s_a[22:0] != 23'd0);
  wire b_nan = (&s_b[30:23]) && (s_b[22:0] != 23'd0);
  wire a_zero = (s_a[30:0] == 31'd0);
  wire b_finite = ~&s_b[30:23];
  wire b_inf = (s_b[30:0] == 31'h7f800000);
  wire y_nan = (&m_y[30:23]) && (m_y[22:0] != 23'd0);
  wire [31:0] signed_zero = {s_a[31] ^ s_b[31], 31'd0};

  // Every property looks two cycles ahead, so the unreset pipeline is never sampled
  nan_is_canonical :
  assert property (@(posedge clk) 1'b1 |-> ##2 (!y_nan || m_y == `JRT_FP_QNAN));

  nan_operand_gives_nan :
  assert property (@(posedge clk) (a_nan || b_nan) |-> ##2 m_y == `JRT_FP_QNAN);

  zero_times_inf_is_nan :
  assert property (@(posedge clk) (a_zero && b_inf) |-> ##2 m_y == `JRT_FP_QNAN);

  zero_times_finite_is_zero :
  assert property (@(posedge clk) (a_zero && b_finite) |-> ##2 m_y == $past(signed_zero, 2));

  // The rounding mode is unused by these properties
  wire unused_rm = ^s_rm;

endmodule

bind jrt_fp_mul jrt_fp_mul_chk u_fp_mul_chk (
    .clk (clk),
    .s_a (s_a),
    .s_b (s_b),
    .s_rm(s_rm),
    .m_y (m_y)
);
