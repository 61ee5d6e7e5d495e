`include "jrt_defs.vh"

// Four-input sort of the passing children by entry distance, ties to the
// lower child index. All six pairs are compared in one cycle, and in the next
// each passing child counts the passing children ahead of it and is steered
// to that output lane, so the lanes fill from 0 nearest first. Cycle numbers
// are those of jrt_box_pipe.
module jrt_box_sort (
    input clk,
    input rst_n,

    // Cycle 11
    input  [                127:0] s_entry,
    // Cycle 12
    input                          s_valid,
    input  [                  3:0] s_pass,
    input  [    4*`JRT_CODE_W-1:0] s_code,
    input  [  4*`JRT_OFFSET_W-1:0] s_offset,
    input  [4*`JRT_STK_DIST_W-1:0] s_dist,
    // Cycle 13
    output [                  3:0] m_child_valid,
    output [    4*`JRT_CODE_W-1:0] m_code,
    output [  4*`JRT_OFFSET_W-1:0] m_offset,
    output [4*`JRT_STK_DIST_W-1:0] m_dist
);

  localparam CODE_W = `JRT_CODE_W;
  localparam OFFSET_W = `JRT_OFFSET_W;
  localparam DIST_W = `JRT_STK_DIST_W;

  // Pair (first, second) with first < second sits at bit pair_index
  function integer pair_index;
    input integer first_child;
    input integer second_child;
    begin
      pair_index = (first_child == 0) ? second_child - 1 :
          (first_child == 1) ? second_child + 1 : 5;
    end
  endfunction

  // Pairwise order, set when the lower child goes first
  wire [5:0] lower_first;
  reg  [5:0] lower_first_reg;

  genvar first;
  genvar second;
  generate
    for (first = 0; first < 3; first = first + 1) begin : g_first
      for (second = first + 1; second < 4; second = second + 1) begin : g_second
        /* verilator lint_off PINCONNECTEMPTY */
        // Only the less-or-equal result is used
        jrt_fp_cmp u_compare (
            .s_a        (s_entry[32*first+:32]),
            .s_b        (s_entry[32*second+:32]),
            .m_lt       (),
            .m_eq       (),
            .m_le       (lower_first[pair_index(first, second)]),
            .m_unordered()
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end
    end
  endgenerate

  always @(posedge clk) begin
    lower_first_reg <= lower_first;
  end

  // Rank of each passing child
  reg     [           3:0] ahead_of;
  reg     [           1:0] rank             [0:3];
  reg     [           2:0] passing;
  reg     [           3:0] child_valid_next;
  reg     [  4*CODE_W-1:0] code_next;
  reg     [4*OFFSET_W-1:0] offset_next;
  reg     [  4*DIST_W-1:0] dist_next;
  integer                  child;
  integer                  other;
  integer                  lane;

  always @(*) begin
    passing = 3'd0;
    for (child = 0; child < 4; child = child + 1) begin
      passing  = passing + {2'd0, s_pass[child]};
      ahead_of = 4'd0;
      for (other = 0; other < 4; other = other + 1) begin
        if (other < child) begin
          ahead_of[other] = s_pass[other] & lower_first_reg[pair_index(other, child)];
        end else if (other > child) begin
          ahead_of[other] = s_pass[other] & ~lower_first_reg[pair_index(child, other)];
        end
      end
      rank[child] = {1'b0, ahead_of[0]} + {1'b0, ahead_of[1]} + {1'b0, ahead_of[2]} +
          {1'b0, ahead_of[3]};
    end

    // Steer to lanes
    code_next   = {(4 * CODE_W) {1'b0}};
    offset_next = {(4 * OFFSET_W) {1'b0}};
    dist_next   = {(4 * DIST_W) {1'b0}};
    for (lane = 0; lane < 4; lane = lane + 1) begin
      child_valid_next[lane] = s_valid & (passing > lane[2:0]);
      for (child = 0; child < 4; child = child + 1) begin
        if (s_pass[child] && rank[child] == lane[1:0]) begin
          code_next[CODE_W*lane+:CODE_W]       = code_next[CODE_W*lane+:CODE_W] |
              s_code[CODE_W*child+:CODE_W];
          offset_next[OFFSET_W*lane+:OFFSET_W] = offset_next[OFFSET_W*lane+:OFFSET_W] |
              s_offset[OFFSET_W*child+:OFFSET_W];
          dist_next[DIST_W*lane+:DIST_W]       = dist_next[DIST_W*lane+:DIST_W] |
              s_dist[DIST_W*child+:DIST_W];
        end
      end
    end
  end

  reg [           3:0] child_valid_reg;
  reg [  4*CODE_W-1:0] code_reg;
  reg [4*OFFSET_W-1:0] offset_reg;
  reg [  4*DIST_W-1:0] dist_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      child_valid_reg <= 4'd0;
    end else begin
      child_valid_reg <= child_valid_next;
    end
  end

  always @(posedge clk) begin
    code_reg   <= code_next;
    offset_reg <= offset_next;
    dist_reg   <= dist_next;
  end

  assign m_child_valid = child_valid_reg;
  assign m_code        = code_reg;
  assign m_offset      = offset_reg;
  assign m_dist        = dist_reg;

endmodule
