`include "jrt_defs.vh"

// Handshake, dispatch and engine occupancy checks for jrt_div_pool
module jrt_div_pool_chk #(
    parameter ENGINES = 6,
    parameter TAG_W   = 12,
    parameter LATENCY = 8,
    parameter STEPS   = 6
) (
    input               clk,
    input               rst_n,
    input               s_setup_valid,
    input               s_setup_ready,
    input [       31:0] s_setup_a,
    input [       31:0] s_setup_b,
    input [  TAG_W-1:0] s_setup_tag,
    input               s_commit_valid,
    input               s_commit_ready,
    input [       31:0] s_commit_a,
    input [       31:0] s_commit_b,
    input [  TAG_W-1:0] s_commit_tag,
    input               m_setup_valid,
    input               m_commit_valid,
    input [ENGINES-1:0] m_busy,
    input [ENGINES-1:0] engine_ready,
    input [ENGINES-1:0] engine_start,
    input [ENGINES-1:0] engine_valid,
    input               prefer_commit_reg
);

  wire setup_fire = s_setup_valid && s_setup_ready;
  wire commit_fire = s_commit_valid && s_commit_ready;

  // Requesters hold a request until it is taken
  setup_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_setup_valid && !s_setup_ready |=>
      s_setup_valid && $stable(
      s_setup_a
  ) && $stable(
      s_setup_b
  ) && $stable(
      s_setup_tag
  ));

  commit_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_commit_valid && !s_commit_ready |=>
      s_commit_valid && $stable(
      s_commit_a
  ) && $stable(
      s_commit_b
  ) && $stable(
      s_commit_tag
  ));

  // Closed in reset and in the cycle that leaves it
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_setup_ready && !s_commit_ready);

  ready_low_leaving_reset :
  assert property (@(posedge clk) !$past(rst_n) |-> !s_setup_ready && !s_commit_ready);

  // One request per cycle, to one free engine
  single_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !(setup_fire && commit_fire));

  dispatch_matches_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (|engine_start) == (setup_fire || commit_fire));

  dispatch_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_start));

  dispatch_to_free_engine :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_start & ~engine_ready) == '0);

  ready_only_with_free_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_setup_ready || s_commit_ready) |-> (engine_ready != '0));

  // Round robin when both ask
  round_robin_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_setup_valid && s_commit_valid && (setup_fire || commit_fire) |->
      commit_fire == prefer_commit_reg);

  // Never two results in one cycle
  one_result_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_valid));

  results_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_setup_valid && m_commit_valid));

  // Per-engine busy bookkeeping and fixed latency
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      busy_for_steps :
      assert property (@(posedge clk) disable iff (!rst_n)
        engine_start[engine] |=> m_busy[engine] [* STEPS]);

      free_only_at_last_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        engine_start[engine] |=> !engine_ready[engine] [* (STEPS - 1)] ##1 engine_ready[engine]);

      idle_is_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        !m_busy[engine] |-> engine_ready[engine]);

      result_after_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
        engine_start[engine] |-> ##LATENCY engine_valid[engine]);

      // Start history in place of a long $past
      logic [LATENCY-1:0] start_history;

      always_ff @(posedge clk) begin
        start_history <= {start_history[LATENCY-2:0], engine_start[engine] && rst_n};
      end

      result_only_when_started :
      assert property (@(posedge clk) disable iff (!rst_n)
        engine_valid[engine] |-> start_history[LATENCY-1]);
    end
  endgenerate

endmodule

bind jrt_div_pool jrt_div_pool_chk #(
    .ENGINES(`JRT_DIV_ENGINES),
    .TAG_W  (`JRT_DIV_TAG_W)
) u_div_pool_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_setup_valid    (s_setup_valid),
    .s_setup_ready    (s_setup_ready),
    .s_setup_a        (s_setup_a),
    .s_setup_b        (s_setup_b),
    .s_setup_tag      (s_setup_tag),
    .s_commit_valid   (s_commit_valid),
    .s_commit_ready   (s_commit_ready),
    .s_commit_a       (s_commit_a),
    .s_commit_b       (s_commit_b),
    .s_commit_tag     (s_commit_tag),
    .m_setup_valid    (m_setup_valid),
    .m_commit_valid   (m_commit_valid),
    .m_busy           (m_busy),
    .engine_ready     (engine_ready),
    .engine_start     (engine_start),
    .engine_valid     (engine_valid),
    .prefer_commit_reg(prefer_commit_reg)
);
