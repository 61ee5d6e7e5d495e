`include "jrt_defs.vh"

// Node-level slab terms of one axis of the box test. The offset from the ray
// origin to the node origin is formed rounded down and up, widened by delta
// toward the near and the far side of the ray and scaled by the reciprocal,
// while the step per quantization unit (2^e * inv) is formed alongside. Cycle
// numbers count from the input register of jrt_box_pipe, whose outputs are
// cycle 1.
module jrt_box_axis (
    input clk,

    // Cycle 1
    input  [31:0] s_node_origin,
    input  [31:0] s_ray_origin,
    input  [31:0] s_inv,
    input  [31:0] s_step_scale,
    input  [31:0] s_step_inv_down,
    input  [31:0] s_step_inv_up,
    // Cycle 3
    output [31:0] m_offset_up,
    // Cycle 4
    input  [31:0] s_delta,
    // Cycle 6
    output [31:0] m_step_near,
    output [31:0] m_step_far,
    // Cycle 8
    output [31:0] m_base_near,
    output [31:0] m_base_far
);

  // Origin offset, both directions
  wire [31:0] offset_down;
  wire [31:0] offset_up;

  jrt_fp_add u_offset_down (
      .clk  (clk),
      .s_a  (s_node_origin),
      .s_b  (s_ray_origin),
      .s_sub(1'b1),
      .s_rm (`JRT_RM_RDN),
      .m_y  (offset_down)
  );

  jrt_fp_add u_offset_up (
      .clk  (clk),
      .s_a  (s_node_origin),
      .s_b  (s_ray_origin),
      .s_sub(1'b1),
      .s_rm (`JRT_RM_RUP),
      .m_y  (offset_up)
  );

  // Step per quantization unit
  wire [31:0] step_down;
  wire [31:0] step_up;

  jrt_fp_mul u_step_down (
      .clk (clk),
      .s_a (s_step_scale),
      .s_b (s_step_inv_down),
      .s_rm(`JRT_RM_RDN),
      .m_y (step_down)
  );

  jrt_fp_mul u_step_up (
      .clk (clk),
      .s_a (s_step_scale),
      .s_b (s_step_inv_up),
      .s_rm(`JRT_RM_RUP),
      .m_y (step_up)
  );

  jrt_box_delay #(
      .WIDTH(64),
      .DEPTH(3)
  ) u_step_delay (
      .clk   (clk),
      .s_data({step_up, step_down}),
      .m_data({m_step_far, m_step_near})
  );

  // Near and far side by direction sign
  wire        negative_3;
  reg  [31:0] near_offset_reg;
  reg  [31:0] far_offset_reg;
  reg         negative_reg;

  jrt_box_delay #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_sign_delay (
      .clk   (clk),
      .s_data(s_inv[31]),
      .m_data(negative_3)
  );

  always @(posedge clk) begin
    near_offset_reg <= negative_3 ? offset_up : offset_down;
    far_offset_reg  <= negative_3 ? offset_down : offset_up;
    negative_reg    <= negative_3;
  end

  // Widening by delta
  wire [31:0] widened_near;
  wire [31:0] widened_far;

  jrt_fp_add u_widen_near (
      .clk  (clk),
      .s_a  (near_offset_reg),
      .s_b  (s_delta),
      .s_sub(~negative_reg),
      .s_rm (negative_reg ? `JRT_RM_RUP : `JRT_RM_RDN),
      .m_y  (widened_near)
  );

  jrt_fp_add u_widen_far (
      .clk  (clk),
      .s_a  (far_offset_reg),
      .s_b  (s_delta),
      .s_sub(negative_reg),
      .s_rm (negative_reg ? `JRT_RM_RDN : `JRT_RM_RUP),
      .m_y  (widened_far)
  );

  // Scale by the reciprocal
  wire [31:0] inv_6;

  jrt_box_delay #(
      .WIDTH(32),
      .DEPTH(5)
  ) u_inv_delay (
      .clk   (clk),
      .s_data(s_inv),
      .m_data(inv_6)
  );

  jrt_fp_mul u_base_near (
      .clk (clk),
      .s_a (widened_near),
      .s_b (inv_6),
      .s_rm(`JRT_RM_RDN),
      .m_y (m_base_near)
  );

  jrt_fp_mul u_base_far (
      .clk (clk),
      .s_a (widened_far),
      .s_b (inv_6),
      .s_rm(`JRT_RM_RUP),
      .m_y (m_base_far)
  );

  assign m_offset_up = offset_up;

endmodule
