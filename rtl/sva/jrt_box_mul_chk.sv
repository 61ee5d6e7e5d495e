// Result checks for jrt_box_mul
`include "jrt_defs.vh"

module jrt_box_mul_chk (
    input        clk,
    input [ 7:0] s_bound,
    input [31:0] s_step,
    input [31:0] m_y
);

  wire step_nan = (&s_step[30:23]) && (s_step[22:0] != 23'd0);
  wire step_inf = (s_step[30:0] == 31'h7f800000);
  wire step_finite = ~&s_step[30:23];
  wire bound_zero = (s_bound == 8'd0);
  wire y_nan = (&m_y[30:23]) && (m_y[22:0] != 23'd0);
  wire [31:0] signed_zero = {s_step[31], 31'd0};
  wire [31:0] signed_inf = {s_step[31], 31'h7f800000};

  // Every property looks two cycles ahead, so the unreset pipeline is never sampled
  nan_is_canonical :
  assert property (@(posedge clk) 1'b1 |-> ##2 (!y_nan || m_y == `JRT_FP_QNAN));

  nan_step_gives_nan :
  assert property (@(posedge clk) step_nan |-> ##2 m_y == `JRT_FP_QNAN);

  zero_times_inf_is_nan :
  assert property (@(posedge clk) (bound_zero && step_inf) |-> ##2 m_y == `JRT_FP_QNAN);

  zero_times_finite_is_zero :
  assert property (@(posedge clk) (bound_zero && step_finite) |-> ##2 m_y == $past(signed_zero, 2));

  bound_times_inf_is_inf :
  assert property (@(posedge clk) (!bound_zero && step_inf) |-> ##2 m_y == $past(signed_inf, 2));

endmodule

bind jrt_box_mul jrt_box_mul_chk u_box_mul_chk (
    .clk    (clk),
    .s_bound(s_bound),
    .s_step (s_step),
    .m_y    (m_y)
);
