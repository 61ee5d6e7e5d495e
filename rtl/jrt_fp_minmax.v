`include "jrt_defs.vh"

// NaN-safe binary32 minimum and maximum. A NaN operand is ignored, two NaNs give the
// canonical quiet NaN, and -0 orders below +0.
module jrt_fp_minmax (
    input  [31:0] s_a,
    input  [31:0] s_b,
    output [31:0] m_min,
    output [31:0] m_max
);

  localparam MAN_W = `JRT_FP_MAN_W;

  // Classify
  wire a_nan = (&s_a[30:23]) & (s_a[MAN_W-1:0] != {MAN_W{1'b0}});
  wire b_nan = (&s_b[30:23]) & (s_b[MAN_W-1:0] != {MAN_W{1'b0}});

  // Total order with -0 below +0
  wire magnitude_lt = (s_a[30:0] < s_b[30:0]);
  wire magnitude_gt = (s_a[30:0] > s_b[30:0]);
  wire a_below = (s_a[31] == s_b[31]) ? (s_a[31] ? magnitude_gt : magnitude_lt) : s_a[31];

  reg [31:0] min_value;
  reg [31:0] max_value;

  always @(*) begin
    if (a_nan && b_nan) begin
      min_value = `JRT_FP_QNAN;
      max_value = `JRT_FP_QNAN;
    end else if (a_nan) begin
      min_value = s_b;
      max_value = s_b;
    end else if (b_nan) begin
      min_value = s_a;
      max_value = s_a;
    end else if (a_below) begin
      min_value = s_a;
      max_value = s_b;
    end else begin
      min_value = s_b;
      max_value = s_a;
    end
  end

  assign m_min = min_value;
  assign m_max = max_value;

endmodule
