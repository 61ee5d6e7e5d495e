`include "jrt_defs.vh"

// Shared divider pool for ray setup and hit commit
//
// Up to one divide is accepted per cycle, round-robin between the two
// requesters when both are valid, and goes to the lowest-numbered engine that
// can take it. Every engine has the same fixed latency and at most one
// dispatch happens per cycle, so at most one result leaves the pool per cycle
// and the result ports need no ready.
module jrt_div_pool (
    input                         clk,
    input                         rst_n,
    input                         s_setup_valid,
    output                        s_setup_ready,
    input  [                31:0] s_setup_a,
    input  [                31:0] s_setup_b,
    input  [  `JRT_DIV_TAG_W-1:0] s_setup_tag,
    output                        m_setup_valid,
    output [                31:0] m_setup_q,
    output [  `JRT_DIV_TAG_W-1:0] m_setup_tag,
    input                         s_commit_valid,
    output                        s_commit_ready,
    input  [                31:0] s_commit_a,
    input  [                31:0] s_commit_b,
    input  [  `JRT_DIV_TAG_W-1:0] s_commit_tag,
    output                        m_commit_valid,
    output [                31:0] m_commit_q,
    output [  `JRT_DIV_TAG_W-1:0] m_commit_tag,
    output [`JRT_DIV_ENGINES-1:0] m_busy
);

  localparam ENGINES = `JRT_DIV_ENGINES;
  localparam TAG_W = `JRT_DIV_TAG_W;
  localparam ENGINE_TAG_W = TAG_W + 1;

  // Ports stay closed in reset and in the cycle that leaves it
  reg alive_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg <= 1'b0;
    end else begin
      alive_reg <= 1'b1;
    end
  end

  // Arbitration
  reg                prefer_commit_reg;
  wire [ENGINES-1:0] engine_ready;
  wire               engine_free = |engine_ready;
  wire               accepting = rst_n & alive_reg & engine_free;

  assign s_setup_ready  = accepting & (~s_commit_valid | ~prefer_commit_reg);
  assign s_commit_ready = accepting & (~s_setup_valid | prefer_commit_reg);

  wire setup_fire = s_setup_valid & s_setup_ready;
  wire commit_fire = s_commit_valid & s_commit_ready;
  wire dispatch = setup_fire | commit_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_commit_reg <= 1'b0;
    end else if (dispatch) begin
      prefer_commit_reg <= setup_fire;
    end
  end

  // Lowest free engine
  wire [ENGINES-1:0] engine_pick = engine_ready & ~(engine_ready -{{(ENGINES - 1) {1'b0}}, 1'b1});
  wire [ENGINES-1:0] engine_start = engine_pick & {ENGINES{dispatch}};

  wire [31:0] request_a = commit_fire ? s_commit_a : s_setup_a;
  wire [31:0] request_b = commit_fire ? s_commit_b : s_setup_b;
  wire [ENGINE_TAG_W-1:0] request_tag = commit_fire ? {1'b1, s_commit_tag} : {1'b0, s_setup_tag};

  // Engines
  wire [ENGINES-1:0] engine_valid;
  wire [ENGINES*32-1:0] engine_q;
  wire [ENGINES*ENGINE_TAG_W-1:0] engine_tag;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      jrt_div_engine #(
          .TAG_W(ENGINE_TAG_W)
      ) u_engine (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(engine_start[engine]),
          .s_ready(engine_ready[engine]),
          .s_a    (request_a),
          .s_b    (request_b),
          .s_tag  (request_tag),
          .m_valid(engine_valid[engine]),
          .m_q    (engine_q[engine*32+:32]),
          .m_tag  (engine_tag[engine*ENGINE_TAG_W+:ENGINE_TAG_W]),
          .m_busy (m_busy[engine])
      );
    end
  endgenerate

  // Result merge, at most one engine valid per cycle
  reg [31:0] result_q;
  reg [ENGINE_TAG_W-1:0] result_tag;
  integer index;

  always @(*) begin
    result_q   = 32'd0;
    result_tag = {ENGINE_TAG_W{1'b0}};
    for (index = 0; index < ENGINES; index = index + 1) begin
      result_q = result_q | (engine_q[index*32+:32] & {32{engine_valid[index]}});
      result_tag = result_tag |
                   (engine_tag[index*ENGINE_TAG_W+:ENGINE_TAG_W] & {ENGINE_TAG_W{engine_valid[index]}});
    end
  end

  wire result_valid = |engine_valid;
  wire result_commit = result_tag[TAG_W];

  assign m_setup_valid  = result_valid & ~result_commit;
  assign m_setup_q      = result_q;
  assign m_setup_tag    = result_tag[TAG_W-1:0];
  assign m_commit_valid = result_valid & result_commit;
  assign m_commit_q     = result_q;
  assign m_commit_tag   = result_tag[TAG_W-1:0];

endmodule
