`include "jrt_defs.vh"

// Box test pipeline. One node and one ray enter per cycle and the four
// children leave 13 cycles later, the passing ones sorted nearest first with
// their stack code and entry distance. Per axis the pipe forms the node-level
// terms An, Af, Bn and Bf in outward rounding, per child and axis the plane
// distances, then entry and exit, the pass decision and the sort. It never
// stalls, and valid is the only reset state on the way through.
module jrt_box_pipe #(
    parameter TAG_W = 16
) (
    input clk,
    input rst_n,

    // Node and ray in
    input                   s_valid,
    input [      TAG_W-1:0] s_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved node bytes are not read
    input [`JRT_LINE_W-1:0] s_node,
    /* verilator lint_on UNUSEDSIGNAL */
    input [           95:0] s_org,
    input [           95:0] s_inv,
    input [           31:0] s_tmin,
    input [           31:0] s_tcull,
    input                   s_object,

    // Sorted children out
    output                         m_valid,
    output [            TAG_W-1:0] m_tag,
    output [                  3:0] m_child_valid,
    output [    4*`JRT_CODE_W-1:0] m_child_code,
    output [  4*`JRT_OFFSET_W-1:0] m_child_offset,
    output [4*`JRT_STK_DIST_W-1:0] m_child_dist,
    output                         m_malformed
);

  localparam LATENCY = 13;
  localparam CHILDREN = `JRT_NODE_CHILDREN;
  localparam CODE_W = `JRT_CODE_W;
  localparam OFFSET_W = `JRT_OFFSET_W;
  localparam DIST_W = `JRT_STK_DIST_W;
  localparam BOUNDS_W = `JRT_NODE_BOUNDS_W;
  localparam META_W = `JRT_NODE_META_W;
  localparam META_USED_W = 5;
  localparam FP_MAX = 32'h7f7fffff;
  localparam FP_TWO_127 = 32'h7f000000;
  localparam FP_TWO_MINUS_127 = 32'h00400000;

  // Valid pipeline
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  // Node fields
  wire [95:0] node_origin = {
    s_node[`JRT_NODE_ORG_Z], s_node[`JRT_NODE_ORG_Y], s_node[`JRT_NODE_ORG_X]
  };
  wire [23:0] node_exp = {
    s_node[`JRT_NODE_EXP_Z], s_node[`JRT_NODE_EXP_Y], s_node[`JRT_NODE_EXP_X]
  };

  // Child fields
  wire [CHILDREN*24-1:0] bound_low;
  wire [CHILDREN*24-1:0] bound_high;
  wire [CHILDREN-1:0] occupied;
  wire [CHILDREN-1:0] meta_bad;
  wire [CHILDREN-1:0] instance_child;
  wire [CHILDREN*CODE_W-1:0] code;
  wire [CHILDREN*OFFSET_W-1:0] offset;

  genvar child;
  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_child_fields
      wire [BOUNDS_W-1:0] bounds = s_node[`JRT_NODE_BOUNDS_LSB+BOUNDS_W*child+:BOUNDS_W];
      wire [META_W-1:0] meta = s_node[`JRT_NODE_META_LSB+META_W*child+:META_W];
      wire [`JRT_TYPE_W-1:0] child_type = meta[`JRT_META_TYPE];

      assign bound_low[24*child+:24] = {
        bounds[`JRT_QB_LO_Z], bounds[`JRT_QB_LO_Y], bounds[`JRT_QB_LO_X]
      };
      assign bound_high[24*child+:24] = {
        bounds[`JRT_QB_HI_Z], bounds[`JRT_QB_HI_Y], bounds[`JRT_QB_HI_X]
      };
      assign occupied[child] = (child_type != `JRT_TYPE_EMPTY);
      assign meta_bad[child] = (meta[META_W-1:META_USED_W] != {(META_W - META_USED_W) {1'b0}});
      assign instance_child[child] = (child_type == `JRT_TYPE_INSTANCE);
      assign code[CODE_W*child+:CODE_W] = (child_type == `JRT_TYPE_LEAF) ?
          {1'b0, meta[`JRT_META_COUNT]} + 4'd1 :
          (child_type == `JRT_TYPE_INSTANCE) ? `JRT_CODE_INSTANCE : `JRT_CODE_NODE;
      assign offset[OFFSET_W*child+:OFFSET_W] = s_node[`JRT_NODE_OFFS_LSB+OFFSET_W*child+:OFFSET_W];
    end
  endgenerate

  wire malformed = (|meta_bad) | (s_object & (|instance_child));

  // Operand preparation per axis
  wire [95:0] inv_used;
  wire [95:0] step_scale;
  wire [95:0] step_inv_down;
  wire [95:0] step_inv_up;
  wire [2:0] axis_infinite;
  wire [2:0] bound_double;
  wire [CHILDREN*24-1:0] bound_near;
  wire [CHILDREN*24-1:0] bound_far;

  genvar axis;
  generate
    for (axis = 0; axis < 3; axis = axis + 1) begin : g_prepare
      wire [31:0] inv = s_inv[32*axis+:32];
      wire [7:0] inv_exp = inv[30:23];
      wire [7:0] exp = node_exp[8*axis+:8];
      wire infinite = (inv_exp == 8'hff) & (inv[22:0] == 23'd0);
      wire [31:0] used = infinite ? `JRT_FP_ONE : inv;
      wire top_scale = (exp == 8'hff);
      reg [31:0] doubled_down;
      reg [31:0] doubled_up;

      // 2^128 is not a binary32 value, so for e = 255 the step is formed as
      // 2^127 times 2 * inv. Doubling is exact except at the top binade, where
      // it saturates the way each rounding direction would.
      always @(*) begin
        if (inv_exp == 8'd0) begin
          doubled_down = {inv[31], inv[29:0], 1'b0};
        end else if (inv_exp == 8'hff) begin
          doubled_down = inv;
        end else if (inv_exp == 8'hfe) begin
          doubled_down = inv[31] ? `JRT_FP_NINF : FP_MAX;
        end else begin
          doubled_down = {inv[31], inv_exp + 8'd1, inv[22:0]};
        end
        doubled_up = doubled_down;
        if (inv_exp == 8'hfe) begin
          doubled_up = inv[31] ? {1'b1, FP_MAX[30:0]} : `JRT_FP_PINF;
        end
      end

      assign inv_used[32*axis+:32] = used;
      assign step_scale[32*axis+:32] = (exp == 8'd0) ? FP_TWO_MINUS_127 :
          top_scale ? FP_TWO_127 : {1'b0, exp, 23'd0};
      assign step_inv_down[32*axis+:32] = (top_scale && !infinite) ? doubled_down : used;
      assign step_inv_up[32*axis+:32] = (top_scale && !infinite) ? doubled_up : used;
      assign axis_infinite[axis] = infinite;
      assign bound_double[axis] = top_scale & infinite;

      for (child = 0; child < CHILDREN; child = child + 1) begin : g_bound
        wire [7:0] low = bound_low[24*child+8*axis+:8];
        wire [7:0] high = bound_high[24*child+8*axis+:8];

        assign bound_near[24*child+8*axis+:8] = used[31] ? high : low;
        assign bound_far[24*child+8*axis+:8]  = used[31] ? low : high;
      end
    end
  endgenerate

  // Input register
  reg [95:0] node_origin_reg;
  reg [95:0] ray_origin_reg;
  reg [95:0] inv_reg;
  reg [95:0] step_scale_reg;
  reg [95:0] step_inv_down_reg;
  reg [95:0] step_inv_up_reg;

  always @(posedge clk) begin
    node_origin_reg   <= node_origin;
    ray_origin_reg    <= s_org;
    inv_reg           <= inv_used;
    step_scale_reg    <= step_scale;
    step_inv_down_reg <= step_inv_down;
    step_inv_up_reg   <= step_inv_up;
  end

  // Side fields
  wire [23:0] node_exp_3;
  wire [CHILDREN*24-1:0] bound_near_5;
  wire [CHILDREN*24-1:0] bound_far_5;
  wire [2:0] bound_double_5;
  wire [2:0] axis_infinite_10;
  wire [CHILDREN-1:0] occupied_11;
  wire [31:0] tmin_11;
  wire [31:0] tcull_11;
  wire [CHILDREN*CODE_W-1:0] code_12;
  wire [CHILDREN*OFFSET_W-1:0] offset_12;

  jrt_box_delay #(
      .WIDTH(24),
      .DEPTH(3)
  ) u_exp_delay (
      .clk   (clk),
      .s_data(node_exp),
      .m_data(node_exp_3)
  );

  jrt_box_delay #(
      .WIDTH(CHILDREN * 48 + 3),
      .DEPTH(5)
  ) u_bound_delay (
      .clk   (clk),
      .s_data({bound_double, bound_far, bound_near}),
      .m_data({bound_double_5, bound_far_5, bound_near_5})
  );

  jrt_box_delay #(
      .WIDTH(3),
      .DEPTH(10)
  ) u_infinite_delay (
      .clk   (clk),
      .s_data(axis_infinite),
      .m_data(axis_infinite_10)
  );

  jrt_box_delay #(
      .WIDTH(CHILDREN + 64),
      .DEPTH(11)
  ) u_limit_delay (
      .clk   (clk),
      .s_data({occupied, s_tcull, s_tmin}),
      .m_data({occupied_11, tcull_11, tmin_11})
  );

  jrt_box_delay #(
      .WIDTH(CHILDREN * (CODE_W + OFFSET_W)),
      .DEPTH(12)
  ) u_child_delay (
      .clk   (clk),
      .s_data({offset, code}),
      .m_data({offset_12, code_12})
  );

  jrt_box_delay #(
      .WIDTH(TAG_W + 1),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .clk   (clk),
      .s_data({malformed, s_tag}),
      .m_data({m_malformed, m_tag})
  );

  // Node-level terms per axis
  wire [95:0] offset_up;
  wire [95:0] step_near;
  wire [95:0] step_far;
  wire [95:0] base_near;
  wire [95:0] base_far;
  reg  [31:0] delta_reg;

  generate
    for (axis = 0; axis < 3; axis = axis + 1) begin : g_axis
      jrt_box_axis u_axis (
          .clk            (clk),
          .s_node_origin  (node_origin_reg[32*axis+:32]),
          .s_ray_origin   (ray_origin_reg[32*axis+:32]),
          .s_inv          (inv_reg[32*axis+:32]),
          .s_step_scale   (step_scale_reg[32*axis+:32]),
          .s_step_inv_down(step_inv_down_reg[32*axis+:32]),
          .s_step_inv_up  (step_inv_up_reg[32*axis+:32]),
          .m_offset_up    (offset_up[32*axis+:32]),
          .s_delta        (delta_reg),
          .m_step_near    (step_near[32*axis+:32]),
          .m_step_far     (step_far[32*axis+:32]),
          .m_base_near    (base_near[32*axis+:32]),
          .m_base_far     (base_far[32*axis+:32])
      );
    end
  endgenerate

  // Widening delta from the largest exponent in reach of the node
  reg [9:0] reach;
  reg [9:0] reach_axis;
  reg [9:0] offset_reach;
  reg [9:0] scale_reach;
  reg [7:0] offset_exp;
  integer axis_index;

  always @(*) begin
    reach = 10'd0;
    for (axis_index = 0; axis_index < 3; axis_index = axis_index + 1) begin
      offset_exp   = offset_up[32*axis_index+23+:8];
      offset_reach = {2'd0, (offset_exp == 8'd0) ? 8'd1 : offset_exp} + 10'd2;
      scale_reach  = {2'd0, node_exp_3[8*axis_index+:8]} + 10'd9;
      reach_axis   = (offset_reach > scale_reach) ? offset_reach : scale_reach;
      if (reach_axis > reach) begin
        reach = reach_axis;
      end
    end
  end

  // The largest reach is 264, so the upper clamp at 254 never binds and the
  // difference fits eight bits.
  wire [7:0] delta_exp = (reach <= 10'd17) ? 8'd1 : reach[7:0] - 8'd16;

  always @(posedge clk) begin
    delta_reg <= {1'b0, delta_exp, 23'd0};
  end

  // Plane distances per child and axis
  wire [CHILDREN*96-1:0] near;
  wire [CHILDREN*96-1:0] far;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_child
      for (axis = 0; axis < 3; axis = axis + 1) begin : g_slab
        jrt_box_slab u_slab (
            .clk           (clk),
            .s_bound_near  (bound_near_5[24*child+8*axis+:8]),
            .s_bound_far   (bound_far_5[24*child+8*axis+:8]),
            .s_bound_double(bound_double_5[axis]),
            .s_step_near   (step_near[32*axis+:32]),
            .s_step_far    (step_far[32*axis+:32]),
            .s_base_near   (base_near[32*axis+:32]),
            .s_base_far    (base_far[32*axis+:32]),
            .m_near        (near[96*child+32*axis+:32]),
            .m_far         (far[96*child+32*axis+:32])
        );
      end
    end
  endgenerate

  // Entry, exit and pass per child
  wire [CHILDREN*32-1:0] entry_11;
  wire [CHILDREN-1:0] pass_12;
  wire [CHILDREN*DIST_W-1:0] dist_12;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_decide
      jrt_box_child u_child (
          .clk            (clk),
          .s_near         (near[96*child+:96]),
          .s_far          (far[96*child+:96]),
          .s_axis_infinite(axis_infinite_10),
          .s_occupied     (occupied_11[child]),
          .s_tmin         (tmin_11),
          .s_tcull        (tcull_11),
          .m_entry        (entry_11[32*child+:32]),
          .m_pass         (pass_12[child]),
          .m_dist         (dist_12[DIST_W*child+:DIST_W])
      );
    end
  endgenerate

  // Sort
  jrt_box_sort u_sort (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_entry      (entry_11),
      .s_valid      (valid_reg[LATENCY-2]),
      .s_pass       (pass_12),
      .s_code       (code_12),
      .s_offset     (offset_12),
      .s_dist       (dist_12),
      .m_child_valid(m_child_valid),
      .m_code       (m_child_code),
      .m_offset     (m_child_offset),
      .m_dist       (m_child_dist)
  );

  assign m_valid = valid_reg[LATENCY-1];

endmodule
