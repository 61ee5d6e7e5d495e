// Instance transform. A ray enters in two phases on consecutive cycles, origin
// first, and both phases share nine multipliers and three chains of three adders.
// The direction rows add -0 at the last adder, which is exact, so both phases
// keep one latency. The skip and malformed decisions leave with the object ray.
`include "jrt_defs.vh"

module jrt_inst_xform #(
    parameter TAG_W = 9
) (
    input clk,
    input rst_n,

    // Ray and instance record in
    input                    s_valid,
    output                   s_ready,
    input  [      TAG_W-1:0] s_tag,
    input  [`JRT_LINE_W-1:0] s_inst,
    input  [           95:0] s_org,
    input  [           95:0] s_dir,
    input  [            7:0] s_ray_mask,

    // Object-space ray out
    output             m_valid,
    output [TAG_W-1:0] m_tag,
    output [     95:0] m_org,
    output [     95:0] m_dir,
    output             m_skip,
    output             m_malformed,
    output [     47:0] m_blas_base,
    output [     31:0] m_inst_id,
    output [      7:0] m_inst_flags
);

  localparam LATENCY = 8;
  localparam ADDR_W = `JRT_ADDR_W;

  // Side fields beside the transform: flags, ID, BLAS base, checks, tag
  localparam SIDE_ID = `JRT_IFLAG_W;
  localparam SIDE_BLAS = SIDE_ID + `JRT_ID32_W;
  localparam SIDE_BAD = SIDE_BLAS + ADDR_W;
  localparam SIDE_MISS = SIDE_BAD + 1;
  localparam SIDE_TAG = SIDE_MISS + 1;
  localparam SIDE_W = SIDE_TAG + TAG_W;
  localparam NEG_ZERO = 32'h80000000;
  // |d| below 2^-100 has a biased exponent below 27
  localparam [7:0] MIN_DIR_EXP = 8'd27;

  // Phase control
  reg                phase_reg;
  reg  [       95:0] dir_hold_reg;
  reg  [      383:0] matrix_hold_reg;

  // Latency line: valid, phase and side data
  reg  [LATENCY-1:0] valid_line_reg;
  reg  [ SIDE_W-1:0] side_line_reg                 [0:LATENCY-1];
  reg  [       95:0] org_out_reg;

  wire               accept;
  wire               second_phase;
  wire [      383:0] matrix;
  wire [       95:0] vector;
  wire               origin_phase;
  wire [ SIDE_W-1:0] side_in;

  wire [   9*32-1:0] products;
  wire [   3*32-1:0] level1;
  wire [   3*32-1:0] level2;
  wire [   3*32-1:0] level3;

  wire               mask_miss;
  wire               base_bad;
  wire               org_bad;
  wire               dir_bad;
  wire               dir_short;
  wire [ SIDE_W-1:0] side_out;
  wire [       63:0] blas = s_inst[`JRT_INST_BLAS];

  // One ray every two cycles
  assign s_ready      = rst_n & !phase_reg;
  assign accept       = s_valid & s_ready;
  assign second_phase = phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= accept;
    end
  end

  assign mask_miss = (s_ray_mask & s_inst[`JRT_INST_MASK]) == 8'd0;
  assign base_bad = (blas[5:0] != 6'd0) | (blas[63:ADDR_W] != 16'd0);
  assign side_in = {
    s_tag, mask_miss, base_bad, blas[ADDR_W-1:0], s_inst[`JRT_INST_ID], s_inst[`JRT_INST_FLAGS]
  };

  always @(posedge clk) begin
    if (accept) begin
      dir_hold_reg    <= s_dir;
      matrix_hold_reg <= s_inst[`JRT_INST_MATRIX];
    end
  end

  assign origin_phase = !second_phase;
  assign matrix       = second_phase ? matrix_hold_reg : s_inst[`JRT_INST_MATRIX];
  assign vector       = second_phase ? dir_hold_reg : s_org;

  // Products M[r][k] * v[k]
  genvar row;
  genvar column;
  generate
    for (row = 0; row < 3; row = row + 1) begin : g_row
      for (column = 0; column < 3; column = column + 1) begin : g_column
        jrt_fp_mul u_mul (
            .clk (clk),
            .s_a (matrix[32*(4*row+column)+:32]),
            .s_b (vector[32*column+:32]),
            .s_rm(`JRT_RM_RNE),
            .m_y (products[32*(3*row+column)+:32])
        );
      end
    end
  endgenerate

  // Row sums ((p0 + p1) + p2) + M[r][3], or + -0 for the direction
  reg [3*32-1:0] last_term_reg[0:5];

  integer delay;
  always @(posedge clk) begin
    last_term_reg[0]  <= origin_phase ?
        {matrix[32*11+:32], matrix[32*7+:32], matrix[32*3+:32]} :
        {NEG_ZERO, NEG_ZERO, NEG_ZERO};
    for (delay = 1; delay < 6; delay = delay + 1) begin
      last_term_reg[delay] <= last_term_reg[delay-1];
    end
  end

  // The third product waits two cycles for the first sum
  reg [3*32-1:0] product2_delay_reg[0:1];
  always @(posedge clk) begin
    product2_delay_reg[0] <= {products[32*8+:32], products[32*5+:32], products[32*2+:32]};
    product2_delay_reg[1] <= product2_delay_reg[0];
  end

  generate
    for (row = 0; row < 3; row = row + 1) begin : g_sum
      jrt_fp_add u_add1 (
          .clk  (clk),
          .s_a  (products[32*(3*row)+:32]),
          .s_b  (products[32*(3*row+1)+:32]),
          .s_sub(1'b0),
          .s_rm (`JRT_RM_RNE),
          .m_y  (level1[32*row+:32])
      );
      jrt_fp_add u_add2 (
          .clk  (clk),
          .s_a  (level1[32*row+:32]),
          .s_b  (product2_delay_reg[1][32*row+:32]),
          .s_sub(1'b0),
          .s_rm (`JRT_RM_RNE),
          .m_y  (level2[32*row+:32])
      );
      jrt_fp_add u_add3 (
          .clk  (clk),
          .s_a  (level2[32*row+:32]),
          .s_b  (last_term_reg[5][32*row+:32]),
          .s_sub(1'b0),
          .s_rm (`JRT_RM_RNE),
          .m_y  (level3[32*row+:32])
      );
    end
  endgenerate

  // Valid and side data follow the origin phase
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_line_reg <= {LATENCY{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[LATENCY-2:0], accept};
    end
  end

  always @(posedge clk) begin
    side_line_reg[0] <= side_in;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      side_line_reg[stage] <= side_line_reg[stage-1];
    end
  end

  // Origin rows come out one cycle ahead of the direction rows
  always @(posedge clk) begin
    if (valid_line_reg[LATENCY-1]) begin
      org_out_reg <= level3;
    end
  end

  reg              out_valid_reg;
  reg [SIDE_W-1:0] out_side_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_line_reg[LATENCY-1];
    end
  end

  always @(posedge clk) begin
    out_side_reg <= side_line_reg[LATENCY-1];
  end

  // Object-ray checks
  assign org_bad = (org_out_reg[30:23] == 8'hff) | (org_out_reg[62:55] == 8'hff) |
      (org_out_reg[94:87] == 8'hff);
  assign dir_bad = (level3[30:23] == 8'hff) | (level3[62:55] == 8'hff) | (level3[94:87] == 8'hff);
  assign dir_short = (level3[30:23] < MIN_DIR_EXP) & (level3[62:55] < MIN_DIR_EXP) &
      (level3[94:87] < MIN_DIR_EXP);
  assign side_out = out_side_reg;

  assign m_valid = out_valid_reg;
  assign m_org = org_out_reg;
  assign m_dir = level3;
  assign m_tag = side_out[SIDE_TAG+:TAG_W];
  assign m_skip = side_out[SIDE_MISS] | org_bad | dir_bad | dir_short;
  assign m_malformed = side_out[SIDE_BAD];
  assign m_blas_base = side_out[SIDE_BLAS+:ADDR_W];
  assign m_inst_id = side_out[SIDE_ID+:`JRT_ID32_W];
  assign m_inst_flags = side_out[`JRT_IFLAG_W-1:0];

  // Reserved record bytes
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_reserved = &{1'b0, s_inst[`JRT_LINE_W-1:496]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
