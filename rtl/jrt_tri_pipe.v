`include "jrt_defs.vh"

// Watertight ray/triangle test, one triangle per cycle with a fixed latency of 18 cycles.
// The vertices are permuted into the ray's (kx, ky, kz) frame at the input register, so
// every later step works on fixed lanes. The operation order is the specification's
// exactly, with every FP32 operation on its own jrt_fp_add or jrt_fp_mul. The edge
// tie-break compares the sheared end points, and the miss, face and opacity rules are
// folded into m_candidate.
module jrt_tri_pipe #(
    parameter TAG_W = 16
) (
    input                     clk,
    input                     rst_n,
    input                     s_valid,
    input  [       TAG_W-1:0] s_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved triangle bytes and the flags the pipe does not use
    input  [ `JRT_LINE_W-1:0] s_tri,
    input  [            95:0] s_org,
    input  [             5:0] s_axes,
    input  [            95:0] s_shear,
    input  [`JRT_RFLAG_W-1:0] s_ray_flags,
    input  [             7:0] s_inst_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    output                    m_valid,
    output [       TAG_W-1:0] m_tag,
    output                    m_candidate,
    output [            31:0] m_t,
    output [            31:0] m_det,
    output [            31:0] m_u,
    output [            31:0] m_v,
    output [            31:0] m_prim,
    output                    m_front,
    output                    m_opaque
);

  localparam LATENCY = 18;
  localparam SIDE_W = TAG_W + 37;
  localparam [1:0] RM = `JRT_RM_RNE;

  // Component of a packed xyz vector
  function [31:0] component;
    input [95:0] vec;
    input [1:0] axis;
    begin
      case (axis)
        2'd0: component = vec[31:0];
        2'd1: component = vec[63:32];
        default: component = vec[95:64];
      endcase
    end
  endfunction

  // Permute into the ray frame, x' = kx, y' = ky, z' = kz
  function [95:0] permute;
    input [95:0] vec;
    input [5:0] axes;
    begin
      permute = {component(vec, axes[5:4]), component(vec, axes[3:2]), component(vec, axes[1:0])};
    end
  endfunction

  function is_zero;
    input [30:0] magnitude;
    begin
      is_zero = (magnitude == 31'd0);
    end
  endfunction

  function not_finite;
    input [7:0] exponent;
    begin
      not_finite = &exponent;
    end
  endfunction

  // Opacity by rule order
  wire geometry_opaque = s_tri[`JRT_TRI_OPAQUE];
  wire opaque_in = s_ray_flags[`JRT_RF_FORCE_OPAQUE] ? 1'b1 :
      s_ray_flags[`JRT_RF_FORCE_NONOPQ] ? 1'b0 :
      s_inst_flags[`JRT_IF_FORCE_OPAQUE] ? 1'b1 :
      s_inst_flags[`JRT_IF_FORCE_NONOPQ] ? 1'b0 : geometry_opaque;
  wire opacity_skip_in = (s_ray_flags[`JRT_RF_CULL_OPAQUE] & opaque_in) |
      (s_ray_flags[`JRT_RF_CULL_NONOPQ] & ~opaque_in);
  wire cull_back_in = s_ray_flags[`JRT_RF_CULL_BACK] & ~s_inst_flags[`JRT_IF_NO_CULL];
  wire cull_front_in = s_ray_flags[`JRT_RF_CULL_FRONT] & ~s_inst_flags[`JRT_IF_NO_CULL];

  // Input register
  reg [287:0] vert_reg;
  reg [95:0] org_reg;
  reg [95:0] shear_reg;
  reg [SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    vert_reg <= {
      permute(s_tri[`JRT_TRI_V2], s_axes),
      permute(s_tri[`JRT_TRI_V1], s_axes),
      permute(s_tri[`JRT_TRI_V0], s_axes)
    };
    org_reg <= permute(s_org, s_axes);
    shear_reg <= s_shear;
    side_reg <= {
      s_tag,
      s_tri[`JRT_TRI_PRIM],
      opaque_in,
      opacity_skip_in,
      cull_back_in,
      cull_front_in,
      s_inst_flags[`JRT_IF_FLIP]
    };
  end

  // Valid chain
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  // Translate: rel = v - o, cycles 1-2
  wire [287:0] rel;

  genvar i;
  genvar c;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_vertex
      for (c = 0; c < 3; c = c + 1) begin : g_translate
        jrt_fp_add u_sub (
            .clk  (clk),
            .s_a  (vert_reg[96*i+32*c+:32]),
            .s_b  (org_reg[32*c+:32]),
            .s_sub(1'b1),
            .s_rm (RM),
            .m_y  (rel[96*i+32*c+:32])
        );
      end
    end
  endgenerate

  // Shear products, cycles 3-4
  wire [95:0] shear_late;
  wire [95:0] prod_x;
  wire [95:0] prod_y;
  wire [95:0] prod_z;

  jrt_tri_delay #(
      .WIDTH(96),
      .DEPTH(2)
  ) u_shear_delay (
      .clk   (clk),
      .s_data(shear_reg),
      .m_data(shear_late)
  );

  generate
    for (i = 0; i < 3; i = i + 1) begin : g_shear
      jrt_fp_mul u_mul_x (
          .clk (clk),
          .s_a (shear_late[31:0]),
          .s_b (rel[96*i+64+:32]),
          .s_rm(RM),
          .m_y (prod_x[32*i+:32])
      );

      jrt_fp_mul u_mul_y (
          .clk (clk),
          .s_a (shear_late[63:32]),
          .s_b (rel[96*i+64+:32]),
          .s_rm(RM),
          .m_y (prod_y[32*i+:32])
      );

      jrt_fp_mul u_mul_z (
          .clk (clk),
          .s_a (shear_late[95:64]),
          .s_b (rel[96*i+64+:32]),
          .s_rm(RM),
          .m_y (prod_z[32*i+:32])
      );
    end
  endgenerate

  // Sheared 2D coordinates, cycles 5-6
  wire [191:0] rel_xy;
  wire [ 95:0] sheared_x;
  wire [ 95:0] sheared_y;

  jrt_tri_delay #(
      .WIDTH(192),
      .DEPTH(2)
  ) u_rel_delay (
      .clk   (clk),
      .s_data({rel[255:192], rel[159:96], rel[63:0]}),
      .m_data(rel_xy)
  );

  generate
    for (i = 0; i < 3; i = i + 1) begin : g_sheared
      jrt_fp_add u_sub_x (
          .clk  (clk),
          .s_a  (rel_xy[64*i+:32]),
          .s_b  (prod_x[32*i+:32]),
          .s_sub(1'b1),
          .s_rm (RM),
          .m_y  (sheared_x[32*i+:32])
      );

      jrt_fp_add u_sub_y (
          .clk  (clk),
          .s_a  (rel_xy[64*i+32+:32]),
          .s_b  (prod_y[32*i+:32]),
          .s_sub(1'b1),
          .s_rm (RM),
          .m_y  (sheared_y[32*i+:32])
      );
    end
  endgenerate

  wire [31:0] ax = sheared_x[31:0];
  wire [31:0] bx = sheared_x[63:32];
  wire [31:0] cx = sheared_x[95:64];
  wire [31:0] ay = sheared_y[31:0];
  wire [31:0] by = sheared_y[63:32];
  wire [31:0] cy = sheared_y[95:64];

  // Edge ownership, edge e runs from vertex e+1 to vertex e+2 (U, V, W)
  wire [ 2:0] owned;

  generate
    for (i = 0; i < 3; i = i + 1) begin : g_owner
      localparam FROM = (i + 1) % 3;
      localparam TO = (i + 2) % 3;
      wire y_lt;
      wire y_eq;
      wire x_lt;

      /* verilator lint_off PINCONNECTEMPTY */
      // Only lt and eq are used from these compares
      jrt_fp_cmp u_cmp_y (
          .s_a        (sheared_y[32*FROM+:32]),
          .s_b        (sheared_y[32*TO+:32]),
          .m_lt       (y_lt),
          .m_eq       (y_eq),
          .m_le       (),
          .m_unordered()
      );

      jrt_fp_cmp u_cmp_x (
          .s_a        (sheared_x[32*TO+:32]),
          .s_b        (sheared_x[32*FROM+:32]),
          .m_lt       (x_lt),
          .m_eq       (),
          .m_le       (),
          .m_unordered()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign owned[i] = y_lt | (y_eq & x_lt);
    end
  endgenerate

  reg [2:0] owned_reg;

  always @(posedge clk) begin
    owned_reg <= owned;
  end

  // Edge products, cycles 7-8
  wire [31:0] prod_cx_by;
  wire [31:0] prod_cy_bx;
  wire [31:0] prod_ax_cy;
  wire [31:0] prod_ay_cx;
  wire [31:0] prod_bx_ay;
  wire [31:0] prod_by_ax;

  jrt_fp_mul u_mul_cx_by (
      .clk (clk),
      .s_a (cx),
      .s_b (by),
      .s_rm(RM),
      .m_y (prod_cx_by)
  );

  jrt_fp_mul u_mul_cy_bx (
      .clk (clk),
      .s_a (cy),
      .s_b (bx),
      .s_rm(RM),
      .m_y (prod_cy_bx)
  );

  jrt_fp_mul u_mul_ax_cy (
      .clk (clk),
      .s_a (ax),
      .s_b (cy),
      .s_rm(RM),
      .m_y (prod_ax_cy)
  );

  jrt_fp_mul u_mul_ay_cx (
      .clk (clk),
      .s_a (ay),
      .s_b (cx),
      .s_rm(RM),
      .m_y (prod_ay_cx)
  );

  jrt_fp_mul u_mul_bx_ay (
      .clk (clk),
      .s_a (bx),
      .s_b (ay),
      .s_rm(RM),
      .m_y (prod_bx_ay)
  );

  jrt_fp_mul u_mul_by_ax (
      .clk (clk),
      .s_a (by),
      .s_b (ax),
      .s_rm(RM),
      .m_y (prod_by_ax)
  );

  // Edge functions, cycles 9-10
  wire [31:0] edge_u;
  wire [31:0] edge_v;
  wire [31:0] edge_w;

  jrt_fp_add u_sub_u (
      .clk  (clk),
      .s_a  (prod_cx_by),
      .s_b  (prod_cy_bx),
      .s_sub(1'b1),
      .s_rm (RM),
      .m_y  (edge_u)
  );

  jrt_fp_add u_sub_v (
      .clk  (clk),
      .s_a  (prod_ax_cy),
      .s_b  (prod_ay_cx),
      .s_sub(1'b1),
      .s_rm (RM),
      .m_y  (edge_v)
  );

  jrt_fp_add u_sub_w (
      .clk  (clk),
      .s_a  (prod_bx_ay),
      .s_b  (prod_by_ax),
      .s_sub(1'b1),
      .s_rm (RM),
      .m_y  (edge_w)
  );

  // Edge rule at cycle 11
  wire [2:0] owned_late;

  jrt_tri_delay #(
      .WIDTH(3),
      .DEPTH(3)
  ) u_owned_delay (
      .clk   (clk),
      .s_data(owned_reg),
      .m_data(owned_late)
  );

  wire [2:0] edge_zero = {is_zero(edge_w[30:0]), is_zero(edge_v[30:0]), is_zero(edge_u[30:0])};
  wire [2:0] edge_sign = {edge_w[31], edge_v[31], edge_u[31]};
  wire [2:0] edge_positive = ~edge_zero & ~edge_sign;
  wire [2:0] edge_negative = ~edge_zero & edge_sign;
  wire edge_miss = (|(edge_zero & ~owned_late)) | ((|edge_positive) & (|edge_negative)) |
      not_finite(
      edge_u[30:23]
  ) | not_finite(
      edge_v[30:23]
  ) | not_finite(
      edge_w[30:23]
  );

  reg edge_miss_reg;

  always @(posedge clk) begin
    edge_miss_reg <= edge_miss;
  end

  // Determinant and distance terms, cycles 11-12
  wire [95:0] prod_z_late;
  wire [31:0] sum_uv;
  wire [31:0] term_u;
  wire [31:0] term_v;
  wire [31:0] term_w;

  jrt_tri_delay #(
      .WIDTH(96),
      .DEPTH(6)
  ) u_depth_delay (
      .clk   (clk),
      .s_data(prod_z),
      .m_data(prod_z_late)
  );

  jrt_fp_add u_add_uv (
      .clk  (clk),
      .s_a  (edge_u),
      .s_b  (edge_v),
      .s_sub(1'b0),
      .s_rm (RM),
      .m_y  (sum_uv)
  );

  jrt_fp_mul u_mul_u (
      .clk (clk),
      .s_a (edge_u),
      .s_b (prod_z_late[31:0]),
      .s_rm(RM),
      .m_y (term_u)
  );

  jrt_fp_mul u_mul_v (
      .clk (clk),
      .s_a (edge_v),
      .s_b (prod_z_late[63:32]),
      .s_rm(RM),
      .m_y (term_v)
  );

  jrt_fp_mul u_mul_w (
      .clk (clk),
      .s_a (edge_w),
      .s_b (prod_z_late[95:64]),
      .s_rm(RM),
      .m_y (term_w)
  );

  // Determinant and partial distance, cycles 13-14
  wire [31:0] edge_w_late;
  wire [31:0] term_w_late;
  wire [31:0] det;
  wire [31:0] sum_t_uv;

  jrt_tri_delay #(
      .WIDTH(32),
      .DEPTH(2)
  ) u_edge_w_delay (
      .clk   (clk),
      .s_data(edge_w),
      .m_data(edge_w_late)
  );

  jrt_tri_delay #(
      .WIDTH(32),
      .DEPTH(2)
  ) u_term_w_delay (
      .clk   (clk),
      .s_data(term_w),
      .m_data(term_w_late)
  );

  jrt_fp_add u_add_det (
      .clk  (clk),
      .s_a  (sum_uv),
      .s_b  (edge_w_late),
      .s_sub(1'b0),
      .s_rm (RM),
      .m_y  (det)
  );

  jrt_fp_add u_add_t_uv (
      .clk  (clk),
      .s_a  (term_u),
      .s_b  (term_v),
      .s_sub(1'b0),
      .s_rm (RM),
      .m_y  (sum_t_uv)
  );

  // Distance, cycles 15-16
  wire [31:0] distance;

  jrt_fp_add u_add_t (
      .clk  (clk),
      .s_a  (sum_t_uv),
      .s_b  (term_w_late),
      .s_sub(1'b0),
      .s_rm (RM),
      .m_y  (distance)
  );

  // Determinant rule and facing at cycle 15
  wire [SIDE_W-1:0] side_late;
  wire [31:0] det_late;
  wire [63:0] edge_uv_late;
  wire edge_miss_late;

  jrt_tri_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(LATENCY - 2)
  ) u_side_delay (
      .clk   (clk),
      .s_data(side_reg),
      .m_data(side_late)
  );

  jrt_tri_delay #(
      .WIDTH(64),
      .DEPTH(6)
  ) u_edge_uv_delay (
      .clk   (clk),
      .s_data({edge_v, edge_u}),
      .m_data(edge_uv_late)
  );

  jrt_tri_delay #(
      .WIDTH(1),
      .DEPTH(5)
  ) u_edge_miss_delay (
      .clk   (clk),
      .s_data(edge_miss_reg),
      .m_data(edge_miss_late)
  );

  reg det_miss_reg;
  reg det_front_reg;

  always @(posedge clk) begin
    det_miss_reg  <= is_zero(det[30:0]) | not_finite(det[30:23]);
    det_front_reg <= ~det[31];
  end

  jrt_tri_delay #(
      .WIDTH(32),
      .DEPTH(2)
  ) u_det_delay (
      .clk   (clk),
      .s_data(det),
      .m_data(det_late)
  );

  reg det_miss_late_reg;
  reg det_front_late_reg;

  always @(posedge clk) begin
    det_miss_late_reg  <= det_miss_reg;
    det_front_late_reg <= det_front_reg;
  end

  // Facing, culling and output register at cycle 17
  wire [TAG_W-1:0] tag_late = side_late[SIDE_W-1-:TAG_W];
  wire [31:0] prim_late = side_late[36:5];
  wire opaque_late = side_late[4];
  wire opacity_skip_late = side_late[3];
  wire cull_back_late = side_late[2];
  wire cull_front_late = side_late[1];
  wire flip_late = side_late[0];
  wire front = det_front_late_reg ^ flip_late;
  wire face_skip = (cull_back_late & ~front) | (cull_front_late & front);
  wire candidate = ~edge_miss_late & ~det_miss_late_reg & ~not_finite(
      distance[30:23]
  ) & ~face_skip & ~opacity_skip_late;

  reg candidate_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [31:0] t_reg;
  reg [31:0] det_reg;
  reg [31:0] u_reg;
  reg [31:0] v_reg;
  reg [31:0] prim_reg;
  reg front_reg;
  reg opaque_reg;

  always @(posedge clk) begin
    candidate_reg <= candidate;
    tag_reg <= tag_late;
    t_reg <= distance;
    det_reg <= det_late;
    u_reg <= edge_uv_late[31:0];
    v_reg <= edge_uv_late[63:32];
    prim_reg <= prim_late;
    front_reg <= front;
    opaque_reg <= opaque_late;
  end

  assign m_valid = valid_reg[LATENCY-1];
  assign m_tag = tag_reg;
  assign m_candidate = candidate_reg;
  assign m_t = t_reg;
  assign m_det = det_reg;
  assign m_u = u_reg;
  assign m_v = v_reg;
  assign m_prim = prim_reg;
  assign m_front = front_reg;
  assign m_opaque = opaque_reg;

endmodule
