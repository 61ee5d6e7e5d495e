`include "jrt_defs.vh"

// IEEE 754 binary32 quiet compare. Signed zeros are equal and a NaN operand makes
// the pair unordered, which clears lt, eq and le.
module jrt_fp_cmp (
    input  [31:0] s_a,
    input  [31:0] s_b,
    output        m_lt,
    output        m_eq,
    output        m_le,
    output        m_unordered
);

  localparam MAN_W = `JRT_FP_MAN_W;

  // Classify
  wire a_nan = (&s_a[30:23]) & (s_a[MAN_W-1:0] != {MAN_W{1'b0}});
  wire b_nan = (&s_b[30:23]) & (s_b[MAN_W-1:0] != {MAN_W{1'b0}});
  wire both_zero = (s_a[30:0] == 31'd0) & (s_b[30:0] == 31'd0);
  wire unordered = a_nan | b_nan;

  // Sign-magnitude order
  wire magnitude_lt = (s_a[30:0] < s_b[30:0]);
  wire magnitude_gt = (s_a[30:0] > s_b[30:0]);
  wire same_sign = (s_a[31] == s_b[31]);
  wire ordered_lt = same_sign ? (s_a[31] ? magnitude_gt : magnitude_lt) : (s_a[31] & ~both_zero);
  wire ordered_eq = (s_a == s_b) | both_zero;

  assign m_lt = ~unordered & ordered_lt;
  assign m_eq = ~unordered & ordered_eq;
  assign m_le = ~unordered & (ordered_lt | ordered_eq);
  assign m_unordered = unordered;

endmodule
