// Slot ownership at the top level: from admission to release a held slot is in
// exactly one place in every cycle, and is handed out, queued or picked only
// while held. Also the MSHR merging rules and the test plan's cover points.
`include "jrt_defs.vh"

module jrt_top_chk #(
    parameter NUM_SETS   = 14,
    parameter NUM_STAGES = 9
) (
    input                      clk,
    input                      rst_n,
    input                      adm_take,
    input [   `JRT_SLOT_W-1:0] adm_slot,
    input                      free_valid,
    input [   `JRT_SLOT_W-1:0] free_slot,
    input [`JRT_NUM_SLOTS-1:0] box_q_pending,
    input [`JRT_NUM_SLOTS-1:0] leaf_q_pending,
    input [`JRT_NUM_SLOTS-1:0] pop_pending,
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
    input [   `JRT_SLOT_W-1:0] com_slot,
    input [ `JRT_STATUS_W-1:0] com_status,

    // Ready list traffic of setup, box and leaf
    input                      setup_enq_valid,
    input [   `JRT_SLOT_W-1:0] setup_enq_slot,
    input                      box_enq_valid,
    input [   `JRT_SLOT_W-1:0] box_enq_slot,
    input                      box_enq2_valid,
    input [   `JRT_SLOT_W-1:0] box_enq2_slot,
    input                      box_prio_valid,
    input [   `JRT_SLOT_W-1:0] box_prio_slot,
    input                      box_front_valid,
    input [   `JRT_SLOT_W-1:0] box_front_slot,
    input                      leaf_enq_valid,
    input [   `JRT_SLOT_W-1:0] leaf_enq_slot,
    input                      leaf_enq2_valid,
    input [   `JRT_SLOT_W-1:0] leaf_enq2_slot,
    input                      leaf_prio_valid,
    input [   `JRT_SLOT_W-1:0] leaf_prio_slot,
    input                      leaf_front_valid,
    input [   `JRT_SLOT_W-1:0] leaf_front_slot,
    input [`JRT_NUM_SLOTS-1:0] fill_wait,
    input [`JRT_NUM_SLOTS-1:0] box_reissue,
    input [`JRT_NUM_SLOTS-1:0] staging_release,

    // MSHR events
    input                     mshr_alloc_valid,
    input [  `JRT_MSHR_W-1:0] mshr_alloc_id,
    input                     mshr_rd_valid,
    input                     mshr_rd_ready,
    input [  `JRT_MSHR_W-1:0] mshr_rd_id,
    input                     mshr_drop_valid,
    input [  `JRT_MSHR_W-1:0] mshr_drop_id,
    input [              2:0] mshr_inc_valid,
    input [3*`JRT_MSHR_W-1:0] mshr_inc_id,
    input [              2:0] mshr_dec_valid,
    input [3*`JRT_MSHR_W-1:0] mshr_dec_id,
    input                     mshr_walk_valid,
    input [  `JRT_MSHR_W-1:0] mshr_walk_id,
    input                     mshr_walk_error,
    input                     mshr_release_valid,
    input [  `JRT_MSHR_W-1:0] mshr_release_id,

    // Cover point sources
    input [           `JRT_NUM_PORTS-1:0] s_ray_valid,
    input [           `JRT_NUM_PORTS-1:0] s_ray_ready,
    input [`JRT_NUM_PORTS*`JRT_REQ_W-1:0] s_ray_data,
    input [           `JRT_NUM_PORTS-1:0] m_res_valid,
    input [           `JRT_NUM_PORTS-1:0] m_res_ready,
    input [           `JRT_NUM_PORTS-1:0] m_res_last,
    input [`JRT_NUM_PORTS*`JRT_RES_W-1:0] m_res_data,
    input [               `JRT_CTX_W-1:0] adm_ctx,
    input                                 box_pipe_valid,
    input [              `JRT_LINE_W-1:0] box_pipe_node,
    input                                 box_out_valid,
    input [                          3:0] box_out_child_valid,
    input [        4*`JRT_STK_DIST_W-1:0] box_out_child_dist,
    input [                         95:0] box_pipe_org,
    input [          4*`JRT_OFFSET_W-1:0] box_out_child_offset,
    input                                 tri_pipe_valid,
    input                                 tri_out_valid,
    input                                 tri_out_candidate,
    input [                         31:0] tri_out_t,
    input [                         31:0] tri_out_u,
    input [                         31:0] tri_out_v,
    input                                 inst_take,
    input                                 spill_go,
    input [                          3:0] spill_depth,
    input                                 axi_r_take,
    input [                          1:0] axi_rresp,
    input [             `JRT_NUM_CTX-1:0] box_list_ready,
    input [  `JRT_NUM_CTX*`JRT_CST_W-1:0] ctx_state,

    // Box and leaf lookups, stage A to the lookup result
    input                   box_look_enter,
    input [`JRT_SLOT_W-1:0] box_look_enter_slot,
    input                   box_look_exit,
    input [`JRT_SLOT_W-1:0] box_look_exit_slot,
    input [            8:0] box_look_stages,
    input                   leaf_look_enter,
    input [`JRT_SLOT_W-1:0] leaf_look_enter_slot,
    input                   leaf_look_exit,
    input [`JRT_SLOT_W-1:0] leaf_look_exit_slot,
    input [            8:0] leaf_look_stages,

    // Box and tri pipes, and box writeback
    input [`JRT_SLOT_W-1:0] box_pipe_slot,
    input [`JRT_SLOT_W-1:0] box_out_slot,
    input [           12:0] box_pipe_stages,
    input                   box_wb_valid,
    input [`JRT_SLOT_W-1:0] box_wb_slot,
    input [`JRT_SLOT_W-1:0] tri_pipe_slot,
    input [`JRT_SLOT_W-1:0] tri_out_slot,
    input [           17:0] tri_pipe_stages,

    // Deep and shallow box lists
    input [              1:0] deep_enq_valid,
    input [2*`JRT_SLOT_W-1:0] deep_enq_slot,
    input                     deep_prio_valid,
    input [  `JRT_SLOT_W-1:0] deep_prio_slot,
    input                     deep_front_valid,
    input [  `JRT_SLOT_W-1:0] deep_front_slot,
    input                     deep_deq_valid,
    input [  `JRT_SLOT_W-1:0] deep_deq_slot,
    input [              1:0] shallow_enq_valid,
    input [2*`JRT_SLOT_W-1:0] shallow_enq_slot,
    input                     shallow_prio_valid,
    input [  `JRT_SLOT_W-1:0] shallow_prio_slot,
    input                     shallow_front_valid,
    input [  `JRT_SLOT_W-1:0] shallow_front_slot,
    input                     shallow_deq_valid,
    input [  `JRT_SLOT_W-1:0] shallow_deq_slot,

    // Node cache lists: MSHR chains, miss-wait lists and their output queues
    input [              1:0] list_append_valid,
    input [2*`JRT_SLOT_W-1:0] list_append_slot,
    input [             11:0] list_append_list,
    input [              5:0] list_walk_list,
    input [  `JRT_SLOT_W-1:0] list_cursor,
    input                     list_move_valid,
    input [  `JRT_MSHR_W-1:0] list_move_id,
    input                     list_emit_valid,
    input                     list_wake_valid,
    input                     list_walk_done_valid,
    input [  `JRT_MSHR_W-1:0] list_walk_done_id,
    input [              2:0] list_replay_count,
    input [              2:0] list_fail_count,
    input                     replay_valid,
    input [  `JRT_SLOT_W-1:0] replay_slot,
    input                     fail_valid,
    input [  `JRT_SLOT_W-1:0] fail_slot,

    // Places followed by their entry and exit events, one lane each per place
    input [                NUM_SETS-1:0] set_enter_valid,
    input [    NUM_SETS*`JRT_SLOT_W-1:0] set_enter_slot,
    input [                NUM_SETS-1:0] set_exit_valid,
    input [    NUM_SETS*`JRT_SLOT_W-1:0] set_exit_slot,
    input [NUM_SETS*`JRT_SLOT_CNT_W-1:0] set_size,

    // Second lanes: finishing rays and leaf ends of commit's jobs, fill
    // landings and pops that wait for a fill
    input                               job_fin_valid,
    input [            `JRT_SLOT_W-1:0] job_fin_slot,
    input                               job_done_valid,
    input [            `JRT_SLOT_W-1:0] job_done_slot,
    input                               land_valid,
    input [            `JRT_SLOT_W-1:0] land_slot,
    input                               pop_fill_valid,
    input [            `JRT_SLOT_W-1:0] pop_fill_slot,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] fill_trackers,

    // Places that are one register
    input [            NUM_STAGES-1:0] stage_valid,
    input [NUM_STAGES*`JRT_SLOT_W-1:0] stage_slot,

    // Stack pop results and the pop step's lanes that carry the entry
    input       pop_result_valid,
    input       pop_result_found,
    input [2:0] pop_entry_lanes,

    // Control write lanes of the units, in the ray buffer's lane order
    input [              4:0] ctl_lane_valid,
    input [5*`JRT_SLOT_W-1:0] ctl_lane_slot,
    input [             27:0] ctl_lane_fields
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

  // Members of the three ready lists, skid buffers included
  localparam [NUM_SLOTS-1:0] SLOT_ONE = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1};

  reg [NUM_SLOTS-1:0] setup_listed_reg;
  reg [NUM_SLOTS-1:0] box_listed_reg;
  reg [NUM_SLOTS-1:0] leaf_listed_reg;

  wire [NUM_SLOTS-1:0] setup_join = setup_enq_valid ? (SLOT_ONE << setup_enq_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] box_join = (box_enq_valid ? (SLOT_ONE << box_enq_slot) : {NUM_SLOTS{1'b0}}) |
      (box_enq2_valid ? (SLOT_ONE << box_enq2_slot) : {NUM_SLOTS{1'b0}}) |
      (box_prio_valid ? (SLOT_ONE << box_prio_slot) : {NUM_SLOTS{1'b0}}) |
      (box_front_valid ? (SLOT_ONE << box_front_slot) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] leaf_join = (leaf_enq_valid ? (SLOT_ONE << leaf_enq_slot) : {NUM_SLOTS{1'b0}}) |
      (leaf_enq2_valid ? (SLOT_ONE << leaf_enq2_slot) : {NUM_SLOTS{1'b0}}) |
      (leaf_prio_valid ? (SLOT_ONE << leaf_prio_slot) : {NUM_SLOTS{1'b0}}) |
      (leaf_front_valid ? (SLOT_ONE << leaf_front_slot) : {NUM_SLOTS{1'b0}});
  wire setup_take = setup_pick_valid && setup_pick_ready;
  wire leaf_take = leaf_pick_valid && leaf_pick_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_listed_reg <= {NUM_SLOTS{1'b0}};
      box_listed_reg   <= {NUM_SLOTS{1'b0}};
      leaf_listed_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      setup_listed_reg <= (setup_listed_reg &
                           ~(setup_take ? (SLOT_ONE << setup_pick_slot) : {NUM_SLOTS{1'b0}})) |
                          setup_join;
      box_listed_reg <= (box_listed_reg &
                         ~(box_pick_valid ? (SLOT_ONE << box_pick_slot) : {NUM_SLOTS{1'b0}})) |
                        box_join;
      leaf_listed_reg <= (leaf_listed_reg &
                          ~(leaf_take ? (SLOT_ONE << leaf_pick_slot) : {NUM_SLOTS{1'b0}})) |
                         leaf_join;
    end
  end

  // A slot joins a list only from outside it, and only a member leaves it
  list_join_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((setup_join & setup_listed_reg) | (box_join & box_listed_reg) | (leaf_join & leaf_listed_reg)) ==
        {NUM_SLOTS{1'b0}});

  setup_pick_listed :
  assert property (@(posedge clk) disable iff (!rst_n) setup_take |-> setup_listed_reg[setup_pick_slot]);

  box_pick_listed :
  assert property (@(posedge clk) disable iff (!rst_n) box_pick_valid |-> box_listed_reg[box_pick_slot]);

  leaf_pick_listed :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_take |-> leaf_listed_reg[leaf_pick_slot]);

  // Every place a waiting slot can be
  wire [NUM_SLOTS-1:0] listed = setup_listed_reg | box_listed_reg | leaf_listed_reg;
  wire [NUM_SLOTS-1:0] queued = box_q_pending | leaf_q_pending | pop_pending | end_pending |
                                parked | rsm_pending | listed | fill_wait;
  wire [NUM_SLOTS-1:0] twice =
      (box_q_pending & (leaf_q_pending | pop_pending | end_pending | parked | rsm_pending | listed |
                        fill_wait)) |
      (leaf_q_pending & (pop_pending | end_pending | parked | rsm_pending | listed | fill_wait)) |
      (pop_pending & (end_pending | parked | rsm_pending | listed | fill_wait)) |
      (end_pending & (parked | rsm_pending | listed | fill_wait)) |
      (parked & (rsm_pending | listed | fill_wait)) | (rsm_pending & (listed | fill_wait)) |
      (setup_listed_reg & (box_listed_reg | leaf_listed_reg | fill_wait)) |
      (box_listed_reg & (leaf_listed_reg | fill_wait)) | (leaf_listed_reg & fill_wait);

  // Per slot one-hot owner: never in two queues at once
  queue_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) twice == {NUM_SLOTS{1'b0}});

  queued_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & ~held_reg) == {NUM_SLOTS{1'b0}});

  // A staging release can trail its ray, so it only has to belong to a held slot
  staging_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (staging_release & ~held_reg) == {NUM_SLOTS{1'b0}});

  admit_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) adm_take |-> !held_reg[adm_slot]);

  result_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    com_valid && com_ready |-> held_reg[com_slot]);

  // MSHR merging: one read per allocation, and no release while chained rays remain
  localparam NUM_MSHR = `JRT_NUM_MSHR;
  localparam MSHR_W = `JRT_MSHR_W;

  reg [NUM_MSHR-1:0] mshr_sent_reg;
  reg [`JRT_SLOT_CNT_W-1:0] mshr_chain_reg[0:NUM_MSHR-1];
  reg [`JRT_SLOT_CNT_W-1:0] mshr_joins[0:NUM_MSHR-1];
  reg [`JRT_SLOT_CNT_W-1:0] mshr_leaves[0:NUM_MSHR-1];
  integer m;
  integer e;

  always @(*) begin
    for (m = 0; m < NUM_MSHR; m = m + 1) begin
      mshr_joins[m]  = {`JRT_SLOT_CNT_W{1'b0}};
      mshr_leaves[m] = {`JRT_SLOT_CNT_W{1'b0}};
      for (e = 0; e < 3; e = e + 1) begin
        if (mshr_inc_valid[e] && mshr_inc_id[e*MSHR_W+:MSHR_W] == m[MSHR_W-1:0]) begin
          mshr_joins[m] = mshr_joins[m] + 1'b1;
        end
      end
      for (e = 0; e < 3; e = e + 1) begin
        if (mshr_dec_valid[e] && mshr_dec_id[e*MSHR_W+:MSHR_W] == m[MSHR_W-1:0]) begin
          mshr_leaves[m] = mshr_leaves[m] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mshr_sent_reg <= {NUM_MSHR{1'b0}};
      for (m = 0; m < NUM_MSHR; m = m + 1) mshr_chain_reg[m] <= {`JRT_SLOT_CNT_W{1'b0}};
    end else begin
      for (m = 0; m < NUM_MSHR; m = m + 1) begin
        if (mshr_alloc_valid && mshr_alloc_id == m[MSHR_W-1:0]) begin
          mshr_sent_reg[m]  <= 1'b0;
          mshr_chain_reg[m] <= {`JRT_SLOT_CNT_W{1'b0}};
        end else begin
          // A resetting context's unsent read may be dropped instead
          if ((mshr_rd_valid && mshr_rd_ready && mshr_rd_id == m[MSHR_W-1:0]) ||
              (mshr_drop_valid && mshr_drop_id == m[MSHR_W-1:0]))
            mshr_sent_reg[m] <= 1'b1;
          if (mshr_walk_valid && mshr_walk_error && mshr_walk_id == m[MSHR_W-1:0]) begin
            mshr_chain_reg[m] <= {`JRT_SLOT_CNT_W{1'b0}};
          end else begin
            mshr_chain_reg[m] <= mshr_chain_reg[m] + mshr_joins[m] - mshr_leaves[m];
          end
        end
      end
    end
  end

  mshr_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_rd_valid && mshr_rd_ready |-> !mshr_sent_reg[mshr_rd_id]);

  mshr_release_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_release_valid |-> mshr_chain_reg[mshr_release_id] == {`JRT_SLOT_CNT_W{1'b0}} &&
        mshr_sent_reg[mshr_release_id]);

  mshr_leave_chained :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_dec_valid != 3'b000 |-> mshr_leaves[mshr_dec_id[0+:MSHR_W]] <= mshr_chain_reg[mshr_dec_id[0+:MSHR_W]] &&
        mshr_leaves[mshr_dec_id[MSHR_W+:MSHR_W]] <= mshr_chain_reg[mshr_dec_id[MSHR_W+:MSHR_W]] &&
        mshr_leaves[mshr_dec_id[2*MSHR_W+:MSHR_W]] <= mshr_chain_reg[mshr_dec_id[2*MSHR_W+:MSHR_W]]);

  // Slots in flight through the lookups and pipes. Each set follows its
  // entry and exit events, and its size must match the valid stages.
  wire [NUM_SLOTS-1:0] box_look_in = box_look_enter ? (SLOT_ONE << box_look_enter_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] box_look_out = box_look_exit ? (SLOT_ONE << box_look_exit_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] leaf_look_in = leaf_look_enter ? (SLOT_ONE << leaf_look_enter_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] leaf_look_out = leaf_look_exit ? (SLOT_ONE << leaf_look_exit_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] box_pipe_in = box_pipe_valid ? (SLOT_ONE << box_pipe_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] box_pipe_out = box_out_valid ? (SLOT_ONE << box_out_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] tri_pipe_in = tri_pipe_valid ? (SLOT_ONE << tri_pipe_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] tri_pipe_out = tri_out_valid ? (SLOT_ONE << tri_out_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] box_wb = box_wb_valid ? (SLOT_ONE << box_wb_slot) : {NUM_SLOTS{1'b0}};

  reg [NUM_SLOTS-1:0] box_look_reg;
  reg [NUM_SLOTS-1:0] leaf_look_reg;
  reg [NUM_SLOTS-1:0] box_pipe_reg;
  reg [NUM_SLOTS-1:0] tri_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      box_look_reg  <= {NUM_SLOTS{1'b0}};
      leaf_look_reg <= {NUM_SLOTS{1'b0}};
      box_pipe_reg  <= {NUM_SLOTS{1'b0}};
      tri_pipe_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      box_look_reg  <= (box_look_reg & ~box_look_out) | box_look_in;
      leaf_look_reg <= (leaf_look_reg & ~leaf_look_out) | leaf_look_in;
      box_pipe_reg  <= (box_pipe_reg & ~box_pipe_out) | box_pipe_in;
      tri_pipe_reg  <= (tri_pipe_reg & ~tri_pipe_out) | tri_pipe_in;
    end
  end

  flight_enter_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((box_look_in & box_look_reg) | (leaf_look_in & leaf_look_reg) | (box_pipe_in & box_pipe_reg) |
     (tri_pipe_in & tri_pipe_reg)) == {NUM_SLOTS{1'b0}});

  flight_exit_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((box_look_out & ~box_look_reg) | (leaf_look_out & ~leaf_look_reg) |
     (box_pipe_out & ~box_pipe_reg) | (tri_pipe_out & ~tri_pipe_reg)) == {NUM_SLOTS{1'b0}});

  box_look_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      box_look_reg
  ) == $countones(
      box_look_stages
  ));

  leaf_look_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      leaf_look_reg
  ) == $countones(
      leaf_look_stages
  ));

  box_pipe_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      box_pipe_reg
  ) == $countones(
      box_pipe_stages
  ));

  tri_pipe_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      tri_pipe_reg
  ) == $countones(
      tri_pipe_stages
  ));

  // Deep and shallow box lists, which together make up the box members above
  wire [NUM_SLOTS-1:0] deep_join =
      (deep_enq_valid[0] ? (SLOT_ONE << deep_enq_slot[0+:`JRT_SLOT_W]) : {NUM_SLOTS{1'b0}}) |
      (deep_enq_valid[1] ? (SLOT_ONE << deep_enq_slot[`JRT_SLOT_W+:`JRT_SLOT_W]) : {NUM_SLOTS{1'b0}}) |
      (deep_prio_valid ? (SLOT_ONE << deep_prio_slot) : {NUM_SLOTS{1'b0}}) |
      (deep_front_valid ? (SLOT_ONE << deep_front_slot) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] shallow_join =
      (shallow_enq_valid[0] ? (SLOT_ONE << shallow_enq_slot[0+:`JRT_SLOT_W]) : {NUM_SLOTS{1'b0}}) |
      (shallow_enq_valid[1] ? (SLOT_ONE << shallow_enq_slot[`JRT_SLOT_W+:`JRT_SLOT_W]) :
                              {NUM_SLOTS{1'b0}}) |
      (shallow_prio_valid ? (SLOT_ONE << shallow_prio_slot) : {NUM_SLOTS{1'b0}}) |
      (shallow_front_valid ? (SLOT_ONE << shallow_front_slot) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] deep_leave = deep_deq_valid ? (SLOT_ONE << deep_deq_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] shallow_leave = shallow_deq_valid ? (SLOT_ONE << shallow_deq_slot) : {NUM_SLOTS{1'b0}};

  reg [NUM_SLOTS-1:0] deep_listed_reg;
  reg [NUM_SLOTS-1:0] shallow_listed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      deep_listed_reg    <= {NUM_SLOTS{1'b0}};
      shallow_listed_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      deep_listed_reg    <= (deep_listed_reg & ~deep_leave) | deep_join;
      shallow_listed_reg <= (shallow_listed_reg & ~shallow_leave) | shallow_join;
    end
  end

  deep_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deep_listed_reg & shallow_listed_reg) == {NUM_SLOTS{1'b0}} &&
        (deep_listed_reg | shallow_listed_reg) == box_listed_reg);

  deep_list_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((deep_join & (deep_listed_reg | shallow_listed_reg)) | (shallow_join & (deep_listed_reg | shallow_listed_reg)) |
     (deep_leave & ~deep_listed_reg) | (shallow_leave & ~shallow_listed_reg)) == {NUM_SLOTS{1'b0}});

  // Node cache lists. An append is seen a cycle late, when the lookup result
  // reaches the issuing port, so that the ray is in one place at a time.
  localparam LIST_W = 6;
  localparam [LIST_W-1:0] LIST_OUT = {LIST_W{1'b1}};

  reg [1:0] append_late_reg;
  reg [2*`JRT_SLOT_W-1:0] append_slot_reg;
  reg [2*LIST_W-1:0] append_list_reg;
  reg [NUM_SLOTS-1:0] cached_reg;
  reg [LIST_W-1:0] list_of_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] left_behind;
  reg [NUM_SLOTS-1:0] out_members;
  integer s;

  wire [`JRT_SLOT_W-1:0] append_slot0 = append_slot_reg[0+:`JRT_SLOT_W];
  wire [`JRT_SLOT_W-1:0] append_slot1 = append_slot_reg[`JRT_SLOT_W+:`JRT_SLOT_W];
  wire [NUM_SLOTS-1:0] cache_join =
      (append_late_reg[0] ? (SLOT_ONE << append_slot0) : {NUM_SLOTS{1'b0}}) |
      (append_late_reg[1] ? (SLOT_ONE << append_slot1) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] cache_leave = (replay_valid ? (SLOT_ONE << replay_slot) : {NUM_SLOTS{1'b0}}) |
      (fail_valid ? (SLOT_ONE << fail_slot) : {NUM_SLOTS{1'b0}});
  wire list_out = list_emit_valid || list_wake_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      append_late_reg <= 2'b00;
      cached_reg      <= {NUM_SLOTS{1'b0}};
    end else begin
      append_late_reg <= list_append_valid;
      cached_reg      <= (cached_reg & ~cache_leave) | cache_join;
    end
    append_slot_reg <= list_append_slot;
    append_list_reg <= list_append_list;
    if (list_move_valid) list_of_reg[list_cursor] <= {1'b0, list_move_id};
    if (list_out) list_of_reg[list_cursor] <= LIST_OUT;
    if (append_late_reg[0]) list_of_reg[append_slot0] <= append_list_reg[0+:LIST_W];
    if (append_late_reg[1]) list_of_reg[append_slot1] <= append_list_reg[LIST_W+:LIST_W];
  end

  always @(*) begin
    left_behind = {NUM_SLOTS{1'b0}};
    out_members = {NUM_SLOTS{1'b0}};
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      left_behind[s] = cached_reg[s] && list_of_reg[s] == {1'b0, list_walk_done_id};
      out_members[s] = cached_reg[s] && list_of_reg[s] == LIST_OUT;
    end
  end

  cache_join_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cache_join & cached_reg) == {NUM_SLOTS{1'b0}} &&
        !(append_late_reg == 2'b11 && append_slot0 == append_slot1));

  cache_leave_member :
  assert property (@(posedge clk) disable iff (!rst_n) (cache_leave & ~out_members) == {NUM_SLOTS{1'b0}});

  // The walker takes a ray only from the list it works on
  cache_walk_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_move_valid || list_out |-> cached_reg[list_cursor] && list_of_reg[list_cursor] == list_walk_list);

  // A walked chain leaves no ray behind
  cache_walk_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_walk_done_valid |-> left_behind == {NUM_SLOTS{1'b0}});

  cache_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      out_members
  ) == {29'd0, list_replay_count} + {29'd0, list_fail_count});

  // Result records from the commit handshake to the slot's release. A parked
  // ray's ANYHIT record waits there too, but the parked set already holds its slot.
  reg [NUM_SLOTS-1:0] reported_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reported_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      reported_reg <= (reported_reg & ~(free_valid ? (SLOT_ONE << free_slot) : {NUM_SLOTS{1'b0}})) |
                      ((com_valid && com_ready && com_status != `JRT_ST_ANYHIT) ?
                       (SLOT_ONE << com_slot) : {NUM_SLOTS{1'b0}});
    end
  end

  // Places followed by their entry and exit events
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  // Sets 0 to 7 are the intake setup queue, setup issue, jrt_setup, the line
  // queue, the instance queue, the instance step, the object queue and the
  // commit compare. Set 13 is the held instance records.
  localparam SET_JOB = 8;
  localparam SET_TRACKER = 9;
  localparam SET_BOX_REISSUE = 10;
  localparam SET_LEAF_REISSUE = 11;
  localparam SET_POP = 12;
  localparam SET_HOLD = 13;

  // The slot queue behind the box reissue queue and the held record lists show
  // no count, and the fill trackers are counted per context
  localparam [NUM_SETS-1:0] SET_SIZED =
      ~(({{(NUM_SETS - 1) {1'b0}}, 1'b1} << SET_TRACKER) |
        ({{(NUM_SETS - 1) {1'b0}}, 1'b1} << SET_BOX_REISSUE) |
        ({{(NUM_SETS - 1) {1'b0}}, 1'b1} << SET_HOLD));

  reg [NUM_SLOTS-1:0] set_reg[0:NUM_SETS-1];
  reg [NUM_SLOTS-1:0] set_in[0:NUM_SETS-1];
  reg [NUM_SLOTS-1:0] set_out[0:NUM_SETS-1];
  reg [NUM_SETS-1:0] set_stale;
  reg [NUM_SETS-1:0] set_miscount;
  reg [CNT_W-1:0] trackers;
  integer t;
  integer c;

  wire [NUM_SLOTS-1:0] job_fin_in = job_fin_valid ? (SLOT_ONE << job_fin_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] job_done_out = job_done_valid ? (SLOT_ONE << job_done_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] land_out = land_valid ? (SLOT_ONE << land_slot) : {NUM_SLOTS{1'b0}};
  wire [NUM_SLOTS-1:0] pop_fill_out = pop_fill_valid ? (SLOT_ONE << pop_fill_slot) : {NUM_SLOTS{1'b0}};

  // Two lanes of one place must never carry the same slot in one cycle
  wire job_lanes_clash =
      (set_enter_valid[SET_JOB] && job_fin_valid &&
       set_enter_slot[SET_JOB*SLOT_W+:SLOT_W] == job_fin_slot) ||
      (set_exit_valid[SET_JOB] && job_done_valid &&
       set_exit_slot[SET_JOB*SLOT_W+:SLOT_W] == job_done_slot);

  always @(*) begin
    trackers = {CNT_W{1'b0}};
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) begin
      trackers = trackers + {{(CNT_W - `JRT_CAP_W) {1'b0}}, fill_trackers[c*`JRT_CAP_W+:`JRT_CAP_W]};
    end

    for (t = 0; t < NUM_SETS; t = t + 1) begin
      set_in[t] = set_enter_valid[t] ? (SLOT_ONE << set_enter_slot[t*SLOT_W+:SLOT_W]) :
                                       {NUM_SLOTS{1'b0}};
      set_out[t] = set_exit_valid[t] ? (SLOT_ONE << set_exit_slot[t*SLOT_W+:SLOT_W]) :
                                       {NUM_SLOTS{1'b0}};
    end
    set_in[SET_JOB] = set_in[SET_JOB] | job_fin_in;
    set_out[SET_JOB] = set_out[SET_JOB] | job_done_out;
    set_out[SET_TRACKER] = set_out[SET_TRACKER] | land_out;
    set_out[SET_POP] = set_out[SET_POP] | pop_fill_out;

    for (t = 0; t < NUM_SETS; t = t + 1) begin
      set_stale[t] = ((set_in[t] & set_reg[t]) | (set_out[t] & ~set_reg[t])) != {NUM_SLOTS{1'b0}};
      set_miscount[t] = SET_SIZED[t] && $countones(set_reg[t]) != set_size[t*CNT_W+:CNT_W];
    end
    set_stale[SET_JOB] = set_stale[SET_JOB] || job_lanes_clash;
    set_miscount[SET_TRACKER] = $countones(set_reg[SET_TRACKER]) != trackers;
  end

  always @(posedge clk) begin
    for (t = 0; t < NUM_SETS; t = t + 1) begin
      if (!rst_n) begin
        set_reg[t] <= {NUM_SLOTS{1'b0}};
      end else begin
        set_reg[t] <= (set_reg[t] & ~set_out[t]) | set_in[t];
      end
    end
  end

  // A slot enters a place from outside, and only a member leaves it
  set_enter_exit :
  assert property (@(posedge clk) disable iff (!rst_n) set_stale == {NUM_SETS{1'b0}});

  // Where the unit counts its slots, the place holds exactly that many
  set_size_match :
  assert property (@(posedge clk) disable iff (!rst_n) set_miscount == {NUM_SETS{1'b0}});

  // The box reissue queue shows only its waiting slots, not the one offered
  reissue_followed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (box_reissue & ~set_reg[SET_BOX_REISSUE]) == {NUM_SLOTS{1'b0}});

  reg [NUM_SLOTS-1:0] stage_place[0:NUM_STAGES-1];
  integer g;

  always @(*) begin
    for (g = 0; g < NUM_STAGES; g = g + 1) begin
      stage_place[g] = stage_valid[g] ? (SLOT_ONE << stage_slot[g*SLOT_W+:SLOT_W]) :
                                        {NUM_SLOTS{1'b0}};
    end
  end

  // Every place together. A held slot is in exactly one place in every cycle,
  // because every hand-off between units passes through a followed register.
  localparam FIXED_PLACES = 8;
  localparam PLACES = FIXED_PLACES + NUM_SETS + NUM_STAGES;

  reg [NUM_SLOTS-1:0] place[0:PLACES-1];
  reg [NUM_SLOTS-1:0] placed;
  reg [NUM_SLOTS-1:0] placed_twice;
  integer q;

  always @(*) begin
    place[0] = queued;
    place[1] = box_look_reg;
    place[2] = leaf_look_reg;
    place[3] = box_pipe_reg;
    place[4] = box_wb;
    place[5] = tri_pipe_reg;
    place[6] = cached_reg;
    place[7] = reported_reg;
    for (q = 0; q < NUM_SETS; q = q + 1) begin
      place[FIXED_PLACES+q] = set_reg[q];
    end
    for (q = 0; q < NUM_STAGES; q = q + 1) begin
      place[FIXED_PLACES+NUM_SETS+q] = stage_place[q];
    end

    placed = {NUM_SLOTS{1'b0}};
    placed_twice = {NUM_SLOTS{1'b0}};
    for (q = 0; q < PLACES; q = q + 1) begin
      placed_twice = placed_twice | (placed & place[q]);
      placed = placed | place[q];
    end
  end

  wire [NUM_SLOTS-1:0] lost = held_reg & ~placed;

  place_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) placed_twice == {NUM_SLOTS{1'b0}});

  placed_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) (placed & ~held_reg) == {NUM_SLOTS{1'b0}});

  slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost == {NUM_SLOTS{1'b0}});

  // A slot is released from the result unit and from nowhere else
  wire [NUM_SLOTS-1:0] unreleased = placed & ~reported_reg;

  release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> held_reg[free_slot] && reported_reg[free_slot] && !unreleased[free_slot]);

  // A picked ray leaves its list and is in no other place
  wire [NUM_SLOTS-1:0] elsewhere_box = placed & ~box_listed_reg;
  wire [NUM_SLOTS-1:0] elsewhere_leaf = placed & ~leaf_listed_reg;
  wire [NUM_SLOTS-1:0] elsewhere_setup = placed & ~setup_listed_reg;

  box_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    box_pick_valid |-> held_reg[box_pick_slot] && !elsewhere_box[box_pick_slot]);

  leaf_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_take |-> held_reg[leaf_pick_slot] && !elsewhere_leaf[leaf_pick_slot]);

  setup_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_take |-> held_reg[setup_pick_slot] && !elsewhere_setup[setup_pick_slot]);

  // Name the slot and its places, since the assertions alone do not
  integer report_slot;
  integer report_place;

  always @(posedge clk) begin
    if (rst_n) begin
      if (free_valid && !reported_reg[free_slot]) begin
        $display("jrt_top_chk: slot %0d released with no result record", free_slot);
      end
      if (free_valid && unreleased[free_slot]) begin
        $display("jrt_top_chk: slot %0d released while in another place", free_slot);
      end
      for (report_slot = 0; report_slot < NUM_SLOTS; report_slot = report_slot + 1) begin
        if (lost[report_slot]) begin
          $display("jrt_top_chk: slot %0d held and in no place", report_slot);
        end
        if (box_reissue[report_slot] && !set_reg[SET_BOX_REISSUE][report_slot]) begin
          $display("jrt_top_chk: slot %0d waits for a box reissue it never joined", report_slot);
        end
        if (placed_twice[report_slot]) begin
          for (report_place = 0; report_place < PLACES; report_place = report_place + 1) begin
            if (place[report_place][report_slot]) begin
              $display("jrt_top_chk: slot %0d in place %0d", report_slot, report_place);
            end
          end
        end
      end
      for (report_place = 0; report_place < NUM_SETS; report_place = report_place + 1) begin
        if (set_stale[report_place] || set_miscount[report_place]) begin
          $display("jrt_top_chk: place %0d holds %0d slots against %0d, out of turn %0d",
                   FIXED_PLACES + report_place, $countones(set_reg[report_place]),
                   set_size[report_place*CNT_W+:CNT_W], set_stale[report_place]);
        end
      end
    end
  end

  // Test plan cover points
  localparam PORTS = `JRT_NUM_PORTS;
  localparam REQ_W = `JRT_REQ_W;
  localparam RES_W = `JRT_RES_W;
  localparam DIST_W = `JRT_STK_DIST_W;

  reg [PORTS-1:0] ray_beat_reg;
  reg [NUM_SLOTS*`JRT_CTX_W-1:0] slot_ctx_reg;
  reg [15:0] status_seen;
  reg axis_parallel;
  reg [3:0] node_types;
  reg face_entry;
  reg drain_parked;
  integer p;
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      ray_beat_reg <= {PORTS{1'b0}};
    end else begin
      ray_beat_reg <= ray_beat_reg ^ (s_ray_valid & s_ray_ready);
    end
    if (adm_take) slot_ctx_reg[adm_slot*`JRT_CTX_W+:`JRT_CTX_W] <= adm_ctx;
  end

  always @(*) begin
    status_seen   = 16'd0;
    axis_parallel = 1'b0;
    for (p = 0; p < PORTS; p = p + 1) begin
      if (m_res_valid[p] && m_res_ready[p] && !m_res_last[p]) begin
        status_seen[m_res_data[p*RES_W+32+:4]] = 1'b1;
      end
      if (s_ray_valid[p] && s_ray_ready[p] && !ray_beat_reg[p]) begin
        if ((s_ray_data[p*REQ_W+96+:31] == 31'd0 || s_ray_data[p*REQ_W+128+:31] == 31'd0 ||
             s_ray_data[p*REQ_W+160+:31] == 31'd0) &&
            !(s_ray_data[p*REQ_W+96+:31] == 31'd0 && s_ray_data[p*REQ_W+128+:31] == 31'd0 &&
              s_ray_data[p*REQ_W+160+:31] == 31'd0)) begin
          axis_parallel = 1'b1;
        end
      end
    end

    node_types = 4'd0;
    face_entry = 1'b0;
    for (k = 0; k < 4; k = k + 1) begin
      if (box_pipe_valid) begin
        node_types[box_pipe_node[`JRT_NODE_META_LSB+8*k+:2]] = 1'b1;
      end
      if (box_out_valid && box_out_child_valid[k] && box_out_child_dist[k*DIST_W+:DIST_W-1] == 0) begin
        face_entry = 1'b1;
      end
    end

    drain_parked = 1'b0;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      if (parked[k] && ctx_state[slot_ctx_reg[k*`JRT_CTX_W+:`JRT_CTX_W]*`JRT_CST_W+:`JRT_CST_W] ==
          `JRT_CST_DRAINING) begin
        drain_parked = 1'b1;
      end
    end
  end

  // Exact binary32 value and exact decoded node plane, in units of 2^-149
  function automatic logic signed [299:0] exact_value(input logic [31:0] value);
    logic signed [299:0] magnitude;
    magnitude = $signed({276'd0, value[30:23] != 8'd0, value[22:0]});
    if (value[30:23] != 8'd0) magnitude = magnitude <<< (value[30:23] - 8'd1);
    exact_value = value[31] ? -magnitude : magnitude;
  endfunction

  function automatic logic signed [299:0] exact_plane(input logic [31:0] origin,
                                                     input logic [7:0] scale,
                                                     input logic [7:0] bound);
    exact_plane = exact_value(origin) + ($signed({292'd0, bound}) <<< (scale + 9'd22));
  endfunction

  // Children whose stored box holds the ray origin on one of its faces
  reg [3:0] on_face;
  reg within_box;
  reg touching;
  reg signed [299:0] position;
  reg signed [299:0] low;
  reg signed [299:0] high;
  integer axis;
  integer child;

  always @(*) begin
    for (child = 0; child < 4; child = child + 1) begin
      within_box = 1'b1;
      touching   = 1'b0;
      for (axis = 0; axis < 3; axis = axis + 1) begin
        position = exact_value(box_pipe_org[32*axis+:32]);
        low = exact_plane(box_pipe_node[32*axis+:32], box_pipe_node[96+8*axis+:8],
                          box_pipe_node[`JRT_NODE_BOUNDS_LSB+48*child+8*axis+:8]);
        high = exact_plane(box_pipe_node[32*axis+:32], box_pipe_node[96+8*axis+:8],
                           box_pipe_node[`JRT_NODE_BOUNDS_LSB+48*child+24+8*axis+:8]);
        within_box = within_box && low <= position && position <= high;
        touching = touching || position == low || position == high;
      end
      on_face[child] = within_box && touching &&
          box_pipe_node[`JRT_NODE_META_LSB+8*child+:2] != `JRT_TYPE_EMPTY;
    end
  end

  // Held by slot, which has one node in the box pipe at a time
  reg [3:0] on_face_slot[0:NUM_SLOTS-1];
  reg [4*`JRT_OFFSET_W-1:0] offset_slot[0:NUM_SLOTS-1];

  always @(posedge clk) begin
    if (box_pipe_valid) begin
      on_face_slot[box_pipe_slot] <= on_face;
      offset_slot[box_pipe_slot]  <= box_pipe_node[`JRT_NODE_OFFS_LSB+:4*`JRT_OFFSET_W];
    end
  end

  // A passing lane whose child had the origin on its face
  reg face_pass;
  integer lane;

  always @(*) begin
    face_pass = 1'b0;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      for (child = 0; child < 4; child = child + 1) begin
        if (box_out_valid && box_out_child_valid[lane] && on_face_slot[box_out_slot][child] &&
            box_out_child_offset[`JRT_OFFSET_W*lane+:`JRT_OFFSET_W] ==
            offset_slot[box_out_slot][`JRT_OFFSET_W*child+:`JRT_OFFSET_W]) begin
          face_pass = 1'b1;
        end
      end
    end
  end

  cover_status_hit :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_HIT]);
  cover_status_miss :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_MISS]);
  cover_status_anyhit :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_ANYHIT]);
  cover_status_retry :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_RETRY]);
  cover_status_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_REJECTED]);
  cover_status_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_INVALID]);
  cover_status_mem_error :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_MEM_ERROR]);
  cover_status_stack_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_STACK_OVF]);
  cover_status_bvh_error :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_BVH_ERROR]);
  cover_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) status_seen[`JRT_ST_ABORTED]);

  cover_node_empty_child :
  cover property (@(posedge clk) disable iff (!rst_n) node_types[`JRT_TYPE_EMPTY]);
  cover_node_internal_child :
  cover property (@(posedge clk) disable iff (!rst_n) node_types[`JRT_TYPE_INTERNAL]);
  cover_node_leaf_child :
  cover property (@(posedge clk) disable iff (!rst_n) node_types[`JRT_TYPE_LEAF]);
  cover_node_instance_child :
  cover property (@(posedge clk) disable iff (!rst_n) node_types[`JRT_TYPE_INSTANCE]);
  cover_triangle_record :
  cover property (@(posedge clk) disable iff (!rst_n) tri_pipe_valid);
  cover_instance_record :
  cover property (@(posedge clk) disable iff (!rst_n) inst_take);

  cover_axis_parallel_ray :
  cover property (@(posedge clk) disable iff (!rst_n) axis_parallel);
  cover_origin_on_box_face :
  cover property (@(posedge clk) disable iff (!rst_n) face_pass);
  cover_zero_entry_distance :
  cover property (@(posedge clk) disable iff (!rst_n) face_entry);
  cover_origin_on_triangle_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
    tri_out_valid && tri_out_candidate && tri_out_t[30:0] == 31'd0 &&
        (tri_out_u[30:0] == 31'd0 || tri_out_v[30:0] == 31'd0));
  cover_spill_at_eight_fill_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    spill_go && spill_depth == `JRT_STACK_RING && fill_wait != {NUM_SLOTS{1'b0}});
  cover_slverr_mid_traversal :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_r_take && axi_rresp == 2'b10 && box_list_ready != {`JRT_NUM_CTX{1'b0}});
  cover_drain_with_parked :
  cover property (@(posedge clk) disable iff (!rst_n) drain_parked);

  // The stack leaves its pop entry undefined when nothing was found, so no lane
  // of the pop step may act on the entry then
  pop_entry_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_entry_lanes != 3'b000 |-> pop_result_valid && pop_result_found);

  // Control field groups. Lanes 0 to 4 are box writeback, pop, leaf step,
  // instance entry and commit, and commit only advances the park sequence.
  // The top level wires each lane only to the groups listed here, so a field
  // outside them would be lost.
  localparam [27:0] LANE_GROUPS = {7'b0111100, 7'b0010000, 7'b0011100, 7'b0011000};

  genvar ctl_lane;
  generate
    for (ctl_lane = 0; ctl_lane < 4; ctl_lane = ctl_lane + 1) begin : g_ctl_lane
      ctl_lane_fields_wired :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctl_lane_valid[ctl_lane] |->
            (ctl_lane_fields[ctl_lane*7+:7] & ~LANE_GROUPS[ctl_lane*7+:7]) == 7'b0);
    end

    // A late write would land on the next ray admitted to the slot
    for (ctl_lane = 0; ctl_lane < 5; ctl_lane = ctl_lane + 1) begin : g_ctl_held
      ctl_write_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctl_lane_valid[ctl_lane] |-> held_reg[ctl_lane_slot[ctl_lane*SLOT_W+:SLOT_W]]);
    end
  endgenerate

endmodule

bind jrt_top jrt_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adm_take(adm_take),
    .adm_slot(adm_slot),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .box_q_pending(box_q_pending),
    .leaf_q_pending(leaf_q_pending),
    .pop_pending(pop_pending),
    .end_pending(end_pending),
    .parked(parked),
    .rsm_pending(rsm_pending),
    .box_pick_valid(box_pick_valid && box_pick_ready),
    .box_pick_slot(box_pick_slot),
    .leaf_pick_valid(leaf_pick_valid),
    .leaf_pick_ready(leaf_pick_ready),
    .leaf_pick_slot(leaf_pick_slot),
    .setup_pick_valid(setup_pick_valid),
    .setup_pick_ready(setup_pick_ready),
    .setup_pick_slot(setup_pick_slot),
    .com_valid(com_valid),
    .com_ready(com_ready),
    .com_slot(com_slot),
    .com_status(com_status),
    .setup_enq_valid(u_setup_lists.s_enq_valid[0] && u_setup_lists.s_enq_ready[0]),
    .setup_enq_slot(u_setup_lists.s_enq_slot),
    .box_enq_valid(u_deep_lists.s_enq_valid[0] && u_deep_lists.s_enq_ready[0]),
    .box_enq_slot(u_deep_lists.s_enq_slot[`JRT_SLOT_W-1:0]),
    .box_enq2_valid(u_deep_lists.s_enq_valid[1] && u_deep_lists.s_enq_ready[1]),
    .box_enq2_slot(u_deep_lists.s_enq_slot[2*`JRT_SLOT_W-1:`JRT_SLOT_W]),
    .box_prio_valid(u_deep_lists.s_prio_valid),
    .box_prio_slot(u_deep_lists.s_prio_slot),
    .box_front_valid(u_deep_lists.s_front_valid),
    .box_front_slot(u_deep_lists.s_front_slot),
    .leaf_enq_valid(u_leaf_lists.s_enq_valid[0] && u_leaf_lists.s_enq_ready[0]),
    .leaf_enq_slot(u_leaf_lists.s_enq_slot[`JRT_SLOT_W-1:0]),
    .leaf_enq2_valid(u_leaf_lists.s_enq_valid[1] && u_leaf_lists.s_enq_ready[1]),
    .leaf_enq2_slot(u_leaf_lists.s_enq_slot[2*`JRT_SLOT_W-1:`JRT_SLOT_W]),
    .leaf_prio_valid(u_leaf_lists.s_prio_valid),
    .leaf_prio_slot(u_leaf_lists.s_prio_slot),
    .leaf_front_valid(u_leaf_lists.s_front_valid),
    .leaf_front_slot(u_leaf_lists.s_front_slot),
    .fill_wait(u_stack.u_spill.wait_reg),
    .box_reissue(u_box_ctrl.reissue_pending),
    .staging_release(u_box_ctrl.order_pending),
    .mshr_alloc_valid(u_cache.u_mshr.s_alloc_valid),
    .mshr_alloc_id(u_cache.u_mshr.s_alloc_id),
    .mshr_rd_valid(u_cache.u_mshr.m_rd_valid),
    .mshr_rd_ready(u_cache.u_mshr.m_rd_ready),
    .mshr_rd_id(u_cache.u_mshr.m_rd_id),
    .mshr_drop_valid(u_cache.u_mshr.m_drop_valid),
    .mshr_drop_id(u_cache.u_mshr.m_drop_id),
    .mshr_inc_valid(u_cache.u_mshr.s_inc_valid),
    .mshr_inc_id(u_cache.u_mshr.s_inc_id),
    .mshr_dec_valid(u_cache.u_mshr.s_dec_valid),
    .mshr_dec_id(u_cache.u_mshr.s_dec_id),
    .mshr_walk_valid(u_cache.u_mshr.s_walk_done_valid),
    .mshr_walk_id(u_cache.u_mshr.s_walk_done_id),
    .mshr_walk_error(u_cache.u_mshr.s_walk_done_error),
    .mshr_release_valid(u_cache.u_mshr.release_valid),
    .mshr_release_id(u_cache.u_mshr.release_id),
    .s_ray_valid(s_ray_valid),
    .s_ray_ready(s_ray_ready),
    .s_ray_data(s_ray_data),
    .m_res_valid(m_res_valid),
    .m_res_ready(m_res_ready),
    .m_res_last(m_res_last),
    .m_res_data(m_res_data),
    .adm_ctx(adm_ctx),
    .box_pipe_valid(box_pipe_valid),
    .box_pipe_node(box_pipe_node),
    .box_out_valid(box_out_valid),
    .box_out_child_valid(box_out_child_valid),
    .box_out_child_dist(box_out_child_dist),
    .box_pipe_org(box_pipe_org),
    .box_out_child_offset(box_out_child_offset),
    .tri_pipe_valid(tri_pipe_valid),
    .tri_out_valid(tri_out_valid),
    .tri_out_candidate(tri_out_candidate),
    .tri_out_t(tri_out_t),
    .tri_out_u(tri_out_u),
    .tri_out_v(tri_out_v),
    .inst_take(inst_valid && inst_ready),
    .spill_go(u_stack.spill_go),
    .spill_depth(u_stack.push_depth),
    .axi_r_take(m_axi_rvalid && m_axi_rready),
    .axi_rresp(m_axi_rresp),
    .box_list_ready(box_list_ready),
    .ctx_state(ctx_state),
    .box_look_enter((box_pick_valid && box_pick_ready) || u_box_ctrl.reissue_go),
    .box_look_enter_slot(u_box_ctrl.reissue_go ? u_box_ctrl.reissue_q_slot : box_pick_slot),
    .box_look_exit(u_box_ctrl.d_valid_reg[6]),
    .box_look_exit_slot(u_box_ctrl.r_slot),
    .box_look_stages({
      u_box_ctrl.a_valid_reg, u_box_ctrl.b_valid_reg, u_box_ctrl.c_valid_reg, u_box_ctrl.d_valid_reg
    }),
    .leaf_look_enter(u_leaf_ctrl.credit_take),
    .leaf_look_enter_slot(u_leaf_ctrl.issue_slot),
    .leaf_look_exit(u_leaf_ctrl.d_valid_reg[6] || u_leaf_ctrl.d_resume_reg[6]),
    .leaf_look_exit_slot(u_leaf_ctrl.r_slot),
    .leaf_look_stages({
      u_leaf_ctrl.a_valid_reg,
      u_leaf_ctrl.b_valid_reg,
      u_leaf_ctrl.c_valid_reg,
      u_leaf_ctrl.d_valid_reg | u_leaf_ctrl.d_resume_reg
    }),
    .box_pipe_slot(box_pipe_tag[`JRT_SLOT_W-1:0]),
    .box_out_slot(box_out_tag[`JRT_SLOT_W-1:0]),
    .box_pipe_stages(u_box_pipe.valid_reg),
    .box_wb_valid(u_box_ctrl.w1_valid_reg),
    .box_wb_slot(u_box_ctrl.w1_slot_reg),
    .tri_pipe_slot(tri_pipe_tag[`JRT_SLOT_W-1:0]),
    .tri_out_slot(tri_out_tag[`JRT_SLOT_W-1:0]),
    .tri_pipe_stages(u_tri_pipe.valid_reg),
    .deep_enq_valid(u_deep_lists.u_lists.s_enq_valid & u_deep_lists.u_lists.s_enq_ready),
    .deep_enq_slot(u_deep_lists.u_lists.s_enq_slot),
    .deep_prio_valid(u_deep_lists.u_lists.s_prio_valid),
    .deep_prio_slot(u_deep_lists.u_lists.s_prio_slot),
    .deep_front_valid(u_deep_lists.u_lists.s_front_valid),
    .deep_front_slot(u_deep_lists.u_lists.s_front_slot),
    .deep_deq_valid(u_deep_lists.deep_deq),
    .deep_deq_slot(u_deep_lists.deep_slot),
    .shallow_enq_valid(u_box_lists.s_enq_valid & u_box_lists.s_enq_ready),
    .shallow_enq_slot(u_box_lists.s_enq_slot),
    .shallow_prio_valid(u_box_lists.s_prio_valid),
    .shallow_prio_slot(u_box_lists.s_prio_slot),
    .shallow_front_valid(u_box_lists.s_front_valid),
    .shallow_front_slot(u_box_lists.s_front_slot),
    .shallow_deq_valid(u_box_lists.s_deq_valid),
    .shallow_deq_slot(u_box_lists.m_deq_slot),
    .list_append_valid(u_cache.u_lists.s_append_valid),
    .list_append_slot(u_cache.u_lists.s_append_slot),
    .list_append_list(u_cache.u_lists.s_append_list),
    .list_walk_list(u_cache.u_lists.list_reg),
    .list_cursor(u_cache.u_lists.cursor_reg),
    .list_move_valid(u_cache.u_lists.head_move),
    .list_move_id(u_cache.u_lists.s_probe_id),
    .list_emit_valid(u_cache.u_lists.emit),
    .list_wake_valid(u_cache.u_lists.head_wake),
    .list_walk_done_valid(u_cache.u_lists.m_walk_done_valid),
    .list_walk_done_id(u_cache.u_lists.m_walk_done_id),
    .list_replay_count(u_cache.u_lists.replay_count),
    .list_fail_count(u_cache.u_lists.fail_count),
    .replay_valid(replay_valid),
    .replay_slot(replay_slot),
    .fail_valid(fail_valid),
    .fail_slot(fail_slot),
    // Places 13 to 0: held instance records, stack pop, leaf and box reissue
    // queues, fill trackers, commit jobs, commit compare, object queue,
    // instance step, instance queue, line queue, jrt_setup, setup issue and
    // the intake setup queue
    .set_enter_valid({
      u_leaf_ctrl.hold_enter,
      pop_valid && pop_ready,
      replay_valid && replay_leaf && replay_chained,
      replay_valid && !replay_leaf && replay_chained,
      u_stack.u_spill.frd_take,
      u_commit.decide && u_commit.need_job,
      tri_out_valid,
      u_inst_ctrl.x_enter,
      inst_valid && inst_ready,
      u_leaf_ctrl.r_push_inst,
      u_leaf_ctrl.r_push,
      setup_in_valid && setup_in_ready,
      setup_pick_valid && setup_pick_ready,
      adm_take
    }),
    .set_enter_slot({
      u_leaf_ctrl.hold_enter_slot,
      pop_slot,
      replay_slot,
      replay_slot,
      u_stack.u_spill.fetch_slot_reg,
      u_commit.d_slot,
      tri_out_tag[`JRT_SLOT_W-1:0],
      xf_out_tag[`JRT_SLOT_W-1:0],
      inst_slot,
      u_leaf_ctrl.r_slot,
      u_leaf_ctrl.r_slot,
      u_setup_ctrl.pick_obj ? obj_slot : u_setup_ctrl.world_slot,
      setup_pick_slot,
      adm_slot
    }),
    .set_exit_valid({
      u_leaf_ctrl.issue_hold,
      pop_rvalid,
      u_leaf_ctrl.u_leaf_pick.reissue_take,
      u_box_ctrl.reissue_go,
      u_stack.u_spill.ret_end,
      u_commit.res_fire,
      u_commit.cmp_valid,
      obj_valid && obj_ready,
      xf_out_valid,
      inst_valid && inst_ready,
      u_leaf_ctrl.tri_take,
      setup_out_valid && setup_out_ready,
      u_setup_ctrl.world_valid && u_setup_ctrl.world_ready,
      intake_setup_valid && intake_setup_ready
    }),
    .set_exit_slot({
      u_leaf_ctrl.issue_slot,
      pop_rslot,
      u_leaf_ctrl.u_leaf_pick.reissue_slot,
      u_box_ctrl.reissue_q_slot,
      u_stack.u_spill.trk_slot_reg[u_stack.u_spill.ret_trk],
      res_slot,
      u_commit.pass_slot,
      obj_slot,
      xf_out_tag[`JRT_SLOT_W-1:0],
      inst_slot,
      tri_rd_slot,
      u_setup_ctrl.w_slot,
      u_setup_ctrl.world_slot,
      intake_setup_slot
    }),
    .set_size({
      {`JRT_SLOT_CNT_W{1'b0}},
      `JRT_SLOT_CNT_W'(u_stack.read_valid_reg) + `JRT_SLOT_CNT_W'(u_stack.result_valid_reg),
      `JRT_SLOT_CNT_W'(u_leaf_ctrl.u_leaf_pick.reissue_stored_reg) +
          `JRT_SLOT_CNT_W'(u_leaf_ctrl.u_leaf_pick.reissue_read_reg) +
          `JRT_SLOT_CNT_W'(u_leaf_ctrl.u_leaf_pick.reissue_held_reg),
      {(2 * `JRT_SLOT_CNT_W) {1'b0}},
      `JRT_SLOT_CNT_W'(u_commit.u_list.count_reg) + `JRT_SLOT_CNT_W'(u_commit.join_valid_reg) +
          `JRT_SLOT_CNT_W'($countones(u_commit.busy_reg)) + `JRT_SLOT_CNT_W'(u_commit.bound_valid_reg) +
          `JRT_SLOT_CNT_W'($countones(u_commit.u_bound.valid_reg)) +
          `JRT_SLOT_CNT_W'(u_commit.done_valid_reg),
      `JRT_SLOT_CNT_W'($countones(u_commit.u_cmp.valid_reg)),
      `JRT_SLOT_CNT_W'(u_inst_ctrl.u_obj_queue.count_reg),
      `JRT_SLOT_CNT_W'(u_inst_ctrl.OBJ_DEPTH) - `JRT_SLOT_CNT_W'(u_inst_ctrl.credit_reg) -
          `JRT_SLOT_CNT_W'(u_inst_ctrl.u_obj_queue.count_reg),
      `JRT_SLOT_CNT_W'(u_leaf_ctrl.u_inst_queue.count_reg),
      `JRT_SLOT_CNT_W'(u_leaf_ctrl.queue_valid_reg),
      `JRT_SLOT_CNT_W'($countones(
          {u_setup.busy_reg, u_setup.mul_valid_reg}
      )) + `JRT_SLOT_CNT_W'(u_setup.u_out_fifo.count_reg),
      `JRT_SLOT_CNT_W'(u_setup_ctrl.WORLD_DEPTH) - `JRT_SLOT_CNT_W'(u_setup_ctrl.credit_reg),
      `JRT_SLOT_CNT_W'(u_intake.u_setup_queue.count_reg)
    }),
    .job_fin_valid(fin_set_valid),
    .job_fin_slot(fin_set_slot),
    .job_done_valid(done_valid && done_ready),
    .job_done_slot(done_slot),
    .land_valid(u_stack.land_done),
    .land_slot(u_stack.land_slot),
    .pop_fill_valid(u_stack.read_valid_reg && u_stack.pop_fill),
    .pop_fill_slot(u_stack.read_slot_reg),
    .fill_trackers(u_stack.u_spill.m_ctx_fills),
    // Registers 8 to 0: stack end, fill landed, commit step, triangle issue,
    // and the outputs of the resume, end, pop, leaf and box queues
    .stage_valid({
      stack_end_valid,
      repop_valid,
      step_valid && step_kind != `JRT_STEP_WAIT,
      tri_pipe_valid,
      rsm_enq_valid,
      u_finish_ctrl.end_q_valid,
      pop_valid,
      leaf_q_valid,
      box_q_valid
    }),
    .stage_slot({
      stack_end_slot,
      repop_slot,
      step_slot,
      tri_pipe_tag[`JRT_SLOT_W-1:0],
      rsm_enq_slot,
      u_finish_ctrl.end_q_slot,
      pop_slot,
      leaf_q_slot,
      box_q_slot
    }),
    .pop_result_valid(pop_rvalid),
    .pop_result_found(pop_found),
    .pop_entry_lanes({pop_ctl_valid, pop_box_valid, pop_leaf_valid}),
    .ctl_lane_valid({park_valid, inst_ctl_valid, step_ctl_valid, pop_ctl_valid, box_ctl_valid}),
    .ctl_lane_slot({rec_slot, inst_ctl_slot, step_ctl_slot, pop_ctl_slot, box_ctl_slot}),
    .ctl_lane_fields({inst_ctl_fields, step_ctl_fields, pop_ctl_fields, box_ctl_fields})
);
