// Pop step and the next-item fields it writes, wired as in jrt_top, for the
// consumer proof of mutant M18. With IDLE set, the stack entry is replaced by
// s_idle_entry whenever the pop found nothing.
`include "jrt_defs.vh"

module jrt_pop_next #(
    parameter IDLE = 0
) (
    input clk,
    input rst_n,

    // Pop step
    input  [                     4:0] s_set_valid,
    input  [      5*`JRT_SLOT_W-1:0] s_set_slot,
    output                            m_pop_valid,
    input                             m_pop_ready,
    output [        `JRT_SLOT_W-1:0] m_pop_slot,
    output [          `JRT_FP_W-1:0] m_pop_cull,
    output [        `JRT_SLOT_W-1:0] m_cull_slot,
    input  [          `JRT_FP_W-1:0] s_cull,
    input                             s_res_valid,
    input  [        `JRT_SLOT_W-1:0] s_res_slot,
    input                             s_res_found,
    input  [   `JRT_STK_ENTRY_W-1:0] s_res_entry,
    input  [   `JRT_STK_ENTRY_W-1:0] s_idle_entry,
    input                             s_res_to_world,
    output                            m_ctl_wr_valid,
    output [        `JRT_SLOT_W-1:0] m_ctl_wr_slot,
    output [                     6:0] m_ctl_wr_fields,
    output [         `JRT_CTL_W-1:0] m_ctl_wr_other,
    output                            m_box_valid,
    output [        `JRT_SLOT_W-1:0] m_box_slot,
    output                            m_leaf_valid,
    output [        `JRT_SLOT_W-1:0] m_leaf_slot,
    output                            m_fin_valid,
    output [        `JRT_SLOT_W-1:0] m_fin_slot,
    output [     `JRT_NUM_SLOTS-1:0] m_pending,

    // Other next-item writers (instance, box and admission lanes)
    input  [                     2:0] s_lane_valid,
    input  [      3*`JRT_SLOT_W-1:0] s_lane_slot,
    input  [    3*`JRT_OFFSET_W-1:0] s_lane_offset,
    input  [      3*`JRT_CODE_W-1:0] s_lane_code,

    // Field reads
    input  [      2*`JRT_SLOT_W-1:0] s_offset_rd_slot,
    output [    2*`JRT_OFFSET_W-1:0] m_offset_rd_data,
    input  [        `JRT_SLOT_W-1:0] s_code_rd_slot,
    output [        `JRT_CODE_W-1:0] m_code_rd_data
);

  localparam FIELD_NEXT = 3;

  wire [`JRT_STK_ENTRY_W-1:0] entry = (IDLE != 0 && !s_res_found) ? s_idle_entry : s_res_entry;
  wire [`JRT_CTL_W-1:0] ctl_data;

  jrt_pop_ctrl #(
      .NUM_SET(5)
  ) u_pop_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_set_valid    (s_set_valid),
      .s_set_slot     (s_set_slot),
      .m_pop_valid    (m_pop_valid),
      .m_pop_ready    (m_pop_ready),
      .m_pop_slot     (m_pop_slot),
      .m_pop_cull     (m_pop_cull),
      .m_cull_slot    (m_cull_slot),
      .s_cull         (s_cull),
      .s_res_valid    (s_res_valid),
      .s_res_slot     (s_res_slot),
      .s_res_found    (s_res_found),
      .s_res_entry    (entry),
      .s_res_to_world (s_res_to_world),
      .m_ctl_wr_valid (m_ctl_wr_valid),
      .m_ctl_wr_slot  (m_ctl_wr_slot),
      .m_ctl_wr_fields(m_ctl_wr_fields),
      .m_ctl_wr_data  (ctl_data),
      .m_box_valid    (m_box_valid),
      .m_box_slot     (m_box_slot),
      .m_leaf_valid   (m_leaf_valid),
      .m_leaf_slot    (m_leaf_slot),
      .m_fin_valid    (m_fin_valid),
      .m_fin_slot     (m_fin_slot),
      .m_pending      (m_pending)
  );

  // The next-item bits leave only through the two fields below, and jrt_top
  // takes the space and leaf bits for its other lanes
  reg [`JRT_CTL_W-1:0] other_data;

  always @(*) begin
    other_data = ctl_data;
    other_data[`JRT_CTL_NEXT_OFFSET] = {`JRT_OFFSET_W{1'b0}};
    other_data[`JRT_CTL_NEXT_CODE] = {`JRT_CODE_W{1'b0}};
  end

  assign m_ctl_wr_other = other_data;

  // Next-item lanes, pop on lane 2 as in jrt_top
  wire [3:0] next_valid = {
    s_lane_valid[2], m_ctl_wr_valid && m_ctl_wr_fields[FIELD_NEXT], s_lane_valid[1:0]
  };
  wire [4*`JRT_SLOT_W-1:0] next_slot = {
    s_lane_slot[2*`JRT_SLOT_W+:`JRT_SLOT_W], m_ctl_wr_slot, s_lane_slot[0+:2*`JRT_SLOT_W]
  };
  wire [4*`JRT_OFFSET_W-1:0] next_offset = {
    s_lane_offset[2*`JRT_OFFSET_W+:`JRT_OFFSET_W],
    ctl_data[`JRT_CTL_NEXT_OFFSET],
    s_lane_offset[0+:2*`JRT_OFFSET_W]
  };
  wire [4*`JRT_CODE_W-1:0] next_code = {
    s_lane_code[2*`JRT_CODE_W+:`JRT_CODE_W], ctl_data[`JRT_CTL_NEXT_CODE], s_lane_code[0+:2*`JRT_CODE_W]
  };

  jrt_ray_field #(
      .WIDTH (`JRT_OFFSET_W),
      .NUM_WR(4),
      .NUM_RD(2),
      .RESET (0)
  ) u_offset (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(next_valid),
      .s_wr_slot (next_slot),
      .s_wr_data (next_offset),
      .s_rd_slot (s_offset_rd_slot),
      .m_rd_data (m_offset_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_CODE_W),
      .NUM_WR(4),
      .NUM_RD(1),
      .RESET (0)
  ) u_code (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(next_valid),
      .s_wr_slot (next_slot),
      .s_wr_data (next_code),
      .s_rd_slot (s_code_rd_slot),
      .m_rd_data (m_code_rd_data)
  );

endmodule
