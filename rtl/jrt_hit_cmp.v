`include "jrt_defs.vh"

// Decides whether a triangle candidate beats the ray's best hit, four cycles after its
// input and one item per cycle. Two exact ratio compares run side by side, T/det against
// the best hit (or tmax when the best is empty) and T/det against tmin. Ties on the
// distance go to the lower primitive ID, then the lower instance ID. Nothing loops back,
// so consecutive items may belong to different rays.
module jrt_hit_cmp #(
    parameter PASS_W = 1
) (
    input               clk,
    input               rst_n,
    input               s_valid,
    input               s_candidate,
    input  [      31:0] s_t,
    input  [      31:0] s_det,
    input  [      31:0] s_u,
    input  [      31:0] s_v,
    input  [      31:0] s_prim,
    input  [      31:0] s_inst,
    input               s_front,
    input               s_opaque,
    input               s_best_empty,
    input  [      31:0] s_best_t,
    input  [      31:0] s_best_det,
    input  [      31:0] s_best_prim,
    input  [      31:0] s_best_inst,
    input  [      31:0] s_tmin,
    input  [      31:0] s_tmax,
    input  [PASS_W-1:0] s_pass,
    output              m_valid,
    output              m_wins,
    output              m_candidate,
    output [      31:0] m_t,
    output [      31:0] m_det,
    output [      31:0] m_u,
    output [      31:0] m_v,
    output [      31:0] m_prim,
    output [      31:0] m_inst,
    output              m_front,
    output              m_opaque,
    output [PASS_W-1:0] m_pass,

    // The item and its verdict a cycle before they leave
    output              m_early_valid,
    output              m_early_wins,
    output              m_early_opaque,
    output [     192:0] m_early_record,
    output [PASS_W-1:0] m_early_pass
);

  localparam LATENCY = 4;

  // Passthrough item: the HIT record up to the instance ID, then the flags and pass bits
  localparam ITEM_OPAQUE = `JRT_HIT_FRONT;
  localparam ITEM_FRONT = ITEM_OPAQUE + 1;
  localparam ITEM_CANDIDATE = ITEM_FRONT + 1;
  localparam ITEM_PASS = ITEM_CANDIDATE + 1;
  localparam ITEM_W = ITEM_PASS + PASS_W;

  // Reference distance
  wire [31:0] ref_num = s_best_empty ? s_tmax : s_best_t;
  wire [31:0] ref_den = s_best_empty ? `JRT_FP_ONE : s_best_det;
  wire best_lt;
  wire best_eq;
  wire tmin_lt;

  jrt_hit_ratio u_best (
      .clk    (clk),
      .s_a_num(s_t),
      .s_a_den(s_det),
      .s_b_num(ref_num),
      .s_b_den(ref_den),
      .m_lt   (best_lt),
      .m_eq   (best_eq)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Only t < tmin matters, equality keeps the candidate
  jrt_hit_ratio u_tmin (
      .clk    (clk),
      .s_a_num(s_t),
      .s_a_den(s_det),
      .s_b_num(s_tmin),
      .s_b_den(`JRT_FP_ONE),
      .m_lt   (tmin_lt),
      .m_eq   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tie-break on IDs
  wire tie_wins = (s_prim < s_best_prim) | ((s_prim == s_best_prim) & (s_inst < s_best_inst));
  wire [2:0] flags_late;

  jrt_tri_delay #(
      .WIDTH(3),
      .DEPTH(LATENCY - 1)
  ) u_flags_delay (
      .clk   (clk),
      .s_data({s_candidate, s_best_empty, tie_wins}),
      .m_data(flags_late)
  );

  // Valid chain
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  // Verdict at cycle 3
  wire candidate_late = flags_late[2];
  wire empty_late = flags_late[1];
  wire tie_late = flags_late[0];
  wire closer = empty_late ? (best_lt | best_eq) : (best_lt | (best_eq & tie_late));
  wire wins_late = candidate_late & ~tmin_lt & closer;
  reg  wins_reg;

  always @(posedge clk) begin
    wins_reg <= wins_late;
  end

  // Passthrough
  wire [ITEM_W-1:0] item_early;
  wire [ITEM_W-1:0] item_late;

  jrt_tri_delay #(
      .WIDTH(ITEM_W),
      .DEPTH(LATENCY - 1)
  ) u_item_delay (
      .clk   (clk),
      .s_data({s_pass, s_candidate, s_front, s_opaque, s_inst, s_prim, s_v, s_u, s_det, s_t}),
      .m_data(item_early)
  );

  jrt_tri_delay #(
      .WIDTH(ITEM_W),
      .DEPTH(1)
  ) u_item_last (
      .clk   (clk),
      .s_data(item_early),
      .m_data(item_late)
  );

  // Record order of HIT and CAND: T, det, U, V, primitive, instance, front
  assign m_early_valid = valid_reg[LATENCY-2];
  assign m_early_wins = wins_late;
  assign m_early_opaque = item_early[ITEM_OPAQUE];
  assign m_early_record = {item_early[ITEM_FRONT], item_early[ITEM_OPAQUE-1:0]};
  assign m_early_pass = item_early[ITEM_PASS+:PASS_W];

  assign m_valid = valid_reg[LATENCY-1];
  assign m_wins = wins_reg;
  assign m_t = item_late[`JRT_HIT_T];
  assign m_det = item_late[`JRT_HIT_DET];
  assign m_u = item_late[`JRT_HIT_U];
  assign m_v = item_late[`JRT_HIT_V];
  assign m_prim = item_late[`JRT_HIT_PRIM];
  assign m_inst = item_late[`JRT_HIT_INST];
  assign m_opaque = item_late[ITEM_OPAQUE];
  assign m_front = item_late[ITEM_FRONT];
  assign m_candidate = item_late[ITEM_CANDIDATE];
  assign m_pass = item_late[ITEM_PASS+:PASS_W];

endmodule
