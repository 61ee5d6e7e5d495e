// Ray intake: four request ports, refusals, the admission decision and slot
// allocation. Every port refuses its own head ray on a registered per-context
// view of the limits, and the heads that pass compete for one admission per
// cycle, picked in rotation over contexts. The picked ray stays at its port's
// head while a two-stage pipeline repeats the limit check on the exact counts,
// and it is popped only when admitted.
`include "jrt_defs.vh"

module jrt_intake (
    input clk,
    input rst_n,
    // !rst_n for the port gates alone, ahead of the reset tree to the flops
    input port_hold,

    // Ray requests
    input  [           `JRT_NUM_PORTS-1:0] s_ray_valid,
    output [           `JRT_NUM_PORTS-1:0] s_ray_ready,
    input  [`JRT_NUM_PORTS*`JRT_REQ_W-1:0] s_ray_data,

    // Context configuration
    input [   `JRT_NUM_CTX*`JRT_CST_W-1:0] cfg_state,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] cfg_weight,
    input [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] cfg_min,
    input [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] cfg_max,

    // Slot release
    input                   s_free_valid,
    input [`JRT_SLOT_W-1:0] s_free_slot,

    // Admitted ray, toward the ray buffer
    output                    m_adm_valid,
    input                     m_adm_ready,
    output [ `JRT_SLOT_W-1:0] m_adm_slot,
    output [  `JRT_REQ_W-1:0] m_adm_req,
    output [  `JRT_TAG_W-1:0] m_adm_tag,
    output [  `JRT_CTX_W-1:0] m_adm_ctx,
    output [ `JRT_PORT_W-1:0] m_adm_port,
    output [`JRT_RFLAG_W-1:0] m_adm_flags,
    output [   `JRT_WAYS-1:0] m_adm_mask,

    // Setup list enqueue
    output                   m_setup_valid,
    input                    m_setup_ready,
    output [`JRT_SLOT_W-1:0] m_setup_slot,
    output [ `JRT_CTX_W-1:0] m_setup_ctx,

    // Setup issues, one ray leaving a setup list, and world rays entering setup
    input                  s_issue_valid,
    input [`JRT_CTX_W-1:0] s_issue_ctx,
    input                  s_world_valid,

    // Instance path, from the instance record to the object-space setup
    input                   s_inst_enter_valid,
    input [`JRT_SLOT_W-1:0] s_inst_enter_slot,
    input                   s_inst_exit_valid,
    input [`JRT_SLOT_W-1:0] s_inst_exit_slot,
    input                   s_obj_issue_valid,
    input [`JRT_SLOT_W-1:0] s_obj_issue_slot,

    // Commit's divide list, up to two joins and one head taking an entry per cycle
    input [              1:0] s_list_join_valid,
    input [2*`JRT_SLOT_W-1:0] s_list_join_slot,
    input                     s_list_take_valid,
    input [  `JRT_SLOT_W-1:0] s_list_take_slot,

    // Immediate results, one lane per result port
    input  [              `JRT_NUM_PORTS-1:0] res_room,
    output [              `JRT_NUM_PORTS-1:0] m_imm_valid,
    output [`JRT_NUM_PORTS*`JRT_STATUS_W-1:0] m_imm_status,
    output [   `JRT_NUM_PORTS*`JRT_TAG_W-1:0] m_imm_tag,
    output [   `JRT_NUM_PORTS*`JRT_CTX_W-1:0] m_imm_ctx,

    // Occupancy, toward the registers
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] held_count,
    output [             `JRT_SLOT_CNT_W-1:0] free_slots,
    output [                `JRT_NUM_CTX-1:0] slots_idle,

    // Effective weights, toward the staging limits
    output [  `JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] effective_weight
);

  localparam PORTS = `JRT_NUM_PORTS;
  localparam CTXS = `JRT_NUM_CTX;
  localparam SLOTS = `JRT_NUM_SLOTS;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  localparam CREDIT_W = 10;
  localparam [`JRT_SLOT_CNT_W-1:0] TOTAL_FREE = SLOTS - `JRT_SLOT_SHARE;
  localparam [7:0] SHARE_BASE = `JRT_SLOT_SHARE + 1;
  localparam ADM_DEPTH = 4;
  localparam SETUP_DEPTH = 4;
  localparam ADM_W = `JRT_SLOT_W + `JRT_REQ_W + `JRT_TAG_W + `JRT_CTX_W + `JRT_PORT_W +
                     `JRT_RFLAG_W + `JRT_WAYS;

  integer c;
  integer p;

  // Shared slots times a weight, at most 225 * 15
  function automatic [11:0] share_limit;
    input [7:0] slots_in;
    input [`JRT_WEIGHT_W-1:0] weight_in;
    begin
      share_limit = {4'd0, slots_in} * {8'd0, weight_in};
    end
  endfunction

  // Change of a context's rays on the divide list, two joins less a take and a release
  function automatic [`JRT_SLOT_CNT_W-1:0] list_delta;
    input join0;
    input join1;
    input take;
    input freed;
    begin
      list_delta = {{(`JRT_SLOT_CNT_W - 1) {1'b0}}, join0} + {{(`JRT_SLOT_CNT_W - 1) {1'b0}}, join1} -
          {{(`JRT_SLOT_CNT_W - 1) {1'b0}}, take} - {{(`JRT_SLOT_CNT_W - 1) {1'b0}}, freed};
    end
  endfunction

  reg alive_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg <= 1'b0;
    end else begin
      alive_reg <= 1'b1;
    end
  end

  // Request ports
  wire [             PORTS-1:0] port_valid;
  reg  [             PORTS-1:0] port_pop;
  wire [  PORTS*`JRT_REQ_W-1:0] port_beat0;
  wire [  PORTS*`JRT_TAG_W-1:0] port_tag;
  wire [  PORTS*`JRT_CTX_W-1:0] port_ctx;
  wire [PORTS*`JRT_RFLAG_W-1:0] port_flags;
  wire [   PORTS*`JRT_WAYS-1:0] port_mask;
  wire [             PORTS-1:0] port_invalid;

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      jrt_intake_port u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .enable       (alive_reg & !port_hold),
          .s_ray_valid  (s_ray_valid[gp]),
          .s_ray_ready  (s_ray_ready[gp]),
          .s_ray_data   (s_ray_data[gp*`JRT_REQ_W+:`JRT_REQ_W]),
          .m_ray_valid  (port_valid[gp]),
          .m_ray_ready  (port_pop[gp]),
          .m_ray_beat0  (port_beat0[gp*`JRT_REQ_W+:`JRT_REQ_W]),
          .m_ray_tag    (port_tag[gp*`JRT_TAG_W+:`JRT_TAG_W]),
          .m_ray_ctx    (port_ctx[gp*`JRT_CTX_W+:`JRT_CTX_W]),
          .m_ray_flags  (port_flags[gp*`JRT_RFLAG_W+:`JRT_RFLAG_W]),
          .m_ray_mask   (port_mask[gp*`JRT_WAYS+:`JRT_WAYS]),
          .m_ray_invalid(port_invalid[gp])
      );
    end
  endgenerate

  // Configuration snapshots, one and two cycles old
  reg [   `JRT_CST_W-1:0] state1_reg       [0:CTXS-1];
  reg [`JRT_WEIGHT_W-1:0] weight1_reg      [0:CTXS-1];
  reg [        CNT_W-1:0] min1_reg         [0:CTXS-1];
  reg [        CNT_W-1:0] max1_reg         [0:CTXS-1];
  reg [         CTXS-1:0] run1;
  reg [              7:0] weight_sum1;
  reg [              7:0] share_slots1;
  reg [         CTXS-1:0] run2_reg;
  reg [`JRT_WEIGHT_W-1:0] weight2_reg      [0:CTXS-1];
  reg [        CNT_W-1:0] min2_reg         [0:CTXS-1];
  reg [        CNT_W-1:0] max2_reg         [0:CTXS-1];
  reg [              7:0] weight_sum2_reg;
  reg [              7:0] share_slots2_reg;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      run1[c] = (state1_reg[c] == `JRT_CST_RUNNING);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state1_reg[c] <= `JRT_CST_DISABLED;
      end
      run2_reg         <= {CTXS{1'b0}};
      weight_sum2_reg  <= 8'd0;
      share_slots2_reg <= SHARE_BASE;
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state1_reg[c] <= cfg_state[c*`JRT_CST_W+:`JRT_CST_W];
      end
      run2_reg         <= run1;
      weight_sum2_reg  <= weight_sum1;
      share_slots2_reg <= share_slots1;
    end
  end

  // Weighted slot limits. A minimum above its context's limit is clamped to it
  // on the way in, so the reservations never hold a slot the context could not
  // take under its share.
  wire [CTXS*`JRT_WEIGHT_W-1:0] weight1_flat;
  wire [        CTXS*CNT_W-1:0] limit_flat;
  reg  [             CNT_W-1:0] clamped_min  [0:CTXS-1];

  genvar gw;
  generate
    for (gw = 0; gw < CTXS; gw = gw + 1) begin : g_weight
      assign weight1_flat[gw*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] = weight1_reg[gw];
    end
  endgenerate

  jrt_intake_limit u_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     (weight1_flat),
      .weight_sum (weight_sum1),
      .share_slots(share_slots1),
      .limit      (limit_flat)
  );

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      clamped_min[c] = (cfg_min[c*CNT_W+:CNT_W] < limit_flat[c*CNT_W+:CNT_W]) ?
                       cfg_min[c*CNT_W+:CNT_W] : limit_flat[c*CNT_W+:CNT_W];
    end
  end

  // Quota copies are reloaded in every cycle, also in reset, and every use is
  // gated by a state copy that reset clears, so they have no reset
  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight1_reg[c] <= cfg_weight[c*`JRT_WEIGHT_W+:`JRT_WEIGHT_W];
      min1_reg[c]    <= clamped_min[c];
      max1_reg[c]    <= cfg_max[c*CNT_W+:CNT_W];
      weight2_reg[c] <= weight1_reg[c];
      min2_reg[c]    <= min1_reg[c];
      max2_reg[c]    <= max1_reg[c];
    end
  end


  // Slot occupancy, setup list counts and pacing credits
  reg [     SLOTS-1:0] used_reg;
  reg [`JRT_CTX_W-1:0] slot_ctx_reg    [0:SLOTS-1];
  reg [     CNT_W-1:0] held_reg        [ 0:CTXS-1];
  reg [     CNT_W-1:0] setup_reg       [ 0:CTXS-1];
  reg [     CNT_W-1:0] listed_count_reg[ 0:CTXS-1];
  reg [     CNT_W-1:0] setup_total     [ 0:CTXS-1];
  reg [  CREDIT_W-1:0] credit_reg      [ 0:CTXS-1];
  reg [     CNT_W-1:0] free_reg;
  reg [           9:0] reserve_sum_reg;
  reg                  reserve_dec_reg;
  reg                  reserve_inc_reg;

  // Rays counted by the setup share rule: those waiting for setup, on the
  // instance path or on commit's divide list. The credit rule looks only at
  // the ones waiting for setup, so a context whose rays wait for the divider
  // still gets its free admission once its setup list runs dry.
  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      setup_total[c] = setup_reg[c] + listed_count_reg[c];
    end
  end

  // Weight sum of the slot limits. A context stays in it while it holds a
  // slot, whatever its state, and counts there with its effective weight.
  // The share rule divides 225 - N slots, N the contexts in the sum with a
  // nonzero weight, so that the rounded-up limits never add up to more than
  // the 224 that admission allows in all.
  reg [`JRT_WEIGHT_W-1:0] effective_reg   [0:CTXS-1];
  reg [         CTXS-1:0] counted1;
  reg [              4:0] weighted_count1;
  reg [             16:0] slot_product    [0:CTXS-1];
  reg [             11:0] step_bound      [0:CTXS-1];
  reg [             11:0] share_bound2_reg[0:CTXS-1];

  always @(*) begin
    weight_sum1 = 8'd0;
    weighted_count1 = 5'd0;
    for (c = 0; c < CTXS; c = c + 1) begin
      counted1[c] = run1[c] | (held_reg[c] != {CNT_W{1'b0}});
      weight_sum1 = weight_sum1 + (counted1[c] ? {4'd0, effective_reg[c]} : 8'd0);
      weighted_count1 = weighted_count1 + {4'd0, counted1[c] && effective_reg[c] != {`JRT_WEIGHT_W{1'b0}}};
      slot_product[c] = held_reg[c] * weight_sum2_reg;
      step_bound[c] = share_limit(share_slots2_reg, effective_reg[c] - 1'b1);
    end
    share_slots1 = SHARE_BASE - {3'd0, weighted_count1};
  end

  // Share bounds of the share rule, registered with the weight sum they go with
  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      share_bound2_reg[c] <= share_limit(share_slots1, weight1_reg[c]);
    end
  end

  // A raised weight counts at once. A lowered one steps down by one at a time,
  // each step only once the held slots fit under it, so the other contexts'
  // limits rise no faster than this context's slots fall.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        effective_reg[c] <= {`JRT_WEIGHT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        if (held_reg[c] == {CNT_W{1'b0}} || weight1_reg[c] >= effective_reg[c]) begin
          effective_reg[c] <= weight1_reg[c];
        end else if (slot_product[c] <= {5'd0, step_bound[c]}) begin
          effective_reg[c] <= effective_reg[c] - 1'b1;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Checked by the bound checker, as admission already implies a free slot
  wire                   slot_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`JRT_SLOT_W-1:0] slot_pick;

  jrt_intake_pick u_pick (
      .s_bits (~used_reg),
      .m_any  (slot_any),
      .m_index(slot_pick)
  );

  // Admission pipeline. The picked ray stays at its port's head, so stage 1
  // and stage 2 carry only its context and port.
  reg s1_valid_reg;
  reg [`JRT_PORT_W-1:0] s1_port_reg;
  reg [`JRT_CTX_W-1:0] s1_ctx_reg;
  reg s2_valid_reg;
  reg [`JRT_PORT_W-1:0] s2_port_reg;
  reg [`JRT_CTX_W-1:0] s2_ctx_reg;
  reg s2_running_reg;
  reg s2_ok_alone_reg;
  reg s2_ok_after_reg;
  reg prev_admit_reg;
  wire admit;

  // Admission queue
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is reserved at the pick, so the checker only confirms it
  wire adm_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] adm_count;
  wire [3:0] adm_pending = {1'b0, adm_count} + {3'd0, s1_valid_reg} + {3'd0, s2_valid_reg};
  wire adm_room = adm_pending < ADM_DEPTH;

  // Per-context view of every limit, registered, so a port decides on counts
  // one cycle old. A stale view can only refuse too early (RETRY is always a
  // legal answer) or send a ray to the exact check, which refuses it.
  reg [CTXS-1:0] view_reg;
  reg [CTXS-1:0] view_next;
  reg [12:0] view_setup_product;
  reg [4:0] view_setup_sat;
  reg [CNT_W-1:0] view_own;
  reg signed [12:0] view_margin;

  // Slots left below 224 held in all. Admissions keep the total at or below
  // 224, so this is never negative.
  wire signed [12:0] total_room = $signed({4'd0, free_reg}) - $signed({4'd0, TOTAL_FREE});

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      view_setup_sat = (setup_total[c] > 9'd16) ? 5'd16 : setup_total[c][4:0];
      view_setup_product = view_setup_sat * weight_sum2_reg;
      view_own = (run2_reg[c] && held_reg[c] < min2_reg[c]) ? (min2_reg[c] - held_reg[c]) : {CNT_W{1'b0}};
      view_margin = total_room + $signed({4'd0, view_own}) - $signed({3'd0, reserve_sum_reg}) +
          $signed({12'd0, reserve_dec_reg}) - $signed({12'd0, reserve_inc_reg});
      view_next[c] = (held_reg[c] < max2_reg[c]) & (view_margin > 13'sd0) &
                     (slot_product[c] < {5'd0, share_bound2_reg[c]}) & (
          (setup_total[c] == {CNT_W{1'b0}}) | (view_setup_product < {5'd0, weight2_reg[c], 4'd0})) &
          ((setup_reg[c] == {CNT_W{1'b0}}) | (credit_reg[c] >= {2'b0, weight_sum2_reg}));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      view_reg <= {CTXS{1'b0}};
    end else begin
      view_reg <= view_next;
    end
  end

  // Port heads: refusals and admission candidates
  reg [PORTS-1:0] port_busy;
  reg [PORTS-1:0] port_open;
  reg [PORTS-1:0] refuse;
  reg [PORTS-1:0] candidate;
  reg [PORTS-1:0] lost_reg;
  reg [`JRT_CTX_W-1:0] head_ctx[0:PORTS-1];
  reg [`JRT_STATUS_W-1:0] refuse_status[0:PORTS-1];

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      head_ctx[p] = port_ctx[p*`JRT_CTX_W+:`JRT_CTX_W];
      port_busy[p] = (s1_valid_reg && s1_port_reg == p[`JRT_PORT_W-1:0]) ||
                     (s2_valid_reg && s2_port_reg == p[`JRT_PORT_W-1:0]);
      port_open[p] = port_valid[p] & !port_busy[p] & res_room[p];
      refuse[p] = port_open[p] & (port_invalid[p] | !run2_reg[head_ctx[p]] | !view_reg[head_ctx[p]]);
      candidate[p] = port_open[p] & !port_invalid[p] & run2_reg[head_ctx[p]] &
                     view_reg[head_ctx[p]] & adm_room;
      refuse_status[p] = port_invalid[p] ? `JRT_ST_INVALID :
                         !run2_reg[head_ctx[p]] ? `JRT_ST_REJECTED : `JRT_ST_RETRY;
    end
  end

  // Admission pick. A head that lost the exact check goes first, then the
  // context after the last one picked, then the port after the last one.
  reg [ `JRT_CTX_W-1:0] rr_ctx_reg;
  reg [`JRT_PORT_W-1:0] rr_port_reg;
  reg                   pick_valid;
  reg [`JRT_PORT_W-1:0] pick_port;
  reg [            6:0] pick_key;
  reg [            6:0] key;
  reg [ `JRT_CTX_W-1:0] ctx_distance;
  reg [`JRT_PORT_W-1:0] port_distance;

  always @(*) begin
    pick_valid = 1'b0;
    pick_port  = {`JRT_PORT_W{1'b0}};
    pick_key   = 7'h7f;
    for (p = 0; p < PORTS; p = p + 1) begin
      ctx_distance = head_ctx[p] - rr_ctx_reg - 1'b1;
      port_distance = p[`JRT_PORT_W-1:0] - rr_port_reg - 1'b1;
      key = {!lost_reg[p], ctx_distance, port_distance};
      if (candidate[p] && (!pick_valid || key < pick_key)) begin
        pick_valid = 1'b1;
        pick_port  = p[`JRT_PORT_W-1:0];
        pick_key   = key;
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      port_pop[p] = refuse[p] | (admit && s2_port_reg == p[`JRT_PORT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_ctx_reg  <= {`JRT_CTX_W{1'b0}};
      rr_port_reg <= {`JRT_PORT_W{1'b0}};
      lost_reg    <= {PORTS{1'b0}};
    end else begin
      if (pick_valid) begin
        rr_ctx_reg  <= head_ctx[pick_port];
        rr_port_reg <= pick_port;
      end
      for (p = 0; p < PORTS; p = p + 1) begin
        if (port_pop[p]) begin
          lost_reg[p] <= 1'b0;
        end else if (s2_valid_reg && !admit && s2_port_reg == p[`JRT_PORT_W-1:0]) begin
          lost_reg[p] <= 1'b1;
        end
      end
    end
  end

  // Stage 1 load
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    s1_port_reg <= pick_port;
    s1_ctx_reg  <= head_ctx[pick_port];
  end

  // Stage 1, exact limits on the counts at the start of this cycle. The
  // "after" variant assumes that the ray now in stage 2 is admitted: it takes
  // one free slot, one more slot and setup list place of its context, W of
  // its credit unless its list is empty, and one reserved slot if its context
  // is below its minimum.
  wire [CNT_W-1:0] held_y = held_reg[s1_ctx_reg];
  wire [CNT_W:0] held_y_next = {1'b0, held_y} + 1'b1;
  wire [CNT_W-1:0] floor_y = min2_reg[s1_ctx_reg];
  wire [CNT_W-1:0] max_y = max2_reg[s1_ctx_reg];
  wire [`JRT_WEIGHT_W-1:0] weight_y = weight2_reg[s1_ctx_reg];
  wire [CNT_W-1:0] setup_y = setup_total[s1_ctx_reg];
  wire [CNT_W-1:0] waiting_y = setup_reg[s1_ctx_reg];
  wire [CREDIT_W-1:0] credit_y = credit_reg[s1_ctx_reg];
  wire running_y = run2_reg[s1_ctx_reg];
  wire same_ctx = s2_valid_reg & (s2_ctx_reg == s1_ctx_reg);
  wire x_reserved = run2_reg[s2_ctx_reg] & (held_reg[s2_ctx_reg] < min2_reg[s2_ctx_reg]);

  wire below_max_alone = held_y < max_y;
  wire below_max_after = same_ctx ? (held_y_next < {1'b0, max_y}) : below_max_alone;
  wire below_floor_alone = held_y < floor_y;

  // Slot share, held * W < (225 - N) * weight
  wire [16:0] share_product = held_y * weight_sum2_reg;
  wire [11:0] slot_limit = share_bound2_reg[s1_ctx_reg];
  wire [12:0] slot_limit_less = {1'b0, slot_limit} - {5'd0, weight_sum2_reg};
  wire share_alone = share_product < {5'd0, slot_limit};
  wire share_next = !slot_limit_less[12] & (share_product < {5'd0, slot_limit_less[11:0]});
  wire share_after = same_ctx ? share_next : share_alone;

  // Setup list share, setup * W < 16 * weight, or an empty list
  wire [4:0] setup_sat = (setup_y > 9'd16) ? 5'd16 : setup_y[4:0];
  wire [12:0] setup_product = setup_sat * weight_sum2_reg;
  wire [8:0] setup_limit = {1'b0, weight_y, 4'd0};
  wire [9:0] setup_limit_less = {1'b0, setup_limit} - {2'd0, weight_sum2_reg};
  wire setup_empty = setup_y == {CNT_W{1'b0}};
  wire setup_alone = setup_empty | (setup_product < {4'd0, setup_limit});
  wire setup_next = !setup_limit_less[9] & (setup_product < {4'd0, setup_limit_less[8:0]});
  wire setup_after = same_ctx ? setup_next : setup_alone;

  // Pacing credit of W per admission. A context with no ray waiting for setup
  // is admitted without credit and keeps its credit, so the rays it has in
  // setup grow by one whenever its list runs dry.
  wire waiting_empty = waiting_y == {CNT_W{1'b0}};
  wire credit_alone = waiting_empty | (credit_y >= {2'b0, weight_sum2_reg});
  wire credit_after = !same_ctx ? credit_alone :
                      waiting_empty ? (credit_y >= {2'b0, weight_sum2_reg}) :
                                    (credit_y >= {1'b0, weight_sum2_reg, 1'b0});

  // Slots below the total of 224 against the reservations of the other
  // running contexts
  wire [CNT_W-1:0] own_reserve = (running_y && below_floor_alone) ? (floor_y - held_y) : {CNT_W{1'b0}};
  wire signed [12:0] reserve_margin = total_room + $signed(
      {4'd0, own_reserve}
  ) - $signed(
      {3'd0, reserve_sum_reg}
  ) + $signed(
      {12'd0, reserve_dec_reg}
  ) - $signed(
      {12'd0, reserve_inc_reg}
  );
  wire reserve_alone = reserve_margin > 13'sd0;
  wire reserve_after = (same_ctx || !x_reserved) ? (reserve_margin > 13'sd1) : reserve_alone;

  // The reserved count is never negative, so the reservation compare also
  // stops admission at 224 slots held in all
  wire ok_alone = below_max_alone & reserve_alone & share_alone & setup_alone & credit_alone;
  wire ok_after = below_max_after & reserve_after & share_after & setup_after & credit_after;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_port_reg     <= s1_port_reg;
    s2_ctx_reg      <= s1_ctx_reg;
    s2_running_reg  <= running_y;
    s2_ok_alone_reg <= ok_alone;
    s2_ok_after_reg <= ok_after;
  end

  // Stage 2, decision and slot allocation
  assign admit = s2_valid_reg & s2_running_reg & (prev_admit_reg ? s2_ok_after_reg : s2_ok_alone_reg);

  wire [`JRT_CTX_W-1:0] free_ctx = slot_ctx_reg[s_free_slot];
  wire free_take = s_free_valid & alive_reg;
  wire issue_take = s_issue_valid & alive_reg;
  wire world_take = s_world_valid & alive_reg;

  // Instance path events, registered because their slots arrive late in the
  // cycle. Each slot keeps a bit while it is on the path, so an exit or a
  // release counts only for a ray that entered.
  reg [SLOTS-1:0] inst_reg;
  reg enter_valid_reg;
  reg exit_valid_reg;
  reg object_valid_reg;
  reg [`JRT_SLOT_W-1:0] enter_slot_reg;
  reg [`JRT_SLOT_W-1:0] exit_slot_reg;
  reg [`JRT_SLOT_W-1:0] object_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enter_valid_reg  <= 1'b0;
      exit_valid_reg   <= 1'b0;
      object_valid_reg <= 1'b0;
    end else begin
      enter_valid_reg  <= s_inst_enter_valid;
      exit_valid_reg   <= s_inst_exit_valid;
      object_valid_reg <= s_obj_issue_valid;
    end
  end

  always @(posedge clk) begin
    enter_slot_reg  <= s_inst_enter_slot;
    exit_slot_reg   <= s_inst_exit_slot;
    object_slot_reg <= s_obj_issue_slot;
  end

  wire enter_take = enter_valid_reg & !inst_reg[enter_slot_reg];
  wire exit_take = exit_valid_reg & inst_reg[exit_slot_reg];
  wire object_take = object_valid_reg & inst_reg[object_slot_reg];
  wire free_inst = free_take & inst_reg[s_free_slot];
  wire [`JRT_CTX_W-1:0] enter_ctx = slot_ctx_reg[enter_slot_reg];
  wire [`JRT_CTX_W-1:0] exit_ctx = slot_ctx_reg[exit_slot_reg];
  wire [`JRT_CTX_W-1:0] object_ctx = slot_ctx_reg[object_slot_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_reg <= {SLOTS{1'b0}};
    end else begin
      if (enter_take) inst_reg[enter_slot_reg] <= 1'b1;
      if (exit_take) inst_reg[exit_slot_reg] <= 1'b0;
      if (object_take) inst_reg[object_slot_reg] <= 1'b0;
      if (free_inst) inst_reg[s_free_slot] <= 1'b0;
    end
  end

  // Divide list events, registered and kept per slot in the same way
  reg [SLOTS-1:0] listed_reg;
  reg [1:0] join_valid_reg;
  reg take_valid_reg;
  reg [`JRT_SLOT_W-1:0] join_slot_reg[0:1];
  reg [`JRT_SLOT_W-1:0] take_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      join_valid_reg <= 2'b00;
      take_valid_reg <= 1'b0;
    end else begin
      join_valid_reg <= s_list_join_valid;
      take_valid_reg <= s_list_take_valid;
    end
  end

  always @(posedge clk) begin
    join_slot_reg[0] <= s_list_join_slot[`JRT_SLOT_W-1:0];
    join_slot_reg[1] <= s_list_join_slot[2*`JRT_SLOT_W-1:`JRT_SLOT_W];
    take_slot_reg    <= s_list_take_slot;
  end

  wire join0_take = join_valid_reg[0] & !listed_reg[join_slot_reg[0]];
  wire join1_take = join_valid_reg[1] & !listed_reg[join_slot_reg[1]];
  wire list_take = take_valid_reg & listed_reg[take_slot_reg];
  wire free_listed = free_take & listed_reg[s_free_slot];
  wire [`JRT_CTX_W-1:0] join0_ctx = slot_ctx_reg[join_slot_reg[0]];
  wire [`JRT_CTX_W-1:0] join1_ctx = slot_ctx_reg[join_slot_reg[1]];
  wire [`JRT_CTX_W-1:0] take_ctx = slot_ctx_reg[take_slot_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      listed_reg <= {SLOTS{1'b0}};
    end else begin
      if (join0_take) listed_reg[join_slot_reg[0]] <= 1'b1;
      if (join1_take) listed_reg[join_slot_reg[1]] <= 1'b1;
      if (list_take) listed_reg[take_slot_reg] <= 1'b0;
      if (free_listed) listed_reg[s_free_slot] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_admit_reg <= 1'b0;
    end else begin
      prev_admit_reg <= admit;
    end
  end

  // Counts and the reserved sum for the next cycle. The sum is taken over the
  // counts at the start of this cycle, and the two flags correct it for this
  // cycle's admission and release.
  reg [   CNT_W-1:0] held_next        [0:CTXS-1];
  reg [   CNT_W-1:0] setup_next_count [0:CTXS-1];
  reg [   CNT_W-1:0] list_next_count  [0:CTXS-1];
  reg [CREDIT_W-1:0] credit_next      [0:CTXS-1];
  reg [CREDIT_W-1:0] credit_spent;
  reg [CREDIT_W-1:0] credit_sum;
  reg [   CNT_W-1:0] deficit          [0:CTXS-1];
  reg [         9:0] sum_l1           [     0:7];
  reg [         9:0] sum_l2           [     0:3];
  reg [         9:0] sum_l3           [     0:1];
  reg [         9:0] reserve_sum_next;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      held_next[c] = held_reg[c];
      setup_next_count[c] = setup_reg[c];
      credit_spent = credit_reg[c];
      if (admit && s2_ctx_reg == c[`JRT_CTX_W-1:0]) begin
        held_next[c] = held_next[c] + 1'b1;
        setup_next_count[c] = setup_next_count[c] + 1'b1;
        credit_spent = (setup_reg[c] == {CNT_W{1'b0}}) ? credit_reg[c] :
                       (credit_reg[c] > {2'b0, weight_sum2_reg}) ?
                       (credit_reg[c] - {2'b0, weight_sum2_reg}) : {CREDIT_W{1'b0}};
      end
      if (free_take && free_ctx == c[`JRT_CTX_W-1:0]) begin
        held_next[c] = held_next[c] - 1'b1;
      end
      if (issue_take && s_issue_ctx == c[`JRT_CTX_W-1:0]) begin
        setup_next_count[c] = setup_next_count[c] - 1'b1;
      end
      if (enter_take && enter_ctx == c[`JRT_CTX_W-1:0]) begin
        setup_next_count[c] = setup_next_count[c] + 1'b1;
      end
      if (exit_take && exit_ctx == c[`JRT_CTX_W-1:0]) begin
        setup_next_count[c] = setup_next_count[c] - 1'b1;
      end
      if (object_take && object_ctx == c[`JRT_CTX_W-1:0]) begin
        setup_next_count[c] = setup_next_count[c] - 1'b1;
      end
      if (free_inst && free_ctx == c[`JRT_CTX_W-1:0]) begin
        setup_next_count[c] = setup_next_count[c] - 1'b1;
      end
      list_next_count[c] = listed_count_reg[c] + list_delta(
        join0_take && join0_ctx == c[`JRT_CTX_W-1:0],
        join1_take && join1_ctx == c[`JRT_CTX_W-1:0],
        list_take && take_ctx == c[`JRT_CTX_W-1:0],
        free_listed && free_ctx == c[`JRT_CTX_W-1:0]
      );

      // Every world ray that enters setup refills each running context by its
      // weight, up to four admissions' worth, so an idle context banks no more
      // than that. A credit never exceeds 4 * 240, so the sum fits ten bits.
      credit_sum = credit_spent + ((world_take && run2_reg[c]) ? {6'd0, weight2_reg[c]} : 10'd0);
      if (!run2_reg[c]) begin
        credit_next[c] = {CREDIT_W{1'b0}};
      end else if (credit_sum > {weight_sum2_reg, 2'b00}) begin
        credit_next[c] = {weight_sum2_reg, 2'b00};
      end else begin
        credit_next[c] = credit_sum;
      end

      deficit[c] = (run1[c] && held_reg[c] < min1_reg[c]) ? (min1_reg[c] - held_reg[c]) : {CNT_W{1'b0}};
    end
    for (c = 0; c < 8; c = c + 1) begin
      sum_l1[c] = {1'b0, deficit[2*c]} + {1'b0, deficit[2*c+1]};
    end
    for (c = 0; c < 4; c = c + 1) begin
      sum_l2[c] = sum_l1[2*c] + sum_l1[2*c+1];
    end
    for (c = 0; c < 2; c = c + 1) begin
      sum_l3[c] = sum_l2[2*c] + sum_l2[2*c+1];
    end
    reserve_sum_next = sum_l3[0] + sum_l3[1];
  end

  wire same_slot_ctx = admit & free_take & (free_ctx == s2_ctx_reg);
  wire reserve_dec_next = admit & !same_slot_ctx & run1[s2_ctx_reg] &
                          (held_reg[s2_ctx_reg] < min1_reg[s2_ctx_reg]);
  wire reserve_inc_next = free_take & !same_slot_ctx & run1[free_ctx] &
                          (held_reg[free_ctx] <= min1_reg[free_ctx]);

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg        <= {SLOTS{1'b0}};
      free_reg        <= SLOTS[CNT_W-1:0];
      reserve_sum_reg <= 10'd0;
      reserve_dec_reg <= 1'b0;
      reserve_inc_reg <= 1'b0;
      for (c = 0; c < CTXS; c = c + 1) begin
        held_reg[c] <= {CNT_W{1'b0}};
        setup_reg[c] <= {CNT_W{1'b0}};
        listed_count_reg[c] <= {CNT_W{1'b0}};
        credit_reg[c] <= {CREDIT_W{1'b0}};
      end
    end else begin
      if (admit) begin
        used_reg[slot_pick] <= 1'b1;
      end
      if (free_take) begin
        used_reg[s_free_slot] <= 1'b0;
      end
      free_reg <= free_reg - {{(CNT_W - 1) {1'b0}}, admit} + {{(CNT_W - 1) {1'b0}}, free_take};
      reserve_sum_reg <= reserve_sum_next;
      reserve_dec_reg <= reserve_dec_next;
      reserve_inc_reg <= reserve_inc_next;
      for (c = 0; c < CTXS; c = c + 1) begin
        held_reg[c] <= held_next[c];
        setup_reg[c] <= setup_next_count[c];
        listed_count_reg[c] <= list_next_count[c];
        credit_reg[c] <= credit_next[c];
      end
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      slot_ctx_reg[slot_pick] <= s2_ctx_reg;
    end
  end

  // Immediate results, one register per port
  reg [PORTS-1:0] imm_valid_reg;
  reg [`JRT_STATUS_W-1:0] imm_status_reg[0:PORTS-1];
  reg [`JRT_TAG_W-1:0] imm_tag_reg[0:PORTS-1];
  reg [`JRT_CTX_W-1:0] imm_ctx_reg[0:PORTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      imm_valid_reg <= {PORTS{1'b0}};
    end else begin
      imm_valid_reg <= refuse;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      imm_status_reg[p] <= refuse_status[p];
      imm_tag_reg[p]    <= port_tag[p*`JRT_TAG_W+:`JRT_TAG_W];
      imm_ctx_reg[p]    <= head_ctx[p];
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < PORTS; gi = gi + 1) begin : g_imm
      assign m_imm_valid[gi] = imm_valid_reg[gi] & rst_n;
      assign m_imm_status[gi*`JRT_STATUS_W+:`JRT_STATUS_W] = imm_status_reg[gi];
      assign m_imm_tag[gi*`JRT_TAG_W+:`JRT_TAG_W] = imm_tag_reg[gi];
      assign m_imm_ctx[gi*`JRT_CTX_W+:`JRT_CTX_W] = imm_ctx_reg[gi];
    end
  endgenerate

  // Admitted rays wait here for the REQ write. A ray joins its setup list only
  // once its REQ word is written, so setup never reads a stale request.
  wire adm_valid;
  wire adm_take;
  wire setup_push_ready;
  wire setup_out_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // The admission queue already holds back while the setup queue is full
  wire [2:0] setup_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_fifo #(
      .WIDTH  (ADM_W),
      .DEPTH  (ADM_DEPTH),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_adm_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(admit),
      .s_ready(adm_push_ready),
      .s_data({
        slot_pick,
        port_beat0[s2_port_reg*`JRT_REQ_W+:`JRT_REQ_W],
        port_tag[s2_port_reg*`JRT_TAG_W+:`JRT_TAG_W],
        s2_ctx_reg,
        s2_port_reg,
        port_flags[s2_port_reg*`JRT_RFLAG_W+:`JRT_RFLAG_W],
        port_mask[s2_port_reg*`JRT_WAYS+:`JRT_WAYS]
      }),
      .m_valid(adm_valid),
      .m_ready(adm_take),
      .m_data({m_adm_slot, m_adm_req, m_adm_tag, m_adm_ctx, m_adm_port, m_adm_flags, m_adm_mask}),
      .m_count(adm_count)
  );

  assign m_adm_valid = adm_valid & setup_push_ready & rst_n;
  assign adm_take    = m_adm_valid & m_adm_ready;

  jrt_fifo #(
      .WIDTH  (`JRT_SLOT_W + `JRT_CTX_W),
      .DEPTH  (SETUP_DEPTH),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_setup_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(adm_take),
      .s_ready(setup_push_ready),
      .s_data ({m_adm_ctx, m_adm_slot}),
      .m_valid(setup_out_valid),
      .m_ready(m_setup_ready),
      .m_data ({m_setup_ctx, m_setup_slot}),
      .m_count(setup_count)
  );

  assign m_setup_valid = setup_out_valid & rst_n;

  // Occupancy outputs. A context counts as idle only once neither snapshot shows
  // it running and no ray of it is in the decision pipeline, so a drain or reset
  // cannot complete ahead of an admission still on its way.
  genvar gc;
  generate
    for (gc = 0; gc < CTXS; gc = gc + 1) begin : g_ctx
      assign held_count[gc*CNT_W+:CNT_W] = held_reg[gc];
      assign effective_weight[gc*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] = effective_reg[gc];
      assign slots_idle[gc] = (held_reg[gc] == {CNT_W{1'b0}}) & !run1[gc] & !run2_reg[gc] &
                              !(s1_valid_reg && s1_ctx_reg == gc) & !(s2_valid_reg && s2_ctx_reg == gc);
    end
  endgenerate

  assign free_slots = free_reg;

endmodule
