// Slot ownership at the top level: a held slot waits in at most one queue or
// parked state, and a slot is handed out, queued or picked only while it is held
`include "jrt_defs.vh"

module jrt_top_chk (
    input                      clk,
    input                      rst_n,
    input                      adm_take,
    input [   `JRT_SLOT_W-1:0] adm_slot,
    input                      free_valid,
    input [   `JRT_SLOT_W-1:0] free_slot,
    input [`JRT_NUM_SLOTS-1:0] box_q_pending,
    input [`JRT_NUM_SLOTS-1:0] leaf_q_pending,
    input [`JRT_NUM_SLOTS-1:0] pop_pending,
    input [`JRT_NUM_SLOTS-1:0] fin_pending,
    input [`JRT_NUM_SLOTS-1:0] end_pending,
    input [`JRT_NUM_SLOTS-1:0] parked,
    input [`JRT_NUM_SLOTS-1:0] rsm_pending,
    input                      box_pick_valid,
    input [   `JRT_SLOT_W-1:0] box_pick_slot,
    input                      leaf_pick_valid,
    input                      leaf_pick_ready,
    input [   `JRT_SLOT_W-1:0] leaf_pick_slot,
    input                      setup_pick_valid,
    input                      setup_pick_ready,
    input [   `JRT_SLOT_W-1:0] setup_pick_slot,
    input                      com_valid,
    input                      com_ready,
    input [   `JRT_SLOT_W-1:0] com_slot
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;

  // Shadow of the held slots, from admission to release
  reg [NUM_SLOTS-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (free_valid) held_reg[free_slot] <= 1'b0;
      if (adm_take) held_reg[adm_slot] <= 1'b1;
    end
  end

  wire [NUM_SLOTS-1:0] queued = box_q_pending | leaf_q_pending | pop_pending | fin_pending |
                                end_pending | parked | rsm_pending;
  wire [NUM_SLOTS-1:0] twice =
      (box_q_pending & (leaf_q_pending | pop_pending | fin_pending | end_pending | parked |
                        rsm_pending)) |
      (leaf_q_pending & (pop_pending | fin_pending | end_pending | parked | rsm_pending)) |
      (pop_pending & (fin_pending | end_pending | parked | rsm_pending)) |
      (fin_pending & (end_pending | parked | rsm_pending)) |
      (end_pending & (parked | rsm_pending)) | (parked & rsm_pending);

  // Per slot one-hot owner: never in two queues at once
  queue_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) twice == {NUM_SLOTS{1'b0}});

  queued_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & ~held_reg) == {NUM_SLOTS{1'b0}});

  admit_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) adm_take |-> !held_reg[adm_slot]);

  release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> held_reg[free_slot] && !queued[free_slot]);

  // A picked ray leaves its list and is in no queue
  box_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    box_pick_valid |-> held_reg[box_pick_slot] && !queued[box_pick_slot]);

  leaf_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_pick_valid && leaf_pick_ready |-> held_reg[leaf_pick_slot] && !queued[leaf_pick_slot]);

  setup_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_pick_valid && setup_pick_ready |-> held_reg[setup_pick_slot] && !queued[setup_pick_slot]);

  result_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    com_valid && com_ready |-> held_reg[com_slot]);

endmodule

bind jrt_top jrt_top_chk u_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .adm_take        (adm_take),
    .adm_slot        (adm_slot),
    .free_valid      (free_valid),
    .free_slot       (free_slot),
    .box_q_pending   (box_q_pending),
    .leaf_q_pending  (leaf_q_pending),
    .pop_pending     (pop_pending),
    .fin_pending     (fin_pending),
    .end_pending     (end_pending),
    .parked          (parked),
    .rsm_pending     (rsm_pending),
    .box_pick_valid  (box_pick_valid && box_pick_ready),
    .box_pick_slot   (box_pick_slot),
    .leaf_pick_valid (leaf_pick_valid),
    .leaf_pick_ready (leaf_pick_ready),
    .leaf_pick_slot  (leaf_pick_slot),
    .setup_pick_valid(setup_pick_valid),
    .setup_pick_ready(setup_pick_ready),
    .setup_pick_slot (setup_pick_slot),
    .com_valid       (com_valid),
    .com_ready       (com_ready),
    .com_slot        (com_slot)
);
