// Parked rays and resumes: a ray parks only when it is not parked, a matched
// resume leaves the parked state in the cycle it is taken, and the resume
// queue takes every match
`include "jrt_defs.vh"

module jrt_resume_ctrl_chk (
    input                      clk,
    input                      rst_n,
    input                      port_hold,
    input                      s_parked_valid,
    input [   `JRT_SLOT_W-1:0] s_parked_slot,
    input                      resume,
    input [   `JRT_SLOT_W-1:0] r_slot,
    input                      abort,
    input [   `JRT_SLOT_W-1:0] doomed_slot,
    input [`JRT_NUM_SLOTS-1:0] parked_reg,
    input [`JRT_NUM_SLOTS-1:0] pending_reg,
    input                      queue_room,
    input                      s_resume_ready
);

  park_unparked :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_parked_valid |-> !parked_reg[s_parked_slot]);

  resume_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) resume |=> !parked_reg[$past(r_slot)]);

  abort_parked :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> parked_reg[doomed_slot]);

  abort_not_resumed :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !resume);

  queue_takes_match :
  assert property (@(posedge clk) disable iff (!rst_n) resume |-> queue_room && !pending_reg[r_slot]);

  ready_after_reset :
  assert property (@(posedge clk) !rst_n |-> !s_resume_ready);

  port_hold_is_reset :
  assert property (@(posedge clk) port_hold == !rst_n);

endmodule

bind jrt_resume_ctrl jrt_resume_ctrl_chk u_resume_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_hold     (port_hold),
    .s_parked_valid(s_parked_valid),
    .s_parked_slot (s_parked_slot),
    .resume        (resume),
    .r_slot        (r_slot),
    .abort         (abort),
    .doomed_slot   (doomed_slot),
    .parked_reg    (parked_reg),
    .pending_reg   (pending_reg),
    .queue_room    (queue_room),
    .s_resume_ready(s_resume_ready)
);
