// Per-context configuration, state machine, events, error capture and counters.
// jrt_regs decodes and checks every APB write, so a write arriving here is
// always accepted. In one cycle a command acts first, then an AXI error, then
// the end of a drain or reset, each on the state the previous step left.
`include "jrt_defs.vh"

module jrt_ctx_table (
    input clk,
    input rst_n,

    // Accepted register writes
    input                       wr_valid,
    input [     `JRT_CTX_W-1:0] wr_ctx,
    input [                5:0] wr_offset,
    input [`JRT_APB_DATA_W-1:0] wr_data,

    // Completion conditions and events
    input [  `JRT_NUM_CTX-1:0] slots_idle,
    input [  `JRT_NUM_CTX-1:0] mem_idle,
    input [  `JRT_NUM_CTX-1:0] sweep_done,
    input                      err_valid,
    input [    `JRT_CTX_W-1:0] err_ctx,
    input [               1:0] err_kind,
    input                      err_write,
    input [   `JRT_ADDR_W-1:0] err_addr,
    input [  `JRT_NUM_CTX-1:0] rsm_drop,
    input [  `JRT_NUM_CTX-1:0] cnt_rays_done,
    input [  `JRT_NUM_CTX-1:0] cnt_box,
    input [  `JRT_NUM_CTX-1:0] cnt_leaf,
    input [`JRT_NUM_CTX*2-1:0] cnt_esc,
    input [  `JRT_NUM_CTX-1:0] cnt_miss,
    input [  `JRT_NUM_CTX-1:0] cnt_spill,
    input [  `JRT_NUM_CTX-1:0] cnt_fill,
    input [`JRT_NUM_CTX*3-1:0] cnt_anyhit,

    // Configuration toward the other units
    output [     `JRT_NUM_CTX*`JRT_CST_W-1:0] ctx_state,
    output [  `JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] ctx_weight,
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_min,
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_max,
    output [      `JRT_NUM_CTX*`JRT_WAYS-1:0] ctx_waymask,
    output [     `JRT_NUM_CTX*`JRT_CAP_W-1:0] ctx_cap,
    output [    `JRT_NUM_CTX*`JRT_ADDR_W-1:0] ctx_root,
    output [    `JRT_NUM_CTX*`JRT_ADDR_W-1:0] ctx_spill,
    output [                `JRT_NUM_CTX-1:0] sweep_req,

    // Status toward the register read mux
    output [                           `JRT_NUM_CTX*4-1:0] ctx_event,
    output [                           `JRT_NUM_CTX*3-1:0] ctx_err_info,
    output [                 `JRT_NUM_CTX*`JRT_ADDR_W-1:0] ctx_err_addr,
    output [             `JRT_NUM_CTX*`JRT_APB_DATA_W-1:0] ctx_drops,
    output [`JRT_NUM_CTX*`JRT_NUM_CNT*`JRT_APB_DATA_W-1:0] ctx_counters
);

  localparam CTXS = `JRT_NUM_CTX;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  localparam DATA_W = `JRT_APB_DATA_W;
  localparam NUM_CNT = `JRT_NUM_CNT;

  integer                     c;
  integer                     k;

  reg     [   `JRT_CST_W-1:0] state_reg   [        0:CTXS-1];
  reg     [`JRT_WEIGHT_W-1:0] weight_reg  [        0:CTXS-1];
  reg     [        CNT_W-1:0] min_reg     [        0:CTXS-1];
  reg     [        CNT_W-1:0] max_reg     [        0:CTXS-1];
  reg     [    `JRT_WAYS-1:0] waymask_reg [        0:CTXS-1];
  reg     [   `JRT_CAP_W-1:0] cap_reg     [        0:CTXS-1];
  reg     [             47:6] root_reg    [        0:CTXS-1];
  reg     [            47:11] spill_reg   [        0:CTXS-1];
  reg     [              3:0] event_reg   [        0:CTXS-1];
  reg     [              2:0] err_info_reg[        0:CTXS-1];
  reg     [  `JRT_ADDR_W-1:0] err_addr_reg[        0:CTXS-1];
  reg     [       DATA_W-1:0] drops_reg   [        0:CTXS-1];
  reg     [       DATA_W-1:0] count_reg   [0:NUM_CNT*CTXS-1];

  // Counter increments by context, in counter order
  reg     [    3*NUM_CNT-1:0] count_add   [        0:CTXS-1];

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      count_add[c] = {
        cnt_anyhit[3*c+:3],
        {2'd0, cnt_fill[c]},
        {2'd0, cnt_spill[c]},
        {2'd0, cnt_miss[c]},
        {1'b0, cnt_esc[2*c+:2]},
        {2'd0, cnt_leaf[c]},
        {2'd0, cnt_box[c]},
        {2'd0, cnt_rays_done[c]}
      };
    end
  end

  // Counter sums. Only the low three bits add the late events, and their
  // carry selects the upper part or its increment, which depends on the
  // register alone.
  reg [DATA_W-1:0] count_sum [0:NUM_CNT*CTXS-1];
  reg [       3:0] low_sum;
  reg [DATA_W-4:0] high_next;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (k = 0; k < NUM_CNT; k = k + 1) begin
        low_sum = {1'b0, count_reg[NUM_CNT*c+k][2:0]} + {1'b0, count_add[c][3*k+:3]};
        high_next = count_reg[NUM_CNT*c+k][DATA_W-1:3] + 1'b1;
        count_sum[NUM_CNT*c+k] = {
          low_sum[3] ? high_next : count_reg[NUM_CNT*c+k][DATA_W-1:3], low_sum[2:0]
        };
      end
    end
  end

  // Next state by context
  reg [`JRT_CST_W-1:0] after_cmd   [0:CTXS-1];
  reg [`JRT_CST_W-1:0] after_err   [0:CTXS-1];
  reg [`JRT_CST_W-1:0] state_next  [0:CTXS-1];
  reg [      CTXS-1:0] raise_error;
  reg [      CTXS-1:0] drained;
  reg [      CTXS-1:0] reset_done;
  reg [      CTXS-1:0] capture;
  reg [      CTXS-1:0] write_here;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      write_here[c] = wr_valid && wr_ctx == c[`JRT_CTX_W-1:0];

      // Commands, already checked against the state
      after_cmd[c]  = state_reg[c];
      if (write_here[c] && wr_offset == `JRT_CREG_CMD) begin
        case (wr_data)
          `JRT_CMD_ENABLE: after_cmd[c] = `JRT_CST_RUNNING;
          `JRT_CMD_DRAIN:  after_cmd[c] = `JRT_CST_DRAINING;
          default:         after_cmd[c] = `JRT_CST_RESETTING;
        endcase
      end

      // AXI errors
      raise_error[c] = err_valid && err_ctx == c[`JRT_CTX_W-1:0] &&
                       (after_cmd[c] == `JRT_CST_RUNNING || after_cmd[c] == `JRT_CST_DRAINING);
      after_err[c] = raise_error[c] ? `JRT_CST_ERROR : after_cmd[c];
      capture[c] = err_valid && err_ctx == c[`JRT_CTX_W-1:0] && err_info_reg[c][1:0] == `JRT_ERR_NONE &&
                   after_cmd[c] != `JRT_CST_RESETTING && after_cmd[c] != `JRT_CST_DISABLED;

      // Drain and reset completion, only from a state held since the last cycle
      drained[c] = after_err[c] == `JRT_CST_DRAINING && state_reg[c] == `JRT_CST_DRAINING &&
                   slots_idle[c];
      reset_done[c] = after_err[c] == `JRT_CST_RESETTING && state_reg[c] == `JRT_CST_RESETTING &&
                      sweep_done[c];
      state_next[c] = (drained[c] || reset_done[c]) ? `JRT_CST_DISABLED : after_err[c];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state_reg[c]    <= `JRT_CST_DISABLED;
        weight_reg[c]   <= 4'd1;
        min_reg[c]      <= {CNT_W{1'b0}};
        max_reg[c]      <= 9'd256;
        waymask_reg[c]  <= {`JRT_WAYS{1'b1}};
        cap_reg[c]      <= 6'd2;
        root_reg[c]     <= 42'd0;
        spill_reg[c]    <= 37'd0;
        event_reg[c]    <= 4'd0;
        err_info_reg[c] <= 3'd0;
        err_addr_reg[c] <= {`JRT_ADDR_W{1'b0}};
        drops_reg[c]    <= {DATA_W{1'b0}};
      end
      for (k = 0; k < NUM_CNT * CTXS; k = k + 1) begin
        count_reg[k] <= {DATA_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state_reg[c] <= state_next[c];

        // Configuration
        if (write_here[c]) begin
          case (wr_offset)
            `JRT_CREG_ROOT_LO:  root_reg[c][31:6] <= wr_data[31:6];
            `JRT_CREG_ROOT_HI:  root_reg[c][47:32] <= wr_data[15:0];
            `JRT_CREG_SPILL_LO: spill_reg[c][31:11] <= wr_data[31:11];
            `JRT_CREG_SPILL_HI: spill_reg[c][47:32] <= wr_data[15:0];
            `JRT_CREG_WEIGHT:   weight_reg[c] <= wr_data[`JRT_WEIGHT_W-1:0];
            `JRT_CREG_SLOTS: begin
              min_reg[c] <= wr_data[8:0];
              max_reg[c] <= wr_data[24:16];
            end
            `JRT_CREG_WAYMASK:  waymask_reg[c] <= wr_data[`JRT_WAYS-1:0];
            `JRT_CREG_AXICAP:   cap_reg[c] <= wr_data[`JRT_CAP_W-1:0];
            default:            ;
          endcase
        end

        // Events, where a new event wins over a clear in the same cycle
        event_reg[c] <= (event_reg[c] & ~((write_here[c] && wr_offset == `JRT_CREG_EVENT) ?
                                          wr_data[3:0] : 4'd0)) |
                        {reset_done[c], rsm_drop[c], drained[c], raise_error[c]};

        // First error since the last reset
        if (reset_done[c]) begin
          err_info_reg[c] <= 3'd0;
          err_addr_reg[c] <= {`JRT_ADDR_W{1'b0}};
        end else if (capture[c]) begin
          err_info_reg[c] <= {err_write, err_kind};
          err_addr_reg[c] <= err_addr;
        end

        if (rsm_drop[c]) begin
          drops_reg[c] <= drops_reg[c] + 1'b1;
        end

        // Counters restart when the context leaves RESETTING
        for (k = 0; k < NUM_CNT; k = k + 1) begin
          if (reset_done[c]) begin
            count_reg[NUM_CNT*c+k] <= {DATA_W{1'b0}};
          end else begin
            count_reg[NUM_CNT*c+k] <= count_sum[NUM_CNT*c+k];
          end
        end
      end
    end
  end

  // Flat outputs
  genvar gc;
  genvar gk;
  generate
    for (gc = 0; gc < CTXS; gc = gc + 1) begin : g_ctx
      assign ctx_state[gc*`JRT_CST_W+:`JRT_CST_W] = state_reg[gc];
      assign ctx_weight[gc*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] = weight_reg[gc];
      assign ctx_min[gc*CNT_W+:CNT_W] = min_reg[gc];
      assign ctx_max[gc*CNT_W+:CNT_W] = max_reg[gc];
      assign ctx_waymask[gc*`JRT_WAYS+:`JRT_WAYS] = waymask_reg[gc];
      assign ctx_cap[gc*`JRT_CAP_W+:`JRT_CAP_W] = cap_reg[gc];
      assign ctx_root[gc*`JRT_ADDR_W+:`JRT_ADDR_W] = {root_reg[gc], 6'd0};
      assign ctx_spill[gc*`JRT_ADDR_W+:`JRT_ADDR_W] = {spill_reg[gc], 11'd0};
      assign sweep_req[gc] = (state_reg[gc] == `JRT_CST_RESETTING) & slots_idle[gc] & mem_idle[gc];
      assign ctx_event[gc*4+:4] = event_reg[gc];
      assign ctx_err_info[gc*3+:3] = err_info_reg[gc];
      assign ctx_err_addr[gc*`JRT_ADDR_W+:`JRT_ADDR_W] = err_addr_reg[gc];
      assign ctx_drops[gc*DATA_W+:DATA_W] = drops_reg[gc];
      for (gk = 0; gk < NUM_CNT; gk = gk + 1) begin : g_cnt
        assign ctx_counters[(NUM_CNT*gc+gk)*DATA_W+:DATA_W] = count_reg[NUM_CNT*gc+gk];
      end
    end
  endgenerate

endmodule
