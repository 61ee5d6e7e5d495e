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
    input [  `JRT_NUM_CTX*`JRT_CST_W-1:0] ctx_state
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
    .clk                (clk),
    .rst_n              (rst_n),
    .adm_take           (adm_take),
    .adm_slot           (adm_slot),
    .free_valid         (free_valid),
    .free_slot          (free_slot),
    .box_q_pending      (box_q_pending),
    .leaf_q_pending     (leaf_q_pending),
    .pop_pending        (pop_pending),
    .fin_pending        (fin_pending),
    .end_pending        (end_pending),
    .parked             (parked),
    .rsm_pending        (rsm_pending),
    .box_pick_valid     (box_pick_valid && box_pick_ready),
    .box_pick_slot      (box_pick_slot),
    .leaf_pick_valid    (leaf_pick_valid),
    .leaf_pick_ready    (leaf_pick_ready),
    .leaf_pick_slot     (leaf_pick_slot),
    .setup_pick_valid   (setup_pick_valid),
    .setup_pick_ready   (setup_pick_ready),
    .setup_pick_slot    (setup_pick_slot),
    .com_valid          (com_valid),
    .com_ready          (com_ready),
    .com_slot           (com_slot),
    .setup_enq_valid    (u_setup_lists.s_enq_valid[0] && u_setup_lists.s_enq_ready[0]),
    .setup_enq_slot     (u_setup_lists.s_enq_slot),
    .box_enq_valid      (u_deep_lists.s_enq_valid[0] && u_deep_lists.s_enq_ready[0]),
    .box_enq_slot       (u_deep_lists.s_enq_slot[`JRT_SLOT_W-1:0]),
    .box_enq2_valid     (u_deep_lists.s_enq_valid[1] && u_deep_lists.s_enq_ready[1]),
    .box_enq2_slot      (u_deep_lists.s_enq_slot[2*`JRT_SLOT_W-1:`JRT_SLOT_W]),
    .box_prio_valid     (u_deep_lists.s_prio_valid),
    .box_prio_slot      (u_deep_lists.s_prio_slot),
    .leaf_enq_valid     (u_leaf_lists.s_enq_valid[0] && u_leaf_lists.s_enq_ready[0]),
    .leaf_enq_slot      (u_leaf_lists.s_enq_slot),
    .leaf_prio_valid    (u_leaf_lists.s_prio_valid),
    .leaf_prio_slot     (u_leaf_lists.s_prio_slot),
    .fill_wait          (u_stack.u_spill.wait_reg),
    .box_reissue        (u_box_ctrl.u_reissue_queue.pending_reg),
    .leaf_reissue       (u_leaf_ctrl.u_reissue_queue.pending_reg),
    .staging_release    (u_box_ctrl.u_release_queue.pending_reg),
    .mshr_alloc_valid   (u_cache.u_mshr.s_alloc_valid),
    .mshr_alloc_id      (u_cache.u_mshr.s_alloc_id),
    .mshr_rd_valid      (u_cache.u_mshr.m_rd_valid),
    .mshr_rd_ready      (u_cache.u_mshr.m_rd_ready),
    .mshr_rd_id         (u_cache.u_mshr.m_rd_id),
    .mshr_drop_valid    (u_cache.u_mshr.m_drop_valid),
    .mshr_drop_id       (u_cache.u_mshr.m_drop_id),
    .mshr_inc_valid     (u_cache.u_mshr.s_inc_valid),
    .mshr_inc_id        (u_cache.u_mshr.s_inc_id),
    .mshr_dec_valid     (u_cache.u_mshr.s_dec_valid),
    .mshr_dec_id        (u_cache.u_mshr.s_dec_id),
    .mshr_walk_valid    (u_cache.u_mshr.s_walk_done_valid),
    .mshr_walk_id       (u_cache.u_mshr.s_walk_done_id),
    .mshr_walk_error    (u_cache.u_mshr.s_walk_done_error),
    .mshr_release_valid (u_cache.u_mshr.release_valid),
    .mshr_release_id    (u_cache.u_mshr.release_id),
    .s_ray_valid        (s_ray_valid),
    .s_ray_ready        (s_ray_ready),
    .s_ray_data         (s_ray_data),
    .m_res_valid        (m_res_valid),
    .m_res_ready        (m_res_ready),
    .m_res_last         (m_res_last),
    .m_res_data         (m_res_data),
    .adm_ctx            (adm_ctx),
    .box_pipe_valid     (box_pipe_valid),
    .box_pipe_node      (box_pipe_node),
    .box_out_valid      (box_out_valid),
    .box_out_child_valid(box_out_child_valid),
    .box_out_child_dist (box_out_child_dist),
    .tri_pipe_valid     (tri_pipe_valid),
    .tri_out_valid      (tri_out_valid),
    .tri_out_candidate  (tri_out_candidate),
    .tri_out_t          (tri_out_t),
    .tri_out_u          (tri_out_u),
    .tri_out_v          (tri_out_v),
    .inst_take          (inst_valid && inst_ready),
    .spill_go           (u_stack.spill_go),
    .spill_depth        (u_stack.push_depth),
    .axi_r_take         (m_axi_rvalid && m_axi_rready),
    .axi_rresp          (m_axi_rresp),
    .box_list_ready     (box_list_ready),
    .ctx_state          (ctx_state)
);
