`include "jrt_defs.vh"

// FP32 magnitude as a significand normalized to a leading one, with its unbiased-offset exponent
module jrt_hit_unpack (
    input  [30:0] s_value,
    output [23:0] m_sig,
    output [ 9:0] m_exp
);

  wire [7:0] exponent = s_value[30:23];
  wire subnormal = (exponent == 8'd0);
  wire [23:0] sig = {~subnormal, s_value[22:0]};
  wire [4:0] lead_zeros;

  // A one below the significand caps the count at 24 for a zero
  jrt_fp_lzc #(
      .LOG_WIDTH(5)
  ) u_lzc (
      .s_bits ({sig, 8'h80}),
      .m_count(lead_zeros)
  );

  assign m_sig = sig << lead_zeros;
  assign m_exp = subnormal ? (10'd1 - {5'd0, lead_zeros}) : {2'd0, exponent};

endmodule
