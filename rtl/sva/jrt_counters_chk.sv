// Event conservation for jrt_counters. The unit has no clock, so the checker is
// bound to jrt_top and samples the instance's ports on the top-level clock.
`include "jrt_defs.vh"

module jrt_counters_chk (
    input clk,
    input rst_n,

    input                                 ar_take,
    input                                 ar_mshr,
    input                                 aw_take,
    input [           `JRT_NUM_PORTS-1:0] res_valid,
    input [           `JRT_NUM_PORTS-1:0] res_ready,
    input [           `JRT_NUM_PORTS-1:0] res_last,
    input [`JRT_NUM_PORTS*`JRT_RES_W-1:0] res_data,
    input                                 setup_pick_valid,
    input                                 setup_pick_ready,
    input                                 setup_pick_esc,
    input                                 box_esc,
    input                                 leaf_esc,

    input [  `JRT_NUM_CTX-1:0] cnt_miss,
    input [  `JRT_NUM_CTX-1:0] cnt_fill,
    input [  `JRT_NUM_CTX-1:0] cnt_spill,
    input [`JRT_NUM_CTX*3-1:0] cnt_anyhit,
    input [`JRT_NUM_CTX*2-1:0] cnt_esc
);

  localparam RES_W = `JRT_RES_W;

  integer             c;
  integer             port;
  reg     [      4:0] miss_total;
  reg     [      4:0] fill_total;
  reg     [      4:0] spill_total;
  reg     [      7:0] anyhit_total;
  reg     [      7:0] esc_total;
  reg     [      7:0] anyhit_taken;
  reg     [      7:0] esc_taken;
  reg     [RES_W-1:0] beat;

  always @(*) begin
    miss_total = 5'd0;
    fill_total = 5'd0;
    spill_total = 5'd0;
    anyhit_total = 8'd0;
    esc_total = 8'd0;
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) begin
      miss_total = miss_total + {4'd0, cnt_miss[c]};
      fill_total = fill_total + {4'd0, cnt_fill[c]};
      spill_total = spill_total + {4'd0, cnt_spill[c]};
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

    esc_taken = {7'd0, setup_pick_valid && setup_pick_ready && setup_pick_esc} +
        {7'd0, box_esc} + {7'd0, leaf_esc};
  end

  // One context per AXI handshake
  miss_once :
  assert property (@(posedge clk) disable iff (!rst_n) miss_total == {4'd0, ar_take && ar_mshr});

  fill_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_total == {4'd0, ar_take && !ar_mshr});

  spill_once :
  assert property (@(posedge clk) disable iff (!rst_n) spill_total == {4'd0, aw_take});

  // Every ANYHIT first beat taken and every escalation lands in one context
  anyhit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) anyhit_total == anyhit_taken);

  esc_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) esc_total == esc_taken);

endmodule

bind jrt_top jrt_counters_chk u_counters_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ar_take(u_counters.s_ar_valid && u_counters.s_ar_ready),
    .ar_mshr(u_counters.s_ar_id < `JRT_NUM_MSHR),
    .aw_take(u_counters.s_aw_valid && u_counters.s_aw_ready),
    .res_valid(u_counters.s_res_valid),
    .res_ready(u_counters.s_res_ready),
    .res_last(u_counters.s_res_last),
    .res_data(u_counters.s_res_data),
    .setup_pick_valid(u_counters.s_setup_pick_valid),
    .setup_pick_ready(u_counters.s_setup_pick_ready),
    .setup_pick_esc(u_counters.s_setup_pick_esc),
    .box_esc(u_counters.s_box_esc_valid),
    .leaf_esc(u_counters.s_leaf_esc_valid),
    .cnt_miss(u_counters.m_cnt_miss),
    .cnt_fill(u_counters.m_cnt_fill),
    .cnt_spill(u_counters.m_cnt_spill),
    .cnt_anyhit(u_counters.m_cnt_anyhit),
    .cnt_esc(u_counters.m_cnt_esc)
);
