// Final results. Rays that end without commit (errors, overflow and aborts)
// wait in the end queue with their status. Commit's results and the end queue
// take turns into the result unit, with the owner fields and park sequence read
// from the control state.
`include "jrt_defs.vh"

module jrt_finish_ctrl #(
    parameter NUM_END = 6
) (
    input clk,
    input rst_n,

    // Rays ending without commit
    input [              NUM_END-1:0] s_end_valid,
    input [  NUM_END*`JRT_SLOT_W-1:0] s_end_slot,
    input [NUM_END*`JRT_STATUS_W-1:0] s_end_status,

    // Commit's results
    input                      s_res_valid,
    output                     s_res_ready,
    input  [  `JRT_SLOT_W-1:0] s_res_slot,
    input  [`JRT_STATUS_W-1:0] s_res_status,
    input  [             31:0] s_res_t,
    input  [             31:0] s_res_u,
    input  [             31:0] s_res_v,
    input  [             31:0] s_res_prim,
    input  [             31:0] s_res_inst,
    input                      s_res_front,

    // Result unit
    output                     m_com_valid,
    input                      m_com_ready,
    output [  `JRT_SLOT_W-1:0] m_com_slot,
    output [  `JRT_PORT_W-1:0] m_com_port,
    output [`JRT_STATUS_W-1:0] m_com_status,
    output [   `JRT_TAG_W-1:0] m_com_tag,
    output [   `JRT_CTX_W-1:0] m_com_ctx,
    output [   `JRT_SEQ_W-1:0] m_com_seq,
    output                     m_com_front,
    output [    `JRT_FP_W-1:0] m_com_t,
    output [  `JRT_ID32_W-1:0] m_com_prim,
    output [    `JRT_FP_W-1:0] m_com_u,
    output [    `JRT_FP_W-1:0] m_com_v,
    output [  `JRT_ID32_W-1:0] m_com_inst,

    // Owner fields of the result's slot
    output [`JRT_SLOT_W-1:0] m_ctl_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the owner fields and the park sequence are used
    input  [ `JRT_CTL_W-1:0] s_ctl_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Waiting slots, for the checker
    output [`JRT_NUM_SLOTS-1:0] m_end_pending
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam STATUS_W = `JRT_STATUS_W;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;

  integer i;

  // End queue with the status of each waiting slot
  reg [STATUS_W-1:0] status_reg[0:NUM_SLOTS-1];
  wire end_q_valid;
  wire end_q_ready;
  wire [SLOT_W-1:0] end_q_slot;

  always @(posedge clk) begin
    for (i = 0; i < NUM_END; i = i + 1) begin
      if (s_end_valid[i]) begin
        status_reg[s_end_slot[i*SLOT_W+:SLOT_W]] <= s_end_status[i*STATUS_W+:STATUS_W];
      end
    end
  end

  jrt_slot_queue #(
      .NUM_SET(NUM_END)
  ) u_end_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_set_valid(s_end_valid),
      .s_set_slot (s_end_slot),
      .m_valid    (end_q_valid),
      .m_ready    (end_q_ready),
      .m_slot     (end_q_slot),
      .m_pending  (m_end_pending)
  );

  // Commit and the end queue take turns
  reg  favor_end_reg;
  wire pick_end = end_q_valid && (!s_res_valid || favor_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      favor_end_reg <= 1'b0;
    end else if (m_com_valid && m_com_ready) begin
      favor_end_reg <= !pick_end;
    end
  end

  assign end_q_ready   = pick_end && m_com_ready;
  assign s_res_ready   = !pick_end && m_com_ready;

  assign m_com_valid   = s_res_valid || end_q_valid;
  assign m_com_slot    = pick_end ? end_q_slot : s_res_slot;
  assign m_com_status  = pick_end ? status_reg[end_q_slot] : s_res_status;
  assign m_com_front   = !pick_end && s_res_front;
  assign m_com_t       = pick_end ? 32'h0 : s_res_t;
  assign m_com_prim    = pick_end ? 32'h0 : s_res_prim;
  assign m_com_u       = pick_end ? 32'h0 : s_res_u;
  assign m_com_v       = pick_end ? 32'h0 : s_res_v;
  assign m_com_inst    = pick_end ? 32'h0 : s_res_inst;

  assign m_ctl_rd_slot = m_com_slot;
  assign m_com_port    = s_ctl_rd_data[`JRT_CTL_PORT];
  assign m_com_tag     = s_ctl_rd_data[`JRT_CTL_TAG];
  assign m_com_ctx     = s_ctl_rd_data[`JRT_CTL_CTX];
  assign m_com_seq     = s_ctl_rd_data[`JRT_CTL_SEQ];

endmodule
