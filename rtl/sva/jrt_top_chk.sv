// Slot ownership at the top level: a held slot waits in at most one queue, list,
// fill wait or parked state, and is handed out, queued or picked only while held.
// Also the MSHR merging rules and the test plan's cover points.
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
    input                      leaf_enq_valid,
    input [   `JRT_SLOT_W-1:0] leaf_enq_slot,
    input                      leaf_prio_valid,
    input [   `JRT_SLOT_W-1:0] leaf_prio_slot,
    input [`JRT_NUM_SLOTS-1:0] fill_wait,
    input [`JRT_NUM_SLOTS-1:0] box_reissue,
    input [`JRT_NUM_SLOTS-1:0] leaf_reissue,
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
    input                     deep_deq_valid,
    input [  `JRT_SLOT_W-1:0] deep_deq_slot,
    input [              1:0] shallow_enq_valid,
    input [2*`JRT_SLOT_W-1:0] shallow_enq_slot,
    input                     shallow_prio_valid,
    input [  `JRT_SLOT_W-1:0] shallow_prio_slot,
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
    input [  `JRT_SLOT_W-1:0] fail_slot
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
      (box_prio_valid ? (SLOT_ONE << box_prio_slot) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] leaf_join = (leaf_enq_valid ? (SLOT_ONE << leaf_enq_slot) : {NUM_SLOTS{1'b0}}) |
      (leaf_prio_valid ? (SLOT_ONE << leaf_prio_slot) : {NUM_SLOTS{1'b0}});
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
  wire [NUM_SLOTS-1:0] reissue = box_reissue | leaf_reissue;
  wire [NUM_SLOTS-1:0] queued = box_q_pending | leaf_q_pending | pop_pending | fin_pending |
                                end_pending | parked | rsm_pending | listed | fill_wait | reissue;
  wire [NUM_SLOTS-1:0] twice =
      (box_q_pending & (leaf_q_pending | pop_pending | fin_pending | end_pending | parked |
                        rsm_pending | listed | fill_wait)) |
      (leaf_q_pending & (pop_pending | fin_pending | end_pending | parked | rsm_pending | listed |
                         fill_wait)) |
      (pop_pending & (fin_pending | end_pending | parked | rsm_pending | listed | fill_wait)) |
      (fin_pending & (end_pending | parked | rsm_pending | listed | fill_wait)) |
      (end_pending & (parked | rsm_pending | listed | fill_wait)) |
      (parked & (rsm_pending | listed | fill_wait)) | (rsm_pending & (listed | fill_wait)) |
      (setup_listed_reg & (box_listed_reg | leaf_listed_reg | fill_wait)) |
      (box_listed_reg & (leaf_listed_reg | fill_wait)) | (leaf_listed_reg & fill_wait) |
      (reissue & (box_q_pending | leaf_q_pending | pop_pending | fin_pending | end_pending |
                  parked | rsm_pending | listed | fill_wait)) | (box_reissue & leaf_reissue);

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

  release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> held_reg[free_slot] && !queued[free_slot]);

  // A picked ray leaves its list and is in no other place
  wire [NUM_SLOTS-1:0] elsewhere_box = queued & ~box_listed_reg;
  wire [NUM_SLOTS-1:0] elsewhere_leaf = queued & ~leaf_listed_reg;
  wire [NUM_SLOTS-1:0] elsewhere_setup = queued & ~setup_listed_reg;

  box_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    box_pick_valid |-> held_reg[box_pick_slot] && !elsewhere_box[box_pick_slot]);

  leaf_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_take |-> held_reg[leaf_pick_slot] && !elsewhere_leaf[leaf_pick_slot]);

  setup_pick_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_take |-> held_reg[setup_pick_slot] && !elsewhere_setup[setup_pick_slot]);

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
      (deep_prio_valid ? (SLOT_ONE << deep_prio_slot) : {NUM_SLOTS{1'b0}});
  wire [NUM_SLOTS-1:0] shallow_join =
      (shallow_enq_valid[0] ? (SLOT_ONE << shallow_enq_slot[0+:`JRT_SLOT_W]) : {NUM_SLOTS{1'b0}}) |
      (shallow_enq_valid[1] ? (SLOT_ONE << shallow_enq_slot[`JRT_SLOT_W+:`JRT_SLOT_W]) :
                              {NUM_SLOTS{1'b0}}) |
      (shallow_prio_valid ? (SLOT_ONE << shallow_prio_slot) : {NUM_SLOTS{1'b0}});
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
  // ray's record waits there too, but the parked set already holds its slot.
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

  // Every place together: a slot is in at most one, and a held slot that is
  // in none for LOST_LIMIT cycles is taken as lost. The setup path, the leaf
  // line queue, commit and the instance and pop steps are not followed, and
  // the limit covers their longest waits in the tests. A result port that
  // holds back a record can stall all of them, so such cycles are not counted.
  localparam LOST_LIMIT = 4096;
  localparam PLACES = 7;

  wire [NUM_SLOTS-1:0] place[0:PLACES-1];
  assign place[0] = queued;
  assign place[1] = box_look_reg;
  assign place[2] = leaf_look_reg;
  assign place[3] = box_pipe_reg;
  assign place[4] = box_wb;
  assign place[5] = tri_pipe_reg;
  assign place[6] = cached_reg;

  reg [NUM_SLOTS-1:0] placed;
  reg [NUM_SLOTS-1:0] placed_twice;
  integer q;

  always @(*) begin
    placed = {NUM_SLOTS{1'b0}};
    placed_twice = {NUM_SLOTS{1'b0}};
    for (q = 0; q < PLACES; q = q + 1) begin
      placed_twice = placed_twice | (placed & place[q]);
      placed = placed | place[q];
    end
  end

  place_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) placed_twice == {NUM_SLOTS{1'b0}});

  placed_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) (placed & ~held_reg) == {NUM_SLOTS{1'b0}});

  reg [12:0] unplaced_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] lost;
  wire result_blocked = (m_res_valid & ~m_res_ready) != {`JRT_NUM_PORTS{1'b0}};

  always @(posedge clk) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      if (!rst_n || !held_reg[s] || placed[s] || reported_reg[s]) begin
        unplaced_reg[s] <= 13'd0;
      end else if (!lost[s] && !result_blocked) begin
        unplaced_reg[s] <= unplaced_reg[s] + 13'd1;
      end
    end
  end

  always @(*) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      lost[s] = unplaced_reg[s] >= LOST_LIMIT[12:0];
    end
  end

  slot_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost == {NUM_SLOTS{1'b0}});

  // Name the lost slot, since the assertion alone does not
  always @(posedge clk) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      if (rst_n && lost[s] && unplaced_reg[s] == LOST_LIMIT[12:0]) begin
        $display("jrt_top_chk: slot %0d held and in no place for %0d cycles", s, LOST_LIMIT);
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
    .fin_pending(fin_pending),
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
    .leaf_enq_valid(u_leaf_lists.s_enq_valid[0] && u_leaf_lists.s_enq_ready[0]),
    .leaf_enq_slot(u_leaf_lists.s_enq_slot),
    .leaf_prio_valid(u_leaf_lists.s_prio_valid),
    .leaf_prio_slot(u_leaf_lists.s_prio_slot),
    .fill_wait(u_stack.u_spill.wait_reg),
    .box_reissue(u_box_ctrl.u_reissue_queue.pending_reg),
    .leaf_reissue(u_leaf_ctrl.u_reissue_queue.pending_reg),
    .staging_release(u_box_ctrl.u_release_queue.pending_reg),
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
    .leaf_look_enter_slot(u_leaf_ctrl.reissue_take ? u_leaf_ctrl.reissue_q_slot : leaf_pick_slot),
    .leaf_look_exit(u_leaf_ctrl.d_valid_reg[6]),
    .leaf_look_exit_slot(u_leaf_ctrl.r_slot),
    .leaf_look_stages({
      u_leaf_ctrl.a_valid_reg,
      u_leaf_ctrl.b_valid_reg,
      u_leaf_ctrl.c_valid_reg,
      u_leaf_ctrl.d_valid_reg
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
    .deep_deq_valid(u_deep_lists.deep_deq),
    .deep_deq_slot(u_deep_lists.deep_slot),
    .shallow_enq_valid(u_box_lists.s_enq_valid & u_box_lists.s_enq_ready),
    .shallow_enq_slot(u_box_lists.s_enq_slot),
    .shallow_prio_valid(u_box_lists.s_prio_valid),
    .shallow_prio_slot(u_box_lists.s_prio_slot),
    .shallow_deq_valid(u_box_lists.s_deq_valid),
    .shallow_deq_slot(u_box_lists.m_deq_slot),
    .list_append_valid(u_cache.u_lists.s_append_valid),
    .list_append_slot(u_cache.u_lists.s_append_slot),
    .list_append_list(u_cache.u_lists.s_append_list),
    .list_walk_list(u_cache.u_lists.list_reg),
    .list_cursor(u_cache.u_lists.cursor_reg),
    .list_move_valid(u_cache.u_lists.head_move),
    .list_move_id(u_cache.u_lists.probe_id_reg),
    .list_emit_valid(u_cache.u_lists.emit),
    .list_wake_valid(u_cache.u_lists.head_wake),
    .list_walk_done_valid(u_cache.u_lists.m_walk_done_valid),
    .list_walk_done_id(u_cache.u_lists.m_walk_done_id),
    .list_replay_count(u_cache.u_lists.replay_count),
    .list_fail_count(u_cache.u_lists.fail_count),
    .replay_valid(replay_valid),
    .replay_slot(replay_slot),
    .fail_valid(fail_valid),
    .fail_slot(fail_slot)
);
