// Setup issue: world queue room, the order of the two paths and the setup hand-off
`include "jrt_defs.vh"

module jrt_setup_ctrl_chk (
    input                      clk,
    input                      rst_n,
    input [               2:0] credit_reg,
    input                      m_req_valid,
    input                      m_req_ready,
    input                      s_req_valid,
    input                      m_setup_valid,
    input                      m_setup_ready,
    input                      m_box_wr_valid,
    input                      m_enq_valid,
    input                      m_enq_ready,
    input                      s_obj_valid,
    input                      s_obj_ready,
    input                      s_obj_enter,
    input [               2:0] obj_count_reg,
    input                      world_valid,
    input                      world_ready,
    input                      world_first_reg,
    input                      obj_first_reg,
    input                      world_older_reg,
    input                      world_escalated_reg,
    input                      s_pick_ready,
    input                      m_charge_valid,
    input                      m_box_wr_object,
    input [`JRT_ESC_AGE_W-1:0] s_esc_age
);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= 3'd4);

  req_data_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid |-> $past(
      m_req_valid && m_req_ready
  ));

  setup_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_setup_valid && !m_setup_ready |=> m_setup_valid);

  // The age queue follows the object-space queue of the instance step
  object_ages_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_obj_valid == (obj_count_reg != 3'd0) && obj_count_reg <= 3'd4);

  object_enter_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_obj_enter |-> obj_count_reg != 3'd4 || (s_obj_valid && s_obj_ready));

  // A world ray passes a waiting object-space ray only when escalated
  world_passes_only_escalated :
  assert property (@(posedge clk) disable iff (!rst_n)
    world_valid && world_ready && s_obj_valid |-> world_first_reg);

  // With room, a pick waits only for an escalated object-space head, or for
  // an escalation while a list head is older than the object-space head
  pick_held_only_for_object :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_reg != 3'd0 && !s_pick_ready |-> obj_first_reg || (world_older_reg && !world_escalated_reg));

  escalations_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(world_first_reg && obj_first_reg));

  // Every object-space setup is charged once, as it is written back
  object_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_charge_valid == (m_box_wr_valid && m_box_wr_object));

  // Records are written exactly when the ray joins its box list
  records_with_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_box_wr_valid == (m_enq_valid && m_enq_ready));

  // Wait bound of the setup order proof for the object-space head, counted
  // in the cycles in which setup would take an entry, from the cycle the ray
  // became the head. Every ray older than it goes first once it has waited
  // the escalation age, and the world queue's picks before it.
  localparam WAIT_W = 12;
  localparam WORLD_DEPTH = 4;

  wire [WAIT_W-1:0] obj_bound = {{(WAIT_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age} +
      `JRT_NUM_SLOTS + WORLD_DEPTH + 4;
  reg [WAIT_W-1:0] obj_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !s_obj_valid || s_obj_ready) begin
      obj_wait_reg <= {WAIT_W{1'b0}};
    end else if (m_setup_ready && obj_wait_reg < obj_bound) begin
      obj_wait_reg <= obj_wait_reg + 1'b1;
    end
  end

  object_head_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) obj_wait_reg < obj_bound);

endmodule

bind jrt_setup_ctrl jrt_setup_ctrl_chk u_setup_ctrl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .credit_reg         (credit_reg),
    .m_req_valid        (m_req_valid),
    .m_req_ready        (m_req_ready),
    .s_req_valid        (s_req_valid),
    .m_setup_valid      (m_setup_valid),
    .m_setup_ready      (m_setup_ready),
    .m_box_wr_valid     (m_box_wr_valid),
    .m_enq_valid        (m_enq_valid),
    .m_enq_ready        (m_enq_ready),
    .s_obj_valid        (s_obj_valid),
    .s_obj_ready        (s_obj_ready),
    .s_obj_enter        (s_obj_enter),
    .obj_count_reg      (obj_count_reg),
    .world_valid        (world_valid),
    .world_ready        (world_ready),
    .world_first_reg    (world_first_reg),
    .obj_first_reg      (obj_first_reg),
    .world_older_reg    (world_older_reg),
    .world_escalated_reg(world_escalated_reg),
    .s_pick_ready       (s_pick_ready),
    .m_charge_valid     (m_charge_valid),
    .m_box_wr_object    (m_box_wr_object),
    .s_esc_age          (s_esc_age)
);
