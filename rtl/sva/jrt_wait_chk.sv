// Ready-to-issue waits of the setup, box and leaf families, and the other
// cycle bounds of the specification that only the top level sees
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
    input                   box_reissue_escalated,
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
    input                   leaf_resume_valid,
    input [`JRT_SLOT_W-1:0] leaf_resume_slot,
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
    input                   leaf_any_issue_valid,
    input [`JRT_SLOT_W-1:0] leaf_any_issue_slot,
    input                   leaf_any_escalated,
    input [  `JRT_AGE_W-1:0] leaf_any_issue_age,

    // Replay from the node cache, shared by box and leaf
    input [`JRT_SLOT_W-1:0] replay_slot,

    // Context of each slot, deep slots, deep lists and spill staging
    input                      admit_valid,
    input [   `JRT_SLOT_W-1:0] admit_slot,
    input [    `JRT_CTX_W-1:0] admit_ctx,
    input [`JRT_NUM_SLOTS-1:0] deep_slots,
    input [  `JRT_NUM_CTX-1:0] deep_waiting,
    input [  `JRT_NUM_CTX-1:0] deep_offered,
    input [  `JRT_NUM_CTX-1:0] deep_ok,
    input [  `JRT_NUM_CTX-1:0] deep_staged,
    input [  `JRT_NUM_CTX-1:0] deep_pool_wait,

    // Pauses of box and leaf issue
    input [`JRT_ESC_AGE_W-1:0] esc_age_setup,
    input [`JRT_ESC_AGE_W-1:0] esc_age_box,
    input [`JRT_ESC_AGE_W-1:0] esc_age_leaf,
    input                      box_pick_valid,
    input                      box_pick_ready,
    input                      box_gap,
    input                      box_reissue_go,
    input [   `JRT_SLOT_W-1:0] box_reissue_slot,
    input                      leaf_pick_valid,
    input                      leaf_pick_ready,
    input                      leaf_credit,
    input                      leaf_offer,
    input                      leaf_hold_waiting,
    input                      leaf_inst_room,

    // Spill staging
    input                   reserve_valid,
    input [`JRT_SLOT_W-1:0] reserve_slot,
    input                   release_valid,
    input [`JRT_SLOT_W-1:0] release_slot,
    input                   spill_valid,
    input [`JRT_SLOT_W-1:0] spill_slot,

    // Stack fills, from the last read beat to the ring
    input                     fill_return_valid,
    input [`JRT_AXI_ID_W-1:0] fill_return_id,
    input                     fill_drop_valid,
    input [              2:0] fill_drop_tracker,
    input [              7:0] land_written,

    // Park sequence
    input                   park_valid,
    input [`JRT_SLOT_W-1:0] park_slot,
    input                   anyhit_valid,
    input [`JRT_SLOT_W-1:0] anyhit_slot,
    input [ `JRT_SEQ_W-1:0] anyhit_seq,

    // Context sweeps
    input [`JRT_NUM_CTX-1:0] sweep_req,
    input [`JRT_NUM_CTX-1:0] sweep_done,

    // Commit's divide list and its results
    input [              1:0] list_join_valid,
    input [2*`JRT_SLOT_W-1:0] list_join_slot,
    input                     list_take_valid,
    input [  `JRT_SLOT_W-1:0] list_take_slot,
    input                     commit_res_valid,
    input                     commit_res_ready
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

  // The line-queue pause runs only with +stated_bounds (make test-top-bounds)
  reg stated_bounds;

  reg [31:0] cycle_reg;
  reg [31:0] start_reg[0:NUM_LISTS*NUM_SLOTS-1];
  reg [NUM_LISTS*NUM_SLOTS-1:0] timed_reg;
  reg [NUM_LISTS*NUM_SLOTS-1:0] flight_reg;
  reg [31:0] max_wait_reg[0:NUM_LISTS-1];
  reg [63:0] issued_reg[0:NUM_LISTS-1];
  reg [63:0] escalations_reg;
  reg [63:0] pipe_escalations_reg[0:NUM_LISTS*`JRT_NUM_CTX-1];
  reg [63:0] violations_reg;
  reg [31:0] late_reg[0:NUM_LISTS-1];
  reg [`JRT_CTX_W-1:0] ctx_reg[0:NUM_SLOTS-1];
  reg [31:0] deep_max_reg;
  reg [63:0] deep_issued_reg;
  reg [63:0] staged_cycles_reg;

  // Staging pauses of each deep ray's wait, for the deep rows
  reg [31:0] deep_pause_reg[0:NUM_SLOTS-1];
  reg [31:0] deep_pause_max_reg;
  reg [`JRT_ESC_AGE_W-1:0] esc_age_box_max_reg;
  reg [31:0] older_start;
  reg older_issue;

  // Open staging reservations, per slot and per context
  reg [NUM_SLOTS-1:0] reserved_open_reg;
  reg [NUM_SLOTS-1:0] reissue_wait_reg;
  reg [`JRT_NUM_CTX-1:0] ctx_reserving;

  // Resumed rays among the leaf waits
  reg [NUM_SLOTS-1:0] resumed_reg;
  reg [31:0] resumed_max_reg;
  reg [63:0] resumed_issued_reg;

  // A deep ray is not ready while its context may not reserve and every block
  // the context holds is a staged spill on its way to memory. A block that is
  // only reserved is a pause, so its cycles count.
  // After a change of weights or states, a context below its own limit may
  // also find the pool held by other contexts' blocks above their parts, and
  // it waits for those to leave.
  wire [`JRT_NUM_CTX-1:0] deep_full_staged = (~deep_ok & deep_staged & ~ctx_reserving) |
      (~deep_ok & deep_pool_wait);

  always @(*) begin
    ctx_reserving = {`JRT_NUM_CTX{1'b0}};
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      if (reserved_open_reg[i]) ctx_reserving[ctx_reg[i]] = 1'b1;
    end
  end

  initial begin
    report_only = $test$plusargs("wait_report_only");
    stated_bounds = $test$plusargs("stated_bounds");
    timed_reg = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
    flight_reg = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
    reissue_wait_reg = {NUM_SLOTS{1'b0}};
    resumed_reg = {NUM_SLOTS{1'b0}};
    resumed_max_reg = 32'd0;
    resumed_issued_reg = 64'd0;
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

  // Paths beside the lists
  localparam NUM_PATHS = 4;
  localparam BOX_REISSUE = 0;
  localparam LEAF_REISSUE = 1;
  localparam HELD = 2;
  localparam OBJECT = 3;

  reg [31:0] path_max_reg[0:NUM_PATHS-1];
  reg [63:0] path_issued_reg[0:NUM_PATHS-1];

  function string path_name;
    input integer path_index;
    begin
      case (path_index)
        BOX_REISSUE:  path_name = "box-reissue";
        LEAF_REISSUE: path_name = "leaf-reissue";
        HELD:         path_name = "held";
        default:      path_name = "object";
      endcase
    end
  endfunction

  task automatic path_issued;
    input integer path_index;
    input integer index;
    input [31:0] wait_cycles;
    begin
      if (timed_reg[index] && wait_cycles > path_max_reg[path_index]) begin
        path_max_reg[path_index] = wait_cycles;
      end
      path_issued_reg[path_index] = path_issued_reg[path_index] + 1;
    end
  endtask

  task automatic escalated;
    input integer list_index;
    input [`JRT_SLOT_W-1:0] slot;
    integer index;
    begin
      index = list_index * `JRT_NUM_CTX + {28'd0, ctx_reg[slot]};
      pipe_escalations_reg[index] = pipe_escalations_reg[index] + 1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= 32'd0;
      timed_reg  = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
      flight_reg = {(NUM_LISTS * NUM_SLOTS) {1'b0}};
      reissue_wait_reg = {NUM_SLOTS{1'b0}};
      resumed_reg = {NUM_SLOTS{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 32'd1;

      // Paths beside the lists and escalations per context, taken before the
      // issues below clear the timing flags
      if (setup_obj_issue_valid) begin
        path_issued(OBJECT, SETUP * NUM_SLOTS + {24'd0, setup_obj_issue_slot}, setup_obj_wait);
      end
      if (box_reissue_issue) begin
        path_issued(BOX_REISSUE, BOX * NUM_SLOTS + {24'd0, box_look_slot}, box_reissue_wait);
      end
      if (leaf_reissue_issue) begin
        path_issued(LEAF_REISSUE, LEAF * NUM_SLOTS + {24'd0, leaf_look_slot}, leaf_reissue_wait);
      end
      if (leaf_hold_issue_valid) begin
        path_issued(HELD, LEAF * NUM_SLOTS + {24'd0, leaf_hold_issue_slot}, leaf_hold_wait);
      end
      if (setup_issue_valid && setup_issue_escalated) escalated(SETUP, setup_issue_slot);
      if (box_issue_valid && box_issue_escalated) escalated(BOX, box_issue_slot);
      if (box_reissue_escalated) escalated(BOX, box_reissue_slot);
      if (leaf_any_issue_valid && leaf_any_escalated) escalated(LEAF, leaf_any_issue_slot);
      // Staging pause: a deep ray has waited ESC_AGE_BOX, no ray at least as
      // old issues, and its context may not reserve while one of its blocks
      // is only reserved
      older_issue = 1'b0;
      older_start = 32'd0;
      if (box_issue_valid && box_timed) begin
        older_issue = 1'b1;
        older_start = start_reg[BOX*NUM_SLOTS+box_issue_slot];
      end
      if (box_reissue_issue && box_reissue_timed &&
          (!older_issue || start_reg[BOX*NUM_SLOTS+box_look_slot] > older_start)) begin
        older_issue = 1'b1;
        older_start = start_reg[BOX*NUM_SLOTS+box_look_slot];
      end
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (timed_reg[BOX*NUM_SLOTS+i] && deep_slots[i] && !reissue_wait_reg[i] &&
            cycle_reg - start_reg[BOX*NUM_SLOTS+i] >= {22'd0, esc_age_box_max_reg} &&
            !(older_issue && older_start <= start_reg[BOX*NUM_SLOTS+i]) &&
            !deep_ok[ctx_reg[i]] && ctx_reserving[ctx_reg[i]] && !deep_full_staged[ctx_reg[i]]) begin
          deep_pause_reg[i] = deep_pause_reg[i] + 32'd1;
        end
      end

      // Issues first, a slot can only join a list after its issue
      if (setup_issue_valid) issue(SETUP, setup_issue_slot, setup_wait);
      if (setup_obj_issue_valid) issue(SETUP, setup_obj_issue_slot, setup_obj_wait);
      if (box_issue_valid && box_issue_deep && box_timed) begin
        if (box_wait > deep_max_reg) deep_max_reg = box_wait;
        deep_issued_reg = deep_issued_reg + 1;
      end
      if (box_issue_valid && deep_pause_reg[box_issue_slot] > deep_pause_max_reg) begin
        deep_pause_max_reg = deep_pause_reg[box_issue_slot];
      end
      if (box_issue_valid) deep_pause_reg[box_issue_slot] = 32'd0;
      if (box_issue_valid) issue(BOX, box_issue_slot, box_wait);
      if (box_reissue_issue) begin
        issue(BOX, box_look_slot, box_reissue_wait);
        reissue_wait_reg[box_look_slot] = 1'b0;
      end
      if (leaf_issue_valid && resumed_reg[leaf_issue_slot]) begin
        if (leaf_wait > resumed_max_reg) resumed_max_reg = leaf_wait;
        resumed_issued_reg = resumed_issued_reg + 1;
        resumed_reg[leaf_issue_slot] = 1'b0;
      end
      if (leaf_issue_valid) issue(LEAF, leaf_issue_slot, leaf_wait);
      if (leaf_reissue_issue) issue(LEAF, leaf_look_slot, leaf_reissue_wait);
      if (leaf_hold_issue_valid) issue(LEAF, leaf_hold_issue_slot, leaf_hold_wait);

      escalations_reg = escalations_reg + {63'd0, setup_issue_valid && setup_issue_escalated} +
          {63'd0, box_issue_valid && box_issue_escalated} + {63'd0, box_reissue_escalated} +
          {63'd0, leaf_any_issue_valid && leaf_any_escalated};

      // Rays becoming ready
      if (setup_enter_valid) enter(SETUP, setup_enter_slot);
      if (setup_obj_enter_valid) enter(SETUP, setup_obj_enter_slot);
      if (box_prio_valid) enter(BOX, box_prio_slot);
      if (box_setup_valid) enter(BOX, box_setup_slot);
      if (box_replay_valid || box_reissue_valid) enter(BOX, replay_slot);
      if (box_reissue_valid) reissue_wait_reg[replay_slot] = 1'b1;
      if (box_pop_valid) enter(BOX, box_pop_slot);
      if (box_retry_valid) resume(BOX, box_retry_slot);
      if (leaf_prio_valid) enter(LEAF, leaf_prio_slot);
      if (leaf_box_valid) enter(LEAF, leaf_box_slot);
      if (leaf_replay_valid || leaf_reissue_valid) enter(LEAF, replay_slot);
      if (leaf_pop_valid) enter(LEAF, leaf_pop_slot);
      if (leaf_retry_valid) resume(LEAF, leaf_retry_slot);

      // A resumed ray is ready from the cycle its resume is matched
      if (leaf_resume_valid) begin
        enter(LEAF, leaf_resume_slot);
        resumed_reg[leaf_resume_slot] = 1'b1;
      end

      // A held instance record has issued its lookup and now waits for the
      // instance step, which is a wait of its own
      if (leaf_hold_valid) enter(LEAF, leaf_hold_slot);

      // A deep ray waiting on staged spills waits on memory, so its start
      // moves with the cycle. A chained ray waiting for its reissue is timed
      // to its lookup and has its own path, so it is left alone.
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (timed_reg[BOX*NUM_SLOTS+i] && deep_slots[i] && !reissue_wait_reg[i] &&
            deep_full_staged[ctx_reg[i]]) begin
          start_reg[BOX*NUM_SLOTS+i] = start_reg[BOX*NUM_SLOTS+i] + 32'd1;
          staged_cycles_reg = staged_cycles_reg + 1;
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
    for (i = 0; i < NUM_LISTS * `JRT_NUM_CTX; i = i + 1) begin
      pipe_escalations_reg[i] = 64'd0;
    end
    for (i = 0; i < NUM_PATHS; i = i + 1) begin
      path_max_reg[i]    = 32'd0;
      path_issued_reg[i] = 64'd0;
    end
    violations_reg    = 64'd0;
    deep_max_reg      = 32'd0;
    deep_issued_reg   = 64'd0;
    staged_cycles_reg = 64'd0;
    deep_pause_max_reg = 32'd0;
    for (i = 0; i < NUM_SLOTS; i = i + 1) deep_pause_reg[i] = 32'd0;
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
    $display("wait-check: resumed max=%0d issued=%0d", resumed_max_reg, resumed_issued_reg);
    $display("wait-check: deep max=%0d issued=%0d staged=%0d", deep_max_reg, deep_issued_reg,
             staged_cycles_reg);
    $display("wait-check: escalations=%0d", escalations_reg);
    for (i = 0; i < NUM_LISTS * `JRT_NUM_CTX; i = i + 1) begin
      if (pipe_escalations_reg[i] != 64'd0) begin
        $display("wait-check: escalations pipe=%s ctx=%0d count=%0d", list_name(
                 i / `JRT_NUM_CTX), i % `JRT_NUM_CTX, pipe_escalations_reg[i]);
      end
    end
    for (i = 0; i < NUM_PATHS; i = i + 1) begin
      $display("wait-check: path=%s max=%0d issued=%0d", path_name(i), path_max_reg[i],
               path_issued_reg[i]);
    end
    $display("wait-check: violations=%0d", violations_reg);
    if (!report_only && violations_reg != 64'd0) begin
      $error("wait-check: %0d ready rays waited more than %0d cycles", violations_reg, WAIT_BOUND);
    end
  end

  // Rows of the wait budget
  // A world ray waits at most ESC_AGE_SETUP, nine cycles for each of the 23
  // rays that escalation can put ahead and for itself, and 36 cycles of
  // object-space entries (508 cycles at the reset age). An object-space ray
  // waits for its three queue neighbours, the 23 escalated world rays and
  // itself, nine cycles each. We use the largest age since reset, because a
  // ray that started waiting under a larger age keeps that bound.
  localparam [31:0] SETUP_AHEAD_CYCLES = 32'd252;
  localparam [31:0] OBJECT_BOUND = 32'd243;

  reg [`JRT_ESC_AGE_W-1:0] esc_age_max_reg;
  reg [31:0] setup_row_max_reg;
  reg [31:0] object_row_max_reg;

  initial begin
    setup_row_max_reg  = 32'd0;
    object_row_max_reg = 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      esc_age_max_reg <= `JRT_ESC_AGE_SETUP_RESET;
    end else if (esc_age_setup > esc_age_max_reg) begin
      esc_age_max_reg <= esc_age_setup;
    end
  end

  wire [31:0] setup_row_bound = {22'd0, esc_age_max_reg} + SETUP_AHEAD_CYCLES;
  wire setup_row_issue = setup_issue_valid && setup_timed;
  wire object_row_issue = setup_obj_issue_valid && setup_obj_timed;

  always @(posedge clk) begin
    if (rst_n && setup_row_issue && setup_wait > setup_row_max_reg) begin
      setup_row_max_reg <= setup_wait;
    end
    if (rst_n && object_row_issue && setup_obj_wait > object_row_max_reg) begin
      object_row_max_reg <= setup_obj_wait;
    end
  end

  setup_row_508 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    setup_row_issue |-> setup_wait <= setup_row_bound)
  else
    $error(
        "bound-check: setup slot %0d waited %0d cycles at cycle %0d",
        setup_issue_slot,
        setup_wait,
        cycle_reg
    );

  object_queue_row_243 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    object_row_issue |-> setup_obj_wait <= OBJECT_BOUND)
  else
    $error(
        "bound-check: object-space slot %0d waited %0d cycles at cycle %0d",
        setup_obj_issue_slot,
        setup_obj_wait,
        cycle_reg
    );

  // A round-robin pick waits at most one cycle for a box reissue, and an
  // escalated pick waits only for an older escalated reissue. A leaf pick that
  // is not escalated waits at most two cycles for the turns of reissues and
  // held records.
  wire box_waits_reissue = box_pick_valid && !box_pick_ready && !box_gap && !box_reissue_escalated;
  wire leaf_waits_turn = leaf_pick_valid && !leaf_pick_ready && leaf_credit && !leaf_any_escalated;
  wire leaf_waits_credit = leaf_offer && !leaf_credit;

  reg box_waited_reg;
  reg [1:0] leaf_turns_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      box_waited_reg <= 1'b0;
      leaf_turns_reg <= 2'd0;
    end else begin
      box_waited_reg <= box_waits_reissue;
      if (!leaf_waits_turn) begin
        leaf_turns_reg <= 2'd0;
      end else if (leaf_turns_reg != 2'd3) begin
        leaf_turns_reg <= leaf_turns_reg + 2'd1;
      end
    end
  end

  reg [63:0] box_reissue_waits_reg;
  reg [63:0] leaf_turn_waits_reg;

  initial begin
    box_reissue_waits_reg = 64'd0;
    leaf_turn_waits_reg   = 64'd0;
  end

  always @(posedge clk) begin
    if (rst_n && box_waits_reissue) box_reissue_waits_reg <= box_reissue_waits_reg + 64'd1;
    if (rst_n && leaf_waits_turn) leaf_turn_waits_reg <= leaf_turn_waits_reg + 64'd1;
  end

  box_reissue_pause_1 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    box_waits_reissue |-> !box_waited_reg && !box_issue_escalated);

  leaf_turn_pause_2 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    leaf_waits_turn |-> leaf_turns_reg < 2'd2);

  cover_box_reissue_pause :
  cover property (@(posedge clk) disable iff (!rst_n) box_waits_reissue);

  // An escalated reissue is never younger than the escalated pick it displaces
  box_reissue_escalates_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    box_reissue_escalated && box_pick_valid && box_issue_escalated |-> !box_pick_ready);

  // Deep heads beside reissues
  // A deep head loses a cycle to reissues when its normal pick waits for a
  // reissue, or when it is kept out although its context may reserve. The
  // cycle after a deep pick of its own context needs room for two blocks, so
  // it is left out. A reissue's turn hands the next cycle to the scheduler,
  // so a head never loses two cycles in a row.
  reg [`JRT_NUM_CTX-1:0] deep_pick_ctx_reg;
  reg [`JRT_NUM_CTX-1:0] deep_pick_waits;
  reg [`JRT_NUM_CTX-1:0] deep_lost_twice;
  reg [7:0] deep_lost_run_reg[0:`JRT_NUM_CTX-1];
  reg [7:0] deep_lost_run_max_reg;
  reg [31:0] deep_refused_reg[0:NUM_SLOTS-1];
  reg [31:0] deep_refused_max_reg;

  wire deep_head_waits = box_waits_reissue && box_issue_deep;
  wire [`JRT_NUM_CTX-1:0] deep_kept_with_room = deep_waiting & deep_ok & ~deep_offered &
      ~deep_pick_ctx_reg;
  wire [`JRT_NUM_CTX-1:0] deep_lost = deep_pick_waits | deep_kept_with_room;

  always @(*) begin
    deep_pick_waits = {`JRT_NUM_CTX{1'b0}};
    deep_pick_waits[ctx_reg[box_issue_slot]] = deep_head_waits;
    for (i = 0; i < `JRT_NUM_CTX; i = i + 1) begin
      deep_lost_twice[i] = deep_lost[i] && deep_lost_run_reg[i] != 8'd0;
    end
  end

  initial begin
    deep_lost_run_max_reg = 8'd0;
    deep_refused_max_reg  = 32'd0;
    for (i = 0; i < NUM_SLOTS; i = i + 1) deep_refused_reg[i] = 32'd0;
  end

  always @(posedge clk) begin
    deep_pick_ctx_reg <= {`JRT_NUM_CTX{1'b0}};
    if (rst_n && box_issue_valid && box_issue_deep) begin
      deep_pick_ctx_reg[ctx_reg[box_issue_slot]] <= 1'b1;
    end

    // Runs of lost cycles per context
    for (i = 0; i < `JRT_NUM_CTX; i = i + 1) begin
      if (!rst_n || !deep_lost[i]) begin
        deep_lost_run_reg[i] <= 8'd0;
      end else if (deep_lost_run_reg[i] != 8'hff) begin
        deep_lost_run_reg[i] <= deep_lost_run_reg[i] + 8'd1;
        if (deep_lost_run_reg[i] + 8'd1 > deep_lost_run_max_reg) begin
          deep_lost_run_max_reg <= deep_lost_run_reg[i] + 8'd1;
        end
      end
    end

    // Refused picks of each deep wait
    if (rst_n && deep_head_waits) begin
      deep_refused_reg[box_issue_slot] <= deep_refused_reg[box_issue_slot] + 32'd1;
    end
    if (rst_n && box_issue_valid && box_issue_deep) begin
      if (deep_refused_reg[box_issue_slot] > deep_refused_max_reg) begin
        deep_refused_max_reg <= deep_refused_reg[box_issue_slot];
      end
      deep_refused_reg[box_issue_slot] <= 32'd0;
    end
  end

  deep_reissue_pause_1 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    deep_lost_twice == {`JRT_NUM_CTX{1'b0}})
  else
    $error(
        "bound-check: deep head of contexts %h lost two cycles in a row to reissues at cycle %0d",
        deep_lost_twice,
        cycle_reg
    );

  final
    $display(
        "bound-check: deep head cycles lost to reissues in a row max=%0d (bound 1), refused picks per wait max=%0d",
        deep_lost_run_max_reg,
        deep_refused_max_reg
    );

  // Landing gaps within one box wait
  localparam [31:0] BOX_GAP_BOUND = 32'd16;

  reg [31:0] gap_count_reg;
  reg [31:0] gap_start_reg[0:NUM_SLOTS-1];
  reg [31:0] gap_max_reg;
  reg [NUM_SLOTS-1:0] gap_timed_reg;

  initial begin
    gap_count_reg = 32'd0;
    gap_max_reg   = 32'd0;
    gap_timed_reg = {NUM_SLOTS{1'b0}};
  end

  wire [31:0] box_issue_gaps = gap_count_reg - gap_start_reg[box_issue_slot];
  wire box_gap_late = box_issue_valid && gap_timed_reg[box_issue_slot] &&
      box_issue_gaps > BOX_GAP_BOUND;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_timed_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (box_gap) gap_count_reg <= gap_count_reg + 32'd1;
      if (box_issue_valid && gap_timed_reg[box_issue_slot] && box_issue_gaps > gap_max_reg) begin
        gap_max_reg <= box_issue_gaps;
      end
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if (!timed_reg[BOX*NUM_SLOTS+i]) begin
          gap_timed_reg[i] <= 1'b0;
        end else if (!gap_timed_reg[i]) begin
          gap_timed_reg[i] <= 1'b1;
          gap_start_reg[i] <= gap_count_reg;
        end
      end
    end
  end

  box_gaps_16 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !box_gap_late)
  else
    $error(
        "bound-check: box slot %0d waited through %0d landing gaps at cycle %0d",
        box_issue_slot,
        box_issue_gaps,
        cycle_reg
    );

  // A deep head kept out by reserved staging blocks gets one within 26 cycles
  localparam [7:0] STAGING_PAUSE_BOUND = 8'd26;

  reg [7:0] staging_pause_reg[0:`JRT_NUM_CTX-1];
  reg [7:0] staging_pause_max_reg;
  reg [`JRT_NUM_CTX-1:0] staging_pause_late;

  initial staging_pause_max_reg = 8'd0;

  wire [`JRT_NUM_CTX-1:0] staging_paused = deep_waiting & ~deep_offered & ~deep_full_staged;

  always @(*) begin
    for (i = 0; i < `JRT_NUM_CTX; i = i + 1) begin
      staging_pause_late[i] = staging_pause_reg[i] > STAGING_PAUSE_BOUND;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < `JRT_NUM_CTX; i = i + 1) begin
      if (!rst_n || !staging_paused[i]) begin
        staging_pause_reg[i] <= 8'd0;
      end else if (staging_pause_reg[i] != 8'hff) begin
        staging_pause_reg[i] <= staging_pause_reg[i] + 8'd1;
      end
      if (rst_n && staging_pause_reg[i] > staging_pause_max_reg) begin
        staging_pause_max_reg <= staging_pause_reg[i];
      end
    end
  end

  staging_pause_26 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    staging_pause_late == {`JRT_NUM_CTX{1'b0}})
  else $error("bound-check: deep head kept out by reserved staging past 26 cycles at cycle %0d",
              cycle_reg);

  // Staging pauses of one deep wait, at most 26 cycles in the deep rows. The
  // largest box ESC_AGE since reset is used, as in the setup row.
  localparam [31:0] DEEP_PAUSE_BOUND = 32'd26;

  always @(posedge clk) begin
    if (!rst_n) begin
      esc_age_box_max_reg <= `JRT_ESC_AGE_BOX_RESET;
    end else if (esc_age_box > esc_age_box_max_reg) begin
      esc_age_box_max_reg <= esc_age_box;
    end
  end

  deep_row_pause_26 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only || !stated_bounds)
    !(box_issue_valid && box_issue_deep && deep_pause_reg[box_issue_slot] > DEEP_PAUSE_BOUND))
  else
    $error(
        "bound-check: deep slot %0d had %0d staging pause cycles at cycle %0d",
        box_issue_slot,
        deep_pause_reg[box_issue_slot],
        cycle_reg
    );

  final $display("bound-check: deep row staging pause max=%0d (bound %0d)", deep_pause_max_reg,
                 DEEP_PAUSE_BOUND);

  cover_leaf_turn_pause :
  cover property (@(posedge clk) disable iff (!rst_n) leaf_waits_turn);

  // Held instance records
  // A held record waits at most the leaf ESC_AGE and six cycles of object
  // setup for each of the 23 records that can be on the instance path ahead
  // of it. The instance step pause is the longest run of cycles in which a
  // record is held and the instance queue has no room. It lasts 4 cycles of
  // instance step and 9 of transform, 29 setup entries of 9 cycles for the
  // object-space head (24 older world rays on the lists, 4 in the world
  // queue, itself) and 2 cycles for the queue room to come back.
  localparam [31:0] HOLD_AHEAD_CYCLES = 32'd138;
  localparam [31:0] INST_PAUSE_BOUND = 32'd276;

  reg [`JRT_ESC_AGE_W-1:0] esc_age_leaf_max_reg;
  reg [31:0] hold_row_max_reg;
  reg [31:0] inst_pause_reg;
  reg [31:0] inst_pause_max_reg;

  initial begin
    hold_row_max_reg   = 32'd0;
    inst_pause_max_reg = 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      esc_age_leaf_max_reg <= `JRT_ESC_AGE_LEAF_RESET;
    end else if (esc_age_leaf > esc_age_leaf_max_reg) begin
      esc_age_leaf_max_reg <= esc_age_leaf;
    end
  end

  wire [31:0] hold_row_bound = {22'd0, esc_age_leaf_max_reg} + HOLD_AHEAD_CYCLES;
  wire hold_row_issue = leaf_hold_issue_valid && leaf_hold_timed;
  wire inst_paused = leaf_hold_waiting && !leaf_inst_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_pause_reg <= 32'd0;
    end else begin
      inst_pause_reg <= inst_paused ? inst_pause_reg + 32'd1 : 32'd0;
      if (inst_paused && inst_pause_reg + 32'd1 > inst_pause_max_reg) begin
        inst_pause_max_reg <= inst_pause_reg + 32'd1;
      end
      if (hold_row_issue && leaf_hold_wait > hold_row_max_reg) begin
        hold_row_max_reg <= leaf_hold_wait;
      end
    end
  end

  hold_row_418 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    hold_row_issue |-> leaf_hold_wait <= hold_row_bound)
  else
    $error(
        "bound-check: held record slot %0d waited %0d cycles at cycle %0d",
        leaf_hold_issue_slot,
        leaf_hold_wait,
        cycle_reg
    );

  instance_step_pause_276 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    inst_pause_reg <= INST_PAUSE_BOUND)
  else
    $error("bound-check: instance step paused %0d cycles at cycle %0d", inst_pause_reg, cycle_reg);

  // Commit takes a triangle in every cycle and the line queue covers the
  // loop from a pick to the return of its room, so leaf issue never waits
  // for line queue room
  reg [63:0] leaf_credit_stalls_reg;

  initial leaf_credit_stalls_reg = 64'd0;

  always @(posedge clk) begin
    if (rst_n && leaf_waits_credit) leaf_credit_stalls_reg <= leaf_credit_stalls_reg + 64'd1;
  end

  leaf_line_queue_pause :
  assert property (@(posedge clk) disable iff (!rst_n || report_only || !stated_bounds)
    !leaf_waits_credit)
  else $error("bound-check: leaf issue stopped for line queue room at cycle %0d", cycle_reg);

  // Leaf RETRY age
  // A ray answered with RETRY must come back with the age it had at its issue
  // plus every cycle since, so at its next issue the age the leaf order used
  // is exactly that. Waits that reach the largest age are left out, because
  // the list ages saturate there.
  localparam [`JRT_AGE_W-1:0] LEAF_AGE_MAX = {`JRT_AGE_W{1'b1}};

  reg [`JRT_AGE_W-1:0] retry_issue_age_reg[0:NUM_SLOTS-1];
  reg [31:0] retry_issue_cycle_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] retry_back_reg;
  reg [63:0] retry_checked_reg;

  initial retry_checked_reg = 64'd0;

  wire [31:0] retry_expected = {21'd0, retry_issue_age_reg[leaf_any_issue_slot]} + cycle_reg -
      retry_issue_cycle_reg[leaf_any_issue_slot];
  wire retry_check = stated_bounds && leaf_any_issue_valid && retry_back_reg[leaf_any_issue_slot] &&
      retry_expected < {21'd0, LEAF_AGE_MAX};

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_back_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (leaf_any_issue_valid) begin
        retry_back_reg[leaf_any_issue_slot] <= 1'b0;
        retry_issue_age_reg[leaf_any_issue_slot] <= leaf_any_issue_age;
        retry_issue_cycle_reg[leaf_any_issue_slot] <= cycle_reg;
      end
      if (retry_check) retry_checked_reg <= retry_checked_reg + 64'd1;
      if (leaf_prio_valid) retry_back_reg[leaf_prio_slot] <= 1'b0;
      if (leaf_box_valid) retry_back_reg[leaf_box_slot] <= 1'b0;
      if (leaf_replay_valid || leaf_reissue_valid) retry_back_reg[replay_slot] <= 1'b0;
      if (leaf_pop_valid) retry_back_reg[leaf_pop_slot] <= 1'b0;
      if (leaf_resume_valid) retry_back_reg[leaf_resume_slot] <= 1'b0;
      if (leaf_hold_valid) retry_back_reg[leaf_hold_slot] <= 1'b0;
      if (admit_valid) retry_back_reg[admit_slot] <= 1'b0;
      if (leaf_retry_valid) retry_back_reg[leaf_retry_slot] <= 1'b1;
    end
  end

  leaf_retry_keeps_age :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    retry_check |-> {21'd0, leaf_any_issue_age} == retry_expected)
  else
    $error(
        "bound-check: leaf slot %0d issued after RETRY with age %0d, waited %0d at cycle %0d",
        leaf_any_issue_slot,
        leaf_any_issue_age,
        retry_expected,
        cycle_reg
    );

  cover_leaf_retry_age :
  cover property (@(posedge clk) disable iff (!rst_n) retry_check);

  final $display("bound-check: leaf issues after RETRY checked=%0d", retry_checked_reg);

  // Release of a reserved staging block within 24 cycles of the pick, unless
  // the ray spilled. Box issue reserves in the cycle after the pick, so the
  // line below starts two cycles after the pick.
  localparam RELEASE_BOUND = 24;

  reg pick_taken_reg;
  reg [`JRT_SLOT_W-1:0] pick_slot_reg;
  reg [RELEASE_BOUND:2] release_line_valid_reg;
  reg [`JRT_SLOT_W-1:0] release_line_slot_reg[2:RELEASE_BOUND];
  reg [31:0] reserve_start_reg[0:NUM_SLOTS-1];
  reg [31:0] release_max_reg;
  integer k;

  initial release_max_reg = 32'd0;

  wire release_due = release_line_valid_reg[RELEASE_BOUND];
  wire [`JRT_SLOT_W-1:0] release_due_slot = release_line_slot_reg[RELEASE_BOUND];
  wire release_due_open = release_due && reserved_open_reg[release_due_slot] &&
      reserve_start_reg[release_due_slot] == cycle_reg - RELEASE_BOUND &&
      !(release_valid && release_slot == release_due_slot) &&
      !(spill_valid && spill_slot == release_due_slot);
  wire [31:0] release_hold = cycle_reg - reserve_start_reg[release_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_taken_reg <= 1'b0;
      reserved_open_reg <= {NUM_SLOTS{1'b0}};
      release_line_valid_reg <= {(RELEASE_BOUND - 1) {1'b0}};
    end else begin
      pick_taken_reg <= box_issue_valid || box_reissue_go;
      pick_slot_reg  <= box_reissue_go ? box_reissue_slot : box_issue_slot;
      if (release_valid && reserved_open_reg[release_slot] && release_hold > release_max_reg) begin
        release_max_reg <= release_hold;
      end
      if (release_valid) reserved_open_reg[release_slot] <= 1'b0;
      if (spill_valid) reserved_open_reg[spill_slot] <= 1'b0;
      if (reserve_valid) begin
        reserved_open_reg[reserve_slot] <= 1'b1;
        reserve_start_reg[reserve_slot] <= cycle_reg - 32'd1;
      end
      release_line_valid_reg[2] <= reserve_valid;
      release_line_slot_reg[2]  <= reserve_slot;
      for (k = 3; k <= RELEASE_BOUND; k = k + 1) begin
        release_line_valid_reg[k] <= release_line_valid_reg[k-1];
        release_line_slot_reg[k]  <= release_line_slot_reg[k-1];
      end
    end
  end

  reserve_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve_valid |-> pick_taken_reg && pick_slot_reg == reserve_slot);

  staging_release_24 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !release_due_open)
  else
    $error(
        "bound-check: staging block of slot %0d held past %0d cycles at cycle %0d",
        release_due_slot,
        RELEASE_BOUND,
        cycle_reg
    );

  cover_staging_release_20_cycles :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_valid && reserved_open_reg[release_slot] && release_hold >= 32'd20);

  // A returned stack block is in the ring within 26 cycles of its last read beat
  localparam NUM_TRK = 8;
  localparam [31:0] FILL_LAND_BOUND = 32'd26;

  reg [NUM_TRK-1:0] fill_open_reg;
  reg [31:0] fill_start_reg[0:NUM_TRK-1];
  reg [31:0] fill_land_max_reg;
  reg [NUM_TRK-1:0] fill_late;

  initial fill_land_max_reg = 32'd0;

  wire fill_return = fill_return_valid && fill_return_id[5] && fill_return_id[4:3] == 2'd0;
  wire [2:0] fill_return_tracker = fill_return_id[2:0];
  reg [31:0] fill_land_time[0:NUM_TRK-1];
  reg [NUM_TRK-1:0] fill_land_long;
  reg [31:0] fill_land_longest;

  reg [2:0] fill_late_tracker;
  integer t;

  always @(*) begin
    fill_late_tracker = 3'd0;
    fill_land_longest = 32'd0;
    for (t = NUM_TRK - 1; t >= 0; t = t - 1) begin
      fill_late[t] = fill_open_reg[t] && cycle_reg - fill_start_reg[t] > FILL_LAND_BOUND;
      if (fill_late[t]) fill_late_tracker = t[2:0];
      fill_land_time[t] = cycle_reg - fill_start_reg[t];
      fill_land_long[t] = land_written[t] && fill_open_reg[t] && fill_land_time[t] >= 32'd20;
      if (land_written[t] && fill_open_reg[t] && fill_land_time[t] > fill_land_longest) begin
        fill_land_longest = fill_land_time[t];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_open_reg <= {NUM_TRK{1'b0}};
    end else begin
      if (fill_land_longest > fill_land_max_reg) fill_land_max_reg <= fill_land_longest;
      fill_open_reg <= fill_open_reg & ~land_written;
      if (fill_drop_valid) fill_open_reg[fill_drop_tracker] <= 1'b0;
      if (fill_return) begin
        fill_open_reg[fill_return_tracker]  <= 1'b1;
        fill_start_reg[fill_return_tracker] <= cycle_reg;
      end
    end
  end

  fill_landing_26 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) fill_late == {NUM_TRK{1'b0}})
  else
    $error(
        "bound-check: stack fill of tracker %0d not in the ring at cycle %0d",
        fill_late_tracker,
        cycle_reg
    );

  cover_fill_landing_20_cycles :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_land_long != {NUM_TRK{1'b0}});

  fill_landing_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (land_written & ~fill_open_reg) == {NUM_TRK{1'b0}});

  // Park sequence, one step at every admission into the slot and every park.
  // Its value after reset is not specified, so each slot's first ANYHIT
  // record sets the offset and later records are checked against it.
  reg [`JRT_SEQ_W-1:0] seq_steps_reg[0:NUM_SLOTS-1];
  reg [`JRT_SEQ_W-1:0] seq_offset_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] seq_known_reg;
  reg [63:0] seq_checked_reg;

  initial seq_checked_reg = 64'd0;

  wire [`JRT_SEQ_W-1:0] seq_expected = seq_steps_reg[anyhit_slot] + seq_offset_reg[anyhit_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_known_reg <= {NUM_SLOTS{1'b0}};
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        seq_steps_reg[k] <= {`JRT_SEQ_W{1'b0}};
      end
    end else begin
      if (admit_valid) seq_steps_reg[admit_slot] <= seq_steps_reg[admit_slot] + 1'b1;
      if (park_valid) seq_steps_reg[park_slot] <= seq_steps_reg[park_slot] + 1'b1;
      if (anyhit_valid && !seq_known_reg[anyhit_slot]) begin
        seq_known_reg[anyhit_slot]  <= 1'b1;
        seq_offset_reg[anyhit_slot] <= anyhit_seq - seq_steps_reg[anyhit_slot];
      end
      if (anyhit_valid && seq_known_reg[anyhit_slot]) seq_checked_reg <= seq_checked_reg + 64'd1;
    end
  end

  park_sequence_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    anyhit_valid && seq_known_reg[anyhit_slot] |-> anyhit_seq == seq_expected)
  else
    $error(
        "bound-check: slot %0d parked with sequence %0d, expected %0d",
        anyhit_slot,
        anyhit_seq,
        seq_expected
    );

  cover_park_sequence_checked :
  cover property (@(posedge clk) disable iff (!rst_n) anyhit_valid && seq_known_reg[anyhit_slot]);

  // Context sweep of 64 cycles. Sweeps run one at a time, and a sweep that
  // starts in cycle t ends with its done pulse in cycle t + 64.
  localparam [6:0] SWEEP_CYCLES = 7'd64;

  reg sweep_busy_reg;
  reg [6:0] sweep_count_reg;
  reg [31:0] sweeps_reg;

  initial sweeps_reg = 32'd0;

  wire sweep_start = !sweep_busy_reg && |sweep_req;
  wire sweep_end = sweep_busy_reg && sweep_count_reg == SWEEP_CYCLES;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_reg  <= 1'b0;
      sweep_count_reg <= 7'd0;
    end else if (sweep_start) begin
      sweep_busy_reg  <= 1'b1;
      sweep_count_reg <= 7'd1;
    end else if (sweep_end) begin
      sweep_busy_reg <= 1'b0;
      sweeps_reg     <= sweeps_reg + 32'd1;
    end else if (sweep_busy_reg) begin
      sweep_count_reg <= sweep_count_reg + 7'd1;
    end
  end

  sweep_64 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_done != {`JRT_NUM_CTX{1'b0}}) == sweep_end);

  sweep_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_end |-> $onehot(
      sweep_done
  ) && (sweep_done & ~sweep_req) == {`JRT_NUM_CTX{1'b0}});

  cover_sweep_64 :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_end);

  final begin
    $display("bound-check: setup row max=%0d (bound %0d), object queue max=%0d (bound %0d)",
             setup_row_max_reg, setup_row_bound, object_row_max_reg, OBJECT_BOUND);
    $display("bound-check: staging release max=%0d (bound 24), fill landing max=%0d (bound 26)",
             release_max_reg, fill_land_max_reg);
    $display(
        "bound-check: reissue pauses box=%0d, leaf turn pauses=%0d, leaf line queue stalls=%0d",
        box_reissue_waits_reg, leaf_turn_waits_reg, leaf_credit_stalls_reg);
    $display(
        "bound-check: held record max=%0d (bound %0d), instance step pause max=%0d (bound %0d)",
        hold_row_max_reg, hold_row_bound, inst_pause_max_reg, INST_PAUSE_BOUND);

    $display("bound-check: park sequences checked=%0d, sweeps=%0d", seq_checked_reg, sweeps_reg);
    $display("bound-check: box gaps per wait max=%0d (bound 16), staging pause max=%0d (bound 26)",
             gap_max_reg, staging_pause_max_reg);
  end


  // Commit's divide list, timed from the join to the cycle the head takes an entry.
  // A measurement counts its late rays with the others instead of stopping.
  reg [31:0] list_start_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] list_timed_reg;
  reg [31:0] list_max_reg;
  reg [63:0] list_taken_reg;
  reg [31:0] list_late_reg;
  integer list_lane;
  wire [31:0] list_wait = cycle_reg - list_start_reg[list_take_slot];
  wire list_late = list_take_valid && list_timed_reg[list_take_slot] && list_wait > WAIT_BOUND;

  initial begin
    list_timed_reg = {NUM_SLOTS{1'b0}};
    list_max_reg   = 32'd0;
    list_taken_reg = 64'd0;
    list_late_reg  = 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      list_timed_reg = {NUM_SLOTS{1'b0}};
    end else begin
      if (list_take_valid) begin
        if (list_timed_reg[list_take_slot] && list_wait > list_max_reg) list_max_reg = list_wait;
        if (list_late) begin
          violations_reg = violations_reg + 1;
          list_late_reg  = list_late_reg + 1;
          if (list_late_reg <= 32'd10) begin
            $display("wait-check: late ray in commit, slot %0d, %0d cycles, at cycle %0d",
                     list_take_slot, list_wait, cycle_reg);
            $fflush;
          end
        end
        list_timed_reg[list_take_slot] = 1'b0;
        list_taken_reg = list_taken_reg + 1;
      end
      for (list_lane = 0; list_lane < 2; list_lane = list_lane + 1) begin
        if (list_join_valid[list_lane]) begin
          list_timed_reg[list_join_slot[list_lane*`JRT_SLOT_W+:`JRT_SLOT_W]] = 1'b1;
          list_start_reg[list_join_slot[list_lane*`JRT_SLOT_W+:`JRT_SLOT_W]] = cycle_reg;
        end
      end
    end
  end

  commit_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || report_only) !list_late)
  else $error("wait-check: commit slot %0d waited %0d cycles on the divide list", list_take_slot,
              list_wait);

  every_list_take_timed :
  assert property (@(posedge clk) disable iff (!rst_n) list_take_valid |-> list_timed_reg[list_take_slot]);

  // A result of commit waits for the end queue's turn and, once, for a replaced
  // ANYHIT record that leaves its port list in that cycle, so the result ports
  // never hold the divide list
  localparam [31:0] RESULT_WAIT_BOUND = 32'd2;
  reg [31:0] result_wait_reg;
  reg [31:0] result_wait_max_reg;

  initial result_wait_max_reg = 32'd0;

  always @(posedge clk) begin
    if (!rst_n || !commit_res_valid || commit_res_ready) begin
      result_wait_reg <= 32'd0;
    end else begin
      result_wait_reg <= result_wait_reg + 32'd1;
      if (result_wait_reg + 32'd1 > result_wait_max_reg) begin
        result_wait_max_reg <= result_wait_reg + 32'd1;
      end
    end
  end

  commit_result_wait_2 :
  assert property (@(posedge clk) disable iff (!rst_n || report_only)
    result_wait_reg <= RESULT_WAIT_BOUND)
  else
    $error("bound-check: commit result waited %0d cycles at cycle %0d", result_wait_reg, cycle_reg);

  final begin
    for (list_lane = 0; list_lane < NUM_SLOTS; list_lane = list_lane + 1) begin
      if (list_timed_reg[list_lane] && cycle_reg - list_start_reg[list_lane] > list_max_reg) begin
        list_max_reg = cycle_reg - list_start_reg[list_lane];
      end
    end
    $display("wait-check: path=commit max=%0d issued=%0d", list_max_reg, list_taken_reg);
    $display("bound-check: commit result wait max=%0d (bound %0d)", result_wait_max_reg,
             RESULT_WAIT_BOUND);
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
    .box_reissue_escalated(u_box_ctrl.reissue_go && u_box_ctrl.reissue_first),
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
    .leaf_resume_valid    (u_resume_ctrl.resume),
    .leaf_resume_slot     (u_resume_ctrl.r_slot),
    .leaf_reissue_valid   (replay_valid && replay_leaf && replay_chained),
    .leaf_issue_valid     (leaf_pick_valid && leaf_pick_ready),
    .leaf_issue_slot      (leaf_pick_slot),
    .leaf_issue_escalated (leaf_pick_esc),
    .leaf_look_valid      (leaf_look_valid),
    .leaf_look_reissue    (leaf_look_reissue),
    .leaf_look_slot       (leaf_look_slot),
    .leaf_hold_valid      (u_leaf_ctrl.hold_enter),
    .leaf_hold_slot       (u_leaf_ctrl.hold_enter_slot),
    .leaf_hold_issue_valid(u_leaf_ctrl.issue_hold),
    .leaf_hold_issue_slot (u_leaf_ctrl.issue_slot),
    .leaf_any_issue_valid (u_leaf_ctrl.issue_valid),
    .leaf_any_issue_slot  (u_leaf_ctrl.issue_slot),
    .leaf_any_escalated   (u_leaf_ctrl.issue_escalated),
    .leaf_any_issue_age   (u_leaf_ctrl.issue_age),
    .replay_slot          (replay_slot),
    .admit_valid          (adm_take),
    .admit_slot           (adm_slot),
    .admit_ctx            (adm_ctx),
    .deep_slots           (stack_deep),
    .deep_waiting         (box_deep_waiting),
    .deep_offered         (u_deep_lists.eligible),
    .deep_ok              (stack_deep_ok),
    .deep_staged          (stack_staged),
    .deep_pool_wait       (u_stack.u_spill.pool_wait_reg),
    .esc_age_setup        (esc_age_setup),
    .esc_age_box          (esc_age_box),
    .esc_age_leaf         (esc_age_leaf),
    .box_pick_valid       (box_pick_valid),
    .box_pick_ready       (box_pick_ready),
    .box_gap              (stack_gap),
    .box_reissue_go       (u_box_ctrl.reissue_go),
    .box_reissue_slot     (u_box_ctrl.reissue_q_slot),
    .leaf_pick_valid      (leaf_pick_valid),
    .leaf_pick_ready      (leaf_pick_ready),
    .leaf_credit          (u_leaf_ctrl.has_credit),
    .leaf_offer           (|u_leaf_ctrl.u_leaf_pick.offer),
    .leaf_hold_waiting    (u_leaf_ctrl.hold_any),
    .leaf_inst_room       (u_leaf_ctrl.inst_room),
    .reserve_valid        (reserve_valid),
    .reserve_slot         (reserve_slot),
    .release_valid        (release_valid),
    .release_slot         (release_slot),
    .spill_valid          (u_stack.spill_go),
    .spill_slot           (push_slot),
    .fill_return_valid    (m_axi_rvalid && m_axi_rready && m_axi_rlast),
    .fill_return_id       (m_axi_rid),
    .fill_drop_valid      (u_stack.u_spill.ret_end),
    .fill_drop_tracker    (u_stack.u_spill.ret_trk),
    .land_written         (u_stack.land_written),
    .park_valid           (park_valid),
    .park_slot            (rec_slot),
    .anyhit_valid         (com_valid && com_ready && com_status == `JRT_ST_ANYHIT),
    .anyhit_slot          (com_slot),
    .anyhit_seq           (com_seq),
    .sweep_req            (sweep_req),
    .sweep_done           (sweep_done),
    .list_join_valid      ({fin_set_valid, list_join_valid}),
    .list_join_slot       ({fin_set_slot, rec_slot}),
    .list_take_valid      (list_take_valid),
    .list_take_slot       (list_take_slot),
    .commit_res_valid     (res_valid),
    .commit_res_ready     (res_ready)
);
