`include "jrt_defs.vh"

// Entry, exit and pass decision of one child. An axis with an infinite
// reciprocal only checks that the origin lies between its planes and is then
// neutral in the max and min, and so is a NaN plane distance, which keeps a
// child whose every near plane is NaN from being culled. The entry distance is also rounded toward minus
// infinity to the stack format here. Cycle numbers are those of jrt_box_pipe.
module jrt_box_child (
    input clk,

    // Cycle 10
    input  [               95:0] s_near,
    input  [               95:0] s_far,
    input  [                2:0] s_axis_infinite,
    // Cycle 11
    input                        s_occupied,
    input  [               31:0] s_tmin,
    input  [               31:0] s_tcull,
    output [               31:0] m_entry,
    // Cycle 12
    output                       m_pass,
    output [`JRT_STK_DIST_W-1:0] m_dist
);

  localparam DROP_W = `JRT_FP_MAN_W - `JRT_STK_DIST_MAN_W;

  // Axes without reciprocal
  wire [ 2:0] origin_inside;
  wire [95:0] near_used;
  wire [95:0] far_used;

  genvar axis;
  generate
    for (axis = 0; axis < 3; axis = axis + 1) begin : g_axis
      wire near_below;
      wire far_above;
      wire near_nan;
      wire far_nan;

      /* verilator lint_off PINCONNECTEMPTY */
      // Only the less-or-equal result is used
      jrt_fp_cmp u_near_zero (
          .s_a        (s_near[32*axis+:32]),
          .s_b        (32'd0),
          .m_lt       (),
          .m_eq       (),
          .m_le       (near_below),
          .m_unordered(near_nan)
      );

      jrt_fp_cmp u_far_zero (
          .s_a        (32'd0),
          .s_b        (s_far[32*axis+:32]),
          .m_lt       (),
          .m_eq       (),
          .m_le       (far_above),
          .m_unordered(far_nan)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign origin_inside[axis] = near_below & far_above;
      assign near_used[32*axis+:32] = (s_axis_infinite[axis] || near_nan) ? `JRT_FP_NINF :
          s_near[32*axis+:32];
      assign far_used[32*axis+:32] = (s_axis_infinite[axis] || far_nan) ? `JRT_FP_PINF :
          s_far[32*axis+:32];
    end
  endgenerate

  // Entry and exit
  wire [31:0] entry_xy;
  wire [31:0] exit_xy;
  wire [31:0] entry;
  wire [31:0] exit;

  /* verilator lint_off PINCONNECTEMPTY */
  // Each instance serves one side only
  jrt_fp_minmax u_entry_xy (
      .s_a  (near_used[31:0]),
      .s_b  (near_used[63:32]),
      .m_min(),
      .m_max(entry_xy)
  );

  jrt_fp_minmax u_entry_xyz (
      .s_a  (entry_xy),
      .s_b  (near_used[95:64]),
      .m_min(),
      .m_max(entry)
  );

  jrt_fp_minmax u_exit_xy (
      .s_a  (far_used[31:0]),
      .s_b  (far_used[63:32]),
      .m_min(exit_xy),
      .m_max()
  );

  jrt_fp_minmax u_exit_xyz (
      .s_a  (exit_xy),
      .s_b  (far_used[95:64]),
      .m_min(exit),
      .m_max()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [31:0] entry_reg;
  reg [31:0] exit_reg;
  reg        axis_failed_reg;

  always @(posedge clk) begin
    entry_reg       <= entry;
    exit_reg        <= exit;
    axis_failed_reg <= |(s_axis_infinite & ~origin_inside);
  end

  // Interval checks
  wire entry_before_exit;
  wire exit_after_tmin;
  wire entry_before_cull;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the less-or-equal result is used
  jrt_fp_cmp u_entry_exit (
      .s_a        (entry_reg),
      .s_b        (exit_reg),
      .m_lt       (),
      .m_eq       (),
      .m_le       (entry_before_exit),
      .m_unordered()
  );

  jrt_fp_cmp u_tmin_exit (
      .s_a        (s_tmin),
      .s_b        (exit_reg),
      .m_lt       (),
      .m_eq       (),
      .m_le       (exit_after_tmin),
      .m_unordered()
  );

  jrt_fp_cmp u_entry_cull (
      .s_a        (entry_reg),
      .s_b        (s_tcull),
      .m_lt       (),
      .m_eq       (),
      .m_le       (entry_before_cull),
      .m_unordered()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Stack distance, rounded toward minus infinity
  wire round_away = entry_reg[31] & (entry_reg[DROP_W-1:0] != {DROP_W{1'b0}});
  wire [30-DROP_W:0] magnitude = entry_reg[30:DROP_W] + {{(30 - DROP_W) {1'b0}}, round_away};

  reg pass_reg;
  reg [`JRT_STK_DIST_W-1:0] dist_reg;

  always @(posedge clk) begin
    pass_reg <= s_occupied & ~axis_failed_reg & entry_before_exit & exit_after_tmin &
        entry_before_cull;
    dist_reg <= {entry_reg[31], magnitude};
  end

  assign m_entry = entry_reg;
  assign m_pass  = pass_reg;
  assign m_dist  = dist_reg;

endmodule
