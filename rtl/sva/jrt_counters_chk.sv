// Event conservation for jrt_counters. The unit has no clock, so the checker is
// bound to jrt_top and samples the instance's ports on the top-level clock.
`include "jrt_defs.vh"

module jrt_counters_chk (
    input clk,
    input rst_n,

    input                               ar_take,
    input                               ar_mshr,
    input                               aw_take,
    input [         `JRT_NUM_PORTS-1:0] res_valid,
    input [         `JRT_NUM_PORTS-1:0] res_ready,
    input [         `JRT_NUM_PORTS-1:0] res_last,
    input [`JRT_NUM_PORTS*`JRT_RES_W-1:0] res_data,
    input                               setup_esc,
    input                               box_esc,
    input                               leaf_esc,

    input [  `JRT_NUM_CTX-1:0] cnt_miss,
    input [  `JRT_NUM_CTX-1:0] cnt_fill,
    input [  `JRT_NUM_CTX-1:0] cnt_spill,
    input [`JRT_NUM_CTX*3-1:0] cnt_anyhit,
    input [`JRT_NUM_CTX*2-1:0] cnt_esc
);

  localparam RES_W = `JRT_RES_W;

  integer         c;
  integer         port;
  reg     [  7:0] anyhit_total;
  reg     [  7:0] esc_total;
  reg     [  7:0] anyhit_taken;
  reg     [RES_W-1:0] beat;

  always @(*) begin
    anyhit_total = 8'd0;
    esc_total = 8'd0;
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) begin
      anyhit_total = anyhit_total + {5'd0, cnt_anyhit[3*c+:3]};
      esc_total = esc_total + {6'd0, cnt_esc[2*c+:2]};
    end

    anyhit_taken = 8'd0;
    for (port = 0; port < `JRT_NUM_PORTS; port = port + 1) begin
      beat = res_data[RES_W*port+:RES_W];
      if (res_valid[port] && res_ready[port] && !res_last[port] &&
          beat[`JRT_RES0_STATUS] == `JRT_ST_ANYHIT) begin
        anyhit_taken = anyhit_taken + 8'd1;
      end
    end
  end

  // One context per AXI handshake
  miss_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(cnt_miss) == (ar_take && ar_mshr ? 1 : 0));

  fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(cnt_fill) == (ar_take && !ar_mshr ? 1 : 0));

  spill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(cnt_spill) == (aw_take ? 1 : 0));

  // Every ANYHIT first beat taken and every escalation lands in one context
  anyhit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) anyhit_total == anyhit_taken);

  esc_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    esc_total == {7'd0, setup_esc} + {7'd0, box_esc} + {7'd0, leaf_esc});

endmodule

bind jrt_top jrt_counters_chk u_counters_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ar_take     (u_counters.s_ar_valid && u_counters.s_ar_ready),
    .ar_mshr     (u_counters.s_ar_id < `JRT_NUM_MSHR),
    .aw_take     (u_counters.s_aw_valid && u_counters.s_aw_ready),
    .res_valid   (u_counters.s_res_valid),
    .res_ready   (u_counters.s_res_ready),
    .res_last    (u_counters.s_res_last),
    .res_data    (u_counters.s_res_data),
    .setup_esc   (u_counters.s_setup_pick_valid && u_counters.s_setup_pick_ready &&
                  u_counters.s_setup_pick_esc),
    .box_esc     (u_counters.s_box_esc_valid),
    .leaf_esc    (u_counters.s_leaf_esc_valid),
    .cnt_miss    (u_counters.m_cnt_miss),
    .cnt_fill    (u_counters.m_cnt_fill),
    .cnt_spill   (u_counters.m_cnt_spill),
    .cnt_anyhit  (u_counters.m_cnt_anyhit),
    .cnt_esc     (u_counters.m_cnt_esc)
);
