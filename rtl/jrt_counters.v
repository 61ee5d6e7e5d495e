// Per-context counter events for the register block, decoded from the AXI
// address handshakes, the result ports and the three schedulers' escalations.
// The unit is combinational. The ready inputs arrive late and feed the counter
// adders in the same cycle, so each handshake's context is decoded once and the
// ANYHIT records are counted as a popcount of per-port match bits.
`include "jrt_defs.vh"

module jrt_counters (
    // AXI read and write address handshakes
    input                       s_ar_valid,
    input                       s_ar_ready,
    input [  `JRT_AXI_ID_W-1:0] s_ar_id,
    input [`JRT_AXI_USER_W-1:0] s_ar_user,
    input                       s_aw_valid,
    input                       s_aw_ready,
    input [`JRT_AXI_USER_W-1:0] s_aw_user,

    // Result ports, first beats only
    input [           `JRT_NUM_PORTS-1:0] s_res_valid,
    input [           `JRT_NUM_PORTS-1:0] s_res_ready,
    input [           `JRT_NUM_PORTS-1:0] s_res_last,
    input [`JRT_NUM_PORTS*`JRT_RES_W-1:0] s_res_data,

    // Scheduler escalations
    input                  s_setup_pick_valid,
    input                  s_setup_pick_ready,
    input                  s_setup_pick_esc,
    input [`JRT_CTX_W-1:0] s_setup_pick_ctx,
    input                  s_box_esc_valid,
    input [`JRT_CTX_W-1:0] s_box_esc_ctx,
    input                  s_leaf_esc_valid,
    input [`JRT_CTX_W-1:0] s_leaf_esc_ctx,

    // Counter pulses per context
    output reg [  `JRT_NUM_CTX-1:0] m_cnt_miss,
    output reg [  `JRT_NUM_CTX-1:0] m_cnt_fill,
    output reg [  `JRT_NUM_CTX-1:0] m_cnt_spill,
    output reg [`JRT_NUM_CTX*3-1:0] m_cnt_anyhit,
    output reg [`JRT_NUM_CTX*2-1:0] m_cnt_esc
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam NUM_PORTS = `JRT_NUM_PORTS;
  localparam CTX_W = `JRT_CTX_W;
  localparam RES_W = `JRT_RES_W;

  integer i;
  integer port;

  wire ar_take = s_ar_valid && s_ar_ready;
  wire aw_take = s_aw_valid && s_aw_ready;
  wire ar_mshr = s_ar_id < `JRT_NUM_MSHR;
  wire setup_esc = s_setup_pick_valid && s_setup_pick_ready && s_setup_pick_esc;

  /* verilator lint_off UNUSEDSIGNAL */
  reg [RES_W-1:0] res_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NUM_CTX-1:0] ar_ctx;
  reg [NUM_CTX-1:0] aw_ctx;
  reg [NUM_PORTS-1:0] res_anyhit;
  reg [NUM_PORTS*NUM_CTX-1:0] res_match;

  // Memory and result events
  always @(*) begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      res_beat = s_res_data[RES_W*port+:RES_W];
      res_anyhit[port] = s_res_valid[port] && !s_res_last[port] &&
                         res_beat[`JRT_RES0_STATUS] == `JRT_ST_ANYHIT;
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        res_match[NUM_CTX*port+i] = res_anyhit[port] &&
            res_beat[`JRT_RES0_CTX] == i[CTX_W-1:0] && s_res_ready[port];
      end
    end

    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ar_ctx[i] = s_ar_user == i[CTX_W-1:0];
      aw_ctx[i] = s_aw_user == i[CTX_W-1:0];
      m_cnt_miss[i] = ar_take && ar_mshr && ar_ctx[i];
      m_cnt_fill[i] = ar_take && !ar_mshr && ar_ctx[i];
      m_cnt_spill[i] = aw_take && aw_ctx[i];
      m_cnt_anyhit[3*i+:3] = ({2'd0, res_match[i]} + {2'd0, res_match[NUM_CTX+i]}) +
                             ({2'd0, res_match[2*NUM_CTX+i]} + {2'd0, res_match[3*NUM_CTX+i]});
    end
  end

  // Escalations of the three schedulers
  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      m_cnt_esc[2*i+:2] =
          {1'b0, setup_esc && s_setup_pick_ctx == i[CTX_W-1:0]} +
          {1'b0, s_box_esc_valid && s_box_esc_ctx == i[CTX_W-1:0]} +
          {1'b0, s_leaf_esc_valid && s_leaf_esc_ctx == i[CTX_W-1:0]};
    end
  end

endmodule
