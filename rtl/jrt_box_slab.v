`include "jrt_defs.vh"

// Near and far plane distances of one child on one axis: the quantized bound
// times the step, added to the axis base, both rounded outward. Cycle numbers
// are those of jrt_box_pipe.
module jrt_box_slab (
    input clk,

    // Cycle 5
    input  [ 7:0] s_bound_near,
    input  [ 7:0] s_bound_far,
    input         s_bound_double,
    // Cycle 6
    input  [31:0] s_step_near,
    input  [31:0] s_step_far,
    // Cycle 8
    input  [31:0] s_base_near,
    input  [31:0] s_base_far,
    // Cycle 10
    output [31:0] m_near,
    output [31:0] m_far
);

  // Exact conversion of a bound (doubled for e = 255 on an axis without
  // reciprocal, where the step is held as 2^127)
  function [31:0] bound_to_float;
    input [7:0] bound;
    input twice;
    integer bit_index;
    reg [2:0] top;
    reg [6:0] fraction;
    begin
      top = 3'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        if (bound[bit_index]) begin
          top = bit_index[2:0];
        end
      end
      fraction = bound[6:0] << (3'd7 - top);
      if (bound == 8'd0) begin
        bound_to_float = 32'd0;
      end else begin
        bound_to_float = {1'b0, 8'd127 + {5'd0, top} + {7'd0, twice}, fraction, 16'd0};
      end
    end
  endfunction

  reg [31:0] bound_near_reg;
  reg [31:0] bound_far_reg;

  always @(posedge clk) begin
    bound_near_reg <= bound_to_float(s_bound_near, s_bound_double);
    bound_far_reg  <= bound_to_float(s_bound_far, s_bound_double);
  end

  // Bound times step
  wire [31:0] product_near;
  wire [31:0] product_far;

  jrt_fp_mul u_product_near (
      .clk (clk),
      .s_a (bound_near_reg),
      .s_b (s_step_near),
      .s_rm(`JRT_RM_RDN),
      .m_y (product_near)
  );

  jrt_fp_mul u_product_far (
      .clk (clk),
      .s_a (bound_far_reg),
      .s_b (s_step_far),
      .s_rm(`JRT_RM_RUP),
      .m_y (product_far)
  );

  // Plane distances
  jrt_fp_add u_plane_near (
      .clk  (clk),
      .s_a  (s_base_near),
      .s_b  (product_near),
      .s_sub(1'b0),
      .s_rm (`JRT_RM_RDN),
      .m_y  (m_near)
  );

  jrt_fp_add u_plane_far (
      .clk  (clk),
      .s_a  (s_base_far),
      .s_b  (product_far),
      .s_sub(1'b0),
      .s_rm (`JRT_RM_RUP),
      .m_y  (m_far)
  );

endmodule
