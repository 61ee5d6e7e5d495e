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

  reg [7:0] bound_near_reg;
  reg [7:0] bound_far_reg;
  reg bound_double_reg;

  always @(posedge clk) begin
    bound_near_reg   <= s_bound_near;
    bound_far_reg    <= s_bound_far;
    bound_double_reg <= s_bound_double;
  end

  // Bound times step. The bound is doubled for e = 255 on an axis without
  // reciprocal, where the step is held as 2^127.
  wire [31:0] product_near;
  wire [31:0] product_far;

  jrt_box_mul u_product_near (
      .clk     (clk),
      .s_bound (bound_near_reg),
      .s_double(bound_double_reg),
      .s_step  (s_step_near),
      .s_rm    (`JRT_RM_RDN),
      .m_y     (product_near)
  );

  jrt_box_mul u_product_far (
      .clk     (clk),
      .s_bound (bound_far_reg),
      .s_double(bound_double_reg),
      .s_step  (s_step_far),
      .s_rm    (`JRT_RM_RUP),
      .m_y     (product_far)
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
