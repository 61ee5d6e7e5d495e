// Pop step. Rays that need a pop wait in a slot queue, and one per cycle is
// popped with its current culling distance when the stack takes it. The stack answers two cycles
// later: a kept entry becomes the ray's next item and sends it to its box or
// leaf queue, and an empty stack sends it to the finish queue.
`include "jrt_defs.vh"

module jrt_pop_ctrl #(
    parameter NUM_SET = 4
) (
    input clk,
    input rst_n,

    // Rays needing a pop
    input [            NUM_SET-1:0] s_set_valid,
    input [NUM_SET*`JRT_SLOT_W-1:0] s_set_slot,

    // Stack pop
    output                   m_pop_valid,
    input                    m_pop_ready,
    output [`JRT_SLOT_W-1:0] m_pop_slot,
    output [  `JRT_FP_W-1:0] m_pop_cull,
    output [`JRT_SLOT_W-1:0] m_cull_slot,
    input  [  `JRT_FP_W-1:0] s_cull,

    input                        s_res_valid,
    input [     `JRT_SLOT_W-1:0] s_res_slot,
    input                        s_res_found,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entry distance was used by the stack's culling
    input [`JRT_STK_ENTRY_W-1:0] s_res_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input                        s_res_to_world,

    // Next item into the control state
    output                   m_ctl_wr_valid,
    output [`JRT_SLOT_W-1:0] m_ctl_wr_slot,
    output [            6:0] m_ctl_wr_fields,
    output [ `JRT_CTL_W-1:0] m_ctl_wr_data,

    // Where the ray goes next
    output                   m_box_valid,
    output [`JRT_SLOT_W-1:0] m_box_slot,
    output                   m_leaf_valid,
    output [`JRT_SLOT_W-1:0] m_leaf_slot,
    output                   m_fin_valid,
    output [`JRT_SLOT_W-1:0] m_fin_slot,

    // Waiting slots, for the checkers
    output [`JRT_NUM_SLOTS-1:0] m_pending
);

  localparam [6:0] FIELDS_NEXT = 7'b0011000;
  localparam [6:0] FIELDS_SPACE = 7'b0000100;

  wire q_valid;
  wire [`JRT_SLOT_W-1:0] q_slot;

  jrt_slot_queue #(
      .NUM_SET(NUM_SET)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_set_valid(s_set_valid),
      .s_set_slot (s_set_slot),
      .m_valid    (q_valid),
      .m_ready    (m_pop_ready),
      .m_slot     (q_slot),
      .m_pending  (m_pending)
  );

  assign m_cull_slot = q_slot;
  assign m_pop_valid = q_valid;
  assign m_pop_slot  = q_slot;
  assign m_pop_cull  = s_cull;

  // Pop result
  wire [`JRT_CODE_W-1:0] code = s_res_entry[`JRT_STK_CODE];
  wire found = s_res_valid && s_res_found;

  reg [`JRT_CTL_W-1:0] next_data;

  always @(*) begin
    next_data = {`JRT_CTL_W{1'b0}};
    next_data[`JRT_CTL_NEXT_OFFSET] = s_res_entry[`JRT_STK_OFFSET];
    next_data[`JRT_CTL_NEXT_CODE] = code;
  end

  assign m_ctl_wr_valid  = found;
  assign m_ctl_wr_slot   = s_res_slot;
  assign m_ctl_wr_fields = FIELDS_NEXT | (s_res_to_world ? FIELDS_SPACE : 7'b0);
  assign m_ctl_wr_data   = next_data;

  assign m_box_valid     = found && code == `JRT_CODE_NODE;
  assign m_box_slot      = s_res_slot;
  assign m_leaf_valid    = found && code != `JRT_CODE_NODE;
  assign m_leaf_slot     = s_res_slot;
  assign m_fin_valid     = s_res_valid && !s_res_found;
  assign m_fin_slot      = s_res_slot;

endmodule
