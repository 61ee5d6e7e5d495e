// Ready-to-issue wait of every ray in the setup, box and leaf families
`include "jrt_defs.vh"

module jrt_wait_chk (
    input clk,
    input rst_n,

    // Setup family
    input                   setup_enter_valid,
    input [`JRT_SLOT_W-1:0] setup_enter_slot,
    input                   setup_issue_valid,
    input [`JRT_SLOT_W-1:0] setup_issue_slot,
    input                   setup_issue_escalated,
    input                   setup_obj_enter_valid,
    input [`JRT_SLOT_W-1:0] setup_obj_enter_slot,
    input                   setup_obj_issue_valid,
    input [`JRT_SLOT_W-1:0] setup_obj_issue_slot,

    // Box family
    input                   box_prio_valid,
    input [`JRT_SLOT_W-1:0] box_prio_slot,
    input                   box_setup_valid,
    input [`JRT_SLOT_W-1:0] box_setup_slot,
    input                   box_replay_valid,
    input                   box_pop_valid,
    input [`JRT_SLOT_W-1:0] box_pop_slot,
    input                   box_retry_valid,
    input [`JRT_SLOT_W-1:0] box_retry_slot,
    input                   box_reissue_valid,
    input                   box_issue_valid,
    input [`JRT_SLOT_W-1:0] box_issue_slot,
    input                   box_issue_escalated,
    input                   box_issue_deep,
    input                   box_look_valid,
    input                   box_look_reissue,
    input [`JRT_SLOT_W-1:0] box_look_slot,

    // Leaf family
    input                   leaf_prio_valid,
    input [`JRT_SLOT_W-1:0] leaf_prio_slot,
    input                   leaf_box_valid,
    input [`JRT_SLOT_W-1:0] leaf_box_slot,
    input                   leaf_replay_valid,
    input                   leaf_pop_valid,
    input [`JRT_SLOT_W-1:0] leaf_pop_slot,
    input                   leaf_retry_valid,
    input [`JRT_SLOT_W-1:0] leaf_retry_slot,
    input                   leaf_reissue_valid,
    input                   leaf_issue_valid,
    input [`JRT_SLOT_W-1:0] leaf_issue_slot,
    input                   leaf_issue_escalated,
    input                   leaf_look_valid,
    input                   leaf_look_reissue,
    input [`JRT_SLOT_W-1:0] leaf_look_slot,
    input                   leaf_hold_valid,
    input [`JRT_SLOT_W-1:0] leaf_hold_slot,
    input                   leaf_hold_issue_valid,
    input [`JRT_SLOT_W-1:0] leaf_hold_issue_slot,

    // Replay from the node cache, shared by box and leaf
    input [`JRT_SLOT_W-1:0] replay_slot,

    // Context of each slot, deep slots and contexts held by their own AXI cap
    input                      admit_valid,
    input [   `JRT_SLOT_W-1:0] admit_slot,
    input [    `JRT_CTX_W-1:0] admit_ctx,
    input [`JRT_NUM_SLOTS-1:0] deep_slots,
    input [  `JRT_NUM_CTX-1:0] deep_capped
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam NUM_LISTS = 3;
  localparam SETUP = 0;
  localparam BOX = 1;
  localparam LEAF = 2;
  localparam [31:0] WAIT_BOUND = 32'd511;

  // A reissued chained ray is timed to its lookup, which comes this many
  // cycles after the cycle in which it took the issue slot
  localparam [31:0] REISSUE_DELAY = 32'd3;

  integer i;
  integer list;

  reg report_only;
  reg [31:0] cycle_reg;
  reg [31:0] start_reg[0:NUM_LISTS*NUM_SLOTS-1];
  reg [NUM_LISTS*NUM_SLOTS-1:0] timed_reg;
  reg [NUM_LISTS*NUM_SLOTS-1:0] flight_reg;
  reg [31:0] max_wait_reg[0:NUM_LISTS-1];
  reg [63:0] issued_reg[0:NUM_LISTS-1];
  reg [63:0] escalations_reg;
  reg [63:0] violations_reg;
  reg [31:0] late_reg[0:NUM_LISTS-1];
  reg [`JRT_CTX_W-1:0] ctx_reg[0:NUM_SLOTS-1];
  reg [31:0] deep_max_reg;
  reg [63:0] deep_issued_reg;
  reg [63:0] capped_cycles_reg;

  initial begin
    report_only = $test$plusargs("wait_report_only");
    timed_reg   = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
    flight_reg  = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
  end

  function [31:0] wait_of;
    input integer index;
    input [31:0] delay;
    begin
      wait_of = cycle_reg - start_reg[index] - delay;
    end
  endfunction

  // Waits of this cycle's issues
  wire [31:0] setup_wait = wait_of(SETUP * NUM_SLOTS + {24'd0, setup_issue_slot}, 32'd0);
  wire [31:0] setup_obj_wait = wait_of(SETUP * NUM_SLOTS + {24'd0, setup_obj_issue_slot}, 32'd0);
  wire [31:0] box_wait = wait_of(BOX * NUM_SLOTS + {24'd0, box_issue_slot}, 32'd0);
  wire [31:0] box_reissue_wait = wait_of(BOX * NUM_SLOTS + {24'd0, box_look_slot}, REISSUE_DELAY);
  wire [31:0] leaf_wait = wait_of(LEAF * NUM_SLOTS + {24'd0, leaf_issue_slot}, 32'd0);
  wire [31:0] leaf_reissue_wait = wait_of(
      LEAF * NUM_SLOTS + {24'd0, leaf_look_slot}, REISSUE_DELAY
  );
  wire [31:0] leaf_hold_wait = wait_of(LEAF * NUM_SLOTS + {24'd0, leaf_hold_issue_slot}, 32'd0);

  wire setup_timed = timed_reg[SETUP*NUM_SLOTS+setup_issue_slot];
  wire setup_obj_timed = timed_reg[SETUP*NUM_SLOTS+setup_obj_issue_slot];
  wire box_timed = timed_reg[BOX*NUM_SLOTS+box_issue_slot];
  wire box_reissue_timed = timed_reg[BOX*NUM_SLOTS+box_look_slot];
  wire leaf_timed = timed_reg[LEAF*NUM_SLOTS+leaf_issue_slot];
  wire leaf_reissue_timed = timed_reg[LEAF*NUM_SLOTS+leaf_look_slot];
  wire leaf_hold_timed = timed_reg[LEAF*NUM_SLOTS+leaf_hold_issue_slot];

  wire box_reissue_issue = box_look_valid && box_look_reissue;
  wire leaf_reissue_issue = leaf_look_valid && leaf_look_reissue;

  wire setup_late = (setup_issue_valid && setup_timed && setup_wait > WAIT_BOUND) ||
      (setup_obj_issue_valid && setup_obj_timed && setup_obj_wait > WAIT_BOUND);
  wire box_late = (box_issue_valid && box_timed && box_wait > WAIT_BOUND) ||
      (box_reissue_issue && box_reissue_timed && box_reissue_wait > WAIT_BOUND);
  wire leaf_late = (leaf_issue_valid && leaf_timed && leaf_wait > WAIT_BOUND) ||
      (leaf_reissue_issue && leaf_reissue_timed && leaf_reissue_wait > WAIT_BOUND) ||
      (leaf_hold_issue_valid && leaf_hold_timed && leaf_hold_wait > WAIT_BOUND);

  function string list_name;
    input integer list_index;
    begin
      case (list_index)
        SETUP:   list_name = "setup";
        BOX:     list_name = "box";
        default: list_name = "leaf";
      endcase
    end
  endfunction

  // Bookkeeping
  task automatic issue;
    input integer list_index;
    input [`JRT_SLOT_W-1:0] slot;
    input [31:0] wait_cycles;
    integer index;
    begin
      index = list_index * NUM_SLOTS + {24'd0, slot};
      if (timed_reg[index]) begin
        if (wait_cycles > max_wait_reg[list_index]) begin
          max_wait_reg[list_index] = wait_cycles;
        end
        if (wait_cycles > WAIT_BOUND) begin
          violations_reg = violations_reg + 1;
          late_reg[list_index] = late_reg[list_index] + 1;
          if (late_reg[list_index] <= 32'd10) begin
            $display("wait-check: late ray in %s, slot %0d, %0d cycles, at cycle %0d", list_name(
                     list_index), slot, wait_cycles, cycle_reg);
            $fflush;
          end
        end
      end
      issued_reg[list_index] = issued_reg[list_index] + 1;
      timed_reg[index] = 1'b0;
      flight_reg[index] = 1'b1;
    end
  endtask

  task automatic enter;
    input integer list_index;
    input [`JRT_SLOT_W-1:0] slot;
    integer index;
    begin
      index = list_index * NUM_SLOTS + {24'd0, slot};
      if (!timed_reg[index]) begin
        timed_reg[index] = 1'b1;
        start_reg[index] = cycle_reg;
      end
      flight_reg[index] = 1'b0;
    end
  endtask

  // A lookup retry has not made progress, so the ray keeps the start of its
  // wait. This also times a deep ray that loops while its spill staging is busy.
  task automatic resume;
    input integer list_index;
    input [`JRT_SLOT_W-1:0] slot;
    integer index;
    begin
      index = list_index * NUM_SLOTS + {24'd0, slot};
      if (flight_reg[index]) begin
        timed_reg[index]  = 1'b1;
        flight_reg[index] = 1'b0;
      end else begin
        enter(list_index, slot);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= 32'd0;
      timed_reg  = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
      flight_reg = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 32'd1;

      // Issues first, a slot can only join a list after its issue
      if (setup_issue_valid) issue(SETUP, setup_issue_slot, setup_wait);
      if (setup_obj_issue_valid) issue(SETUP, setup_obj_issue_slot, setup_obj_wait);
      if (box_issue_valid && box_issue_deep && box_timed) begin
        if (box_wait > deep_max_reg) deep_max_reg = box_wait;
        deep_issued_reg = deep_issued_reg + 1;
      end
      if (box_issue_valid) issue(BOX, box_issue_slot, box_wait);
      if (box_reissue_issue) issue(BOX, box_look_slot, box_reissue_wait);
      if (leaf_issue_valid) issue(LEAF, leaf_issue_slot, leaf_wait);
      if (leaf_reissue_issue) issue(LEAF, leaf_look_slot, leaf_reissue_wait);
      if (leaf_hold_issue_valid) issue(LEAF, leaf_hold_issue_slot, leaf_hold_wait);

      escalations_reg = escalations_reg + {63'd0, setup_issue_valid && setup_issue_escalated} +
          {63'd0, box_issue_valid && box_issue_escalated} +
          {63'd0, leaf_issue_valid && leaf_issue_escalated};

      // Rays becoming ready
      if (setup_enter_valid) enter(SETUP, setup_enter_slot);
      if (setup_obj_enter_valid) enter(SETUP, setup_obj_enter_slot);
      if (box_prio_valid) enter(BOX, box_prio_slot);
      if (box_setup_valid) enter(BOX, box_setup_slot);
      if (box_replay_valid || box_reissue_valid) enter(BOX, replay_slot);
      if (box_pop_valid) enter(BOX, box_pop_slot);
      if (box_retry_valid) resume(BOX, box_retry_slot);
      if (leaf_prio_valid) enter(LEAF, leaf_prio_slot);
      if (leaf_box_valid) enter(LEAF, leaf_box_slot);
      if (leaf_replay_valid || leaf_reissue_valid) enter(LEAF, replay_slot);
      if (leaf_pop_valid) enter(LEAF, leaf_pop_slot);
      if (leaf_retry_valid) resume(LEAF, leaf_retry_slot);

      // A held instance record has not issued either
      if (leaf_hold_valid) resume(LEAF, leaf_hold_slot);

      // A deep ray whose context has only staged blocks, all held back by
      // its own AXI cap, waits on memory, so its start moves with the cycle
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (timed_reg[BOX*NUM_SLOTS+i] && deep_slots[i] && deep_capped[ctx_reg[i]]) begin
          start_reg[BOX*NUM_SLOTS+i] = start_reg[BOX*NUM_SLOTS+i] + 32'd1;
          capped_cycles_reg = capped_cycles_reg + 1;
        end
      end

      if (admit_valid) ctx_reg[admit_slot] = admit_ctx;
    end
  end

  // Bound
  setup_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !setup_late)
  else $error("wait-check: setup slot %0d waited %0d cycles", setup_issue_slot, setup_wait);

  box_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !box_late)
  else $error("wait-check: box slot %0d waited %0d cycles", box_issue_slot, box_wait);

  leaf_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !leaf_late)
  else $error("wait-check: leaf slot %0d waited %0d cycles", leaf_issue_slot, leaf_wait);

  // Every issue was timed from a known entry
  setup_issue_timed :
  assert property (@(posedge clk) disable iff (!rst_n) setup_issue_valid |-> setup_timed);

  setup_obj_issue_timed :
  assert property (@(posedge clk) disable iff (!rst_n) setup_obj_issue_valid |-> setup_obj_timed);

  box_issue_timed :
  assert property (@(posedge clk) disable iff (!rst_n) box_issue_valid |-> box_timed);

  box_reissue_timed_chk :
  assert property (@(posedge clk) disable iff (!rst_n) box_reissue_issue |-> box_reissue_timed);

  leaf_issue_timed :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_issue_valid |-> leaf_timed);

  leaf_reissue_timed_chk :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_reissue_issue |-> leaf_reissue_timed);

  // Report
  initial begin
    for (list = 0; list < NUM_LISTS; list = list + 1) begin
      max_wait_reg[list] = 32'd0;
      issued_reg[list]   = 64'd0;
      late_reg[list]     = 32'd0;
    end
    escalations_reg   = 64'd0;
    violations_reg    = 64'd0;
    deep_max_reg      = 32'd0;
    deep_issued_reg   = 64'd0;
    capped_cycles_reg = 64'd0;
  end

  // Rays still waiting at the end count with their age so far
  final begin
    for (i = 0; i < NUM_LISTS * NUM_SLOTS; i = i + 1) begin
      if (timed_reg[i] && cycle_reg - start_reg[i] > max_wait_reg[i/NUM_SLOTS]) begin
        max_wait_reg[i/NUM_SLOTS] = cycle_reg - start_reg[i];
      end
      if (timed_reg[i] && cycle_reg - start_reg[i] > WAIT_BOUND) begin
        violations_reg = violations_reg + 1;
        late_reg[i/NUM_SLOTS] = late_reg[i/NUM_SLOTS] + 1;
        if (late_reg[i/NUM_SLOTS] <= 32'd10) begin
          $display("wait-check: ray still waiting in %s, slot %0d, since cycle %0d", list_name(
                   i / NUM_SLOTS), i % NUM_SLOTS, start_reg[i]);
        end
      end
    end
    $display("wait-check: list=setup max=%0d issued=%0d", max_wait_reg[SETUP], issued_reg[SETUP]);
    $display("wait-check: list=box max=%0d issued=%0d", max_wait_reg[BOX], issued_reg[BOX]);
    $display("wait-check: list=leaf max=%0d issued=%0d", max_wait_reg[LEAF], issued_reg[LEAF]);
    $display("wait-check: deep max=%0d issued=%0d capped=%0d", deep_max_reg, deep_issued_reg,
             capped_cycles_reg);
    $display("wait-check: escalations=%0d", escalations_reg);
    $display("wait-check: violations=%0d", violations_reg);
    if (!report_only && violations_reg != 64'd0) begin
      $error("wait-check: %0d ready rays waited more than %0d cycles", violations_reg, WAIT_BOUND);
    end
  end

endmodule

bind jrt_top jrt_wait_chk u_wait_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .setup_enter_valid    (intake_setup_valid),
    .setup_enter_slot     (intake_setup_slot),
    .setup_issue_valid    (setup_pick_valid && setup_pick_ready),
    .setup_issue_slot     (setup_pick_slot),
    .setup_issue_escalated(setup_pick_esc),
    .setup_obj_enter_valid(mark_valid),
    .setup_obj_enter_slot (mark_slot),
    .setup_obj_issue_valid(obj_valid && obj_ready),
    .setup_obj_issue_slot (obj_slot),
    .box_prio_valid       (box_prio_valid),
    .box_prio_slot        (box_prio_slot),
    .box_setup_valid      (box_enq_valid),
    .box_setup_slot       (box_enq_slot),
    .box_replay_valid     (replay_valid && !replay_leaf && !replay_chained),
    .box_pop_valid        (pop_box_valid),
    .box_pop_slot         (pop_box_slot),
    .box_retry_valid      (box_retry_valid),
    .box_retry_slot       (box_retry_slot),
    .box_reissue_valid    (replay_valid && !replay_leaf && replay_chained),
    .box_issue_valid      (box_pick_valid && box_pick_ready),
    .box_issue_slot       (box_pick_slot),
    .box_issue_escalated  (box_pick_esc),
    .box_issue_deep       (box_pick_deep),
    .box_look_valid       (box_look_valid),
    .box_look_reissue     (box_look_reissue),
    .box_look_slot        (box_look_slot),
    .leaf_prio_valid      (leaf_prio_valid),
    .leaf_prio_slot       (leaf_prio_slot),
    .leaf_box_valid       (box_leaf_valid),
    .leaf_box_slot        (box_leaf_slot),
    .leaf_replay_valid    (replay_valid && replay_leaf && !replay_chained),
    .leaf_pop_valid       (pop_leaf_valid),
    .leaf_pop_slot        (pop_leaf_slot),
    .leaf_retry_valid     (leaf_retry_valid),
    .leaf_retry_slot      (leaf_retry_slot),
    .leaf_reissue_valid   (replay_valid && replay_leaf && replay_chained),
    .leaf_issue_valid     (leaf_pick_valid && leaf_pick_ready),
    .leaf_issue_slot      (leaf_pick_slot),
    .leaf_issue_escalated (leaf_pick_esc),
    .leaf_look_valid      (leaf_look_valid),
    .leaf_look_reissue    (leaf_look_reissue),
    .leaf_look_slot       (leaf_look_slot),
    .leaf_hold_valid      (u_leaf_ctrl.hold_enter),
    .leaf_hold_slot       (u_leaf_ctrl.hold_enter_slot),
    .leaf_hold_issue_valid(u_leaf_ctrl.hold_take),
    .leaf_hold_issue_slot (u_leaf_ctrl.hold_q_slot),
    .replay_slot          (replay_slot),
    .admit_valid          (adm_take),
    .admit_slot           (adm_slot),
    .admit_ctx            (adm_ctx),
    .deep_slots           (stack_deep),
    .deep_capped          (stack_capped)
);
