// Result checks for jrt_fp_add
`include "jrt_defs.vh"

module jrt_fp_add_chk (
    input                 clk,
    input [         31:0] s_a,
    input [         31:0] s_b,
    input                 s_sub,
    input [`JRT_RM_W-1:0] s_rm,
    input [         31:0] m_y
);

  wire a_nan = (&s_a[30:23]) && (s_a[22:0] != 23'd0);
  wire b_nan = (&s_b[30:23]) && (s_b[22:0] != 23'd0);
  wire a_finite = ~&s_a[30:23];
  wire b_finite = ~&s_b[30:23];
  wire y_nan = (&m_y[30:23]) && (m_y[22:0] != 23'd0);

  // Every property looks two cycles ahead, so the unreset pipeline is never sampled
  nan_is_canonical :
  assert property (@(posedge clk) 1'b1 |-> ##2 (!y_nan || m_y == `JRT_FP_QNAN));

  nan_operand_gives_nan :
  assert property (@(posedge clk) (a_nan || b_nan) |-> ##2 m_y == `JRT_FP_QNAN);

  // x - x is +0, or -0 when rounding down
  self_difference_is_zero :
  assert property (@(posedge clk) (a_finite && s_a == s_b && s_sub) |-> ##2 m_y == {$past(
      s_rm, 2
  ) == `JRT_RM_RDN, 31'd0});

  infinity_passes :
  assert property (@(posedge clk) (s_a == `JRT_FP_PINF && b_finite) |-> ##2 m_y == `JRT_FP_PINF);

endmodule

bind jrt_fp_add jrt_fp_add_chk u_fp_add_chk (
    .clk  (clk),
    .s_a  (s_a),
    .s_b  (s_b),
    .s_sub(s_sub),
    .s_rm (s_rm),
    .m_y  (m_y)
);
