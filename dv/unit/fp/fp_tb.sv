// Testbench top for the FP32 primitives. Both adders see the same operands, one with
// s_sub as driven and one with it inverted, so every vector checks a sum and a difference.
// The box pipe's bound multiplier takes its bound and doubling from the low nine bits of a.
`include "jrt_defs.vh"

module fp_tb (
    input                  clk,
    input  [         31:0] a,
    input  [         31:0] b,
    input                  sub,
    input  [`JRT_RM_W-1:0] rm,
    output [         31:0] y_first,
    output [         31:0] y_second,
    output [         31:0] y_product,
    output [         31:0] y_bound_product,
    output                 lt,
    output                 eq,
    output                 le,
    output                 unordered,
    output [         31:0] min_value,
    output [         31:0] max_value
);

  jrt_fp_add u_add_first (
      .clk  (clk),
      .s_a  (a),
      .s_b  (b),
      .s_sub(sub),
      .s_rm (rm),
      .m_y  (y_first)
  );

  jrt_fp_add u_add_second (
      .clk  (clk),
      .s_a  (a),
      .s_b  (b),
      .s_sub(~sub),
      .s_rm (rm),
      .m_y  (y_second)
  );

  jrt_fp_mul u_mul (
      .clk (clk),
      .s_a (a),
      .s_b (b),
      .s_rm(rm),
      .m_y (y_product)
  );

  jrt_box_mul u_bound_mul (
      .clk     (clk),
      .s_bound (a[7:0]),
      .s_double(a[8]),
      .s_step  (b),
      .s_rm    (rm),
      .m_y     (y_bound_product)
  );

  jrt_fp_cmp u_cmp (
      .s_a        (a),
      .s_b        (b),
      .m_lt       (lt),
      .m_eq       (eq),
      .m_le       (le),
      .m_unordered(unordered)
  );

  jrt_fp_minmax u_minmax (
      .s_a  (a),
      .s_b  (b),
      .m_min(min_value),
      .m_max(max_value)
  );

endmodule
