// Ray intake: four request ports, the admission decision and slot allocation.
// Each port assembles rays into a short queue, and one ray per cycle is taken
// round-robin into a two-stage decision pipeline. Stage 1 evaluates the quota
// rules twice, once assuming the ray ahead of it is admitted and once assuming it
// is not, and stage 2 picks the right answer and allocates a slot from the free
// bitmap. The decision uses the context configuration from two cycles earlier,
// which gives the reserved-slot sum a full cycle of its own.
`include "jrt_defs.vh"

module jrt_intake (
    input clk,
    input rst_n,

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

    // Immediate results, toward the result ports
    input  [`JRT_NUM_PORTS-1:0] res_room,
    output                      m_imm_valid,
    output [   `JRT_PORT_W-1:0] m_imm_port,
    output [ `JRT_STATUS_W-1:0] m_imm_status,
    output [    `JRT_TAG_W-1:0] m_imm_tag,
    output [    `JRT_CTX_W-1:0] m_imm_ctx,

    // Occupancy, toward the registers
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] held_count,
    output [             `JRT_SLOT_CNT_W-1:0] free_slots,
    output [                `JRT_NUM_CTX-1:0] slots_idle
);

  localparam PORTS = `JRT_NUM_PORTS;
  localparam CTXS = `JRT_NUM_CTX;
  localparam SLOTS = `JRT_NUM_SLOTS;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  localparam ADM_DEPTH = 4;
  localparam SETUP_DEPTH = 4;
  localparam ADM_W = `JRT_SLOT_W + `JRT_REQ_W + `JRT_TAG_W + `JRT_CTX_W + `JRT_PORT_W +
                     `JRT_RFLAG_W + `JRT_WAYS;

  integer c;
  integer p;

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
          .enable       (alive_reg & rst_n),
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
  reg [   `JRT_CST_W-1:0] state1_reg      [0:CTXS-1];
  reg [`JRT_WEIGHT_W-1:0] weight1_reg     [0:CTXS-1];
  reg [        CNT_W-1:0] min1_reg        [0:CTXS-1];
  reg [        CNT_W-1:0] max1_reg        [0:CTXS-1];
  reg [         CTXS-1:0] run1;
  reg [              7:0] weight_sum1;
  reg [         CTXS-1:0] run2_reg;
  reg [`JRT_WEIGHT_W-1:0] weight2_reg     [0:CTXS-1];
  reg [        CNT_W-1:0] min2_reg        [0:CTXS-1];
  reg [        CNT_W-1:0] max2_reg        [0:CTXS-1];
  reg [              7:0] weight_sum2_reg;

  always @(*) begin
    weight_sum1 = 8'd0;
    for (c = 0; c < CTXS; c = c + 1) begin
      run1[c] = (state1_reg[c] == `JRT_CST_RUNNING);
      weight_sum1 = weight_sum1 + (run1[c] ? {4'd0, weight1_reg[c]} : 8'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state1_reg[c] <= `JRT_CST_DISABLED;
      end
      run2_reg        <= {CTXS{1'b0}};
      weight_sum2_reg <= 8'd0;
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        state1_reg[c] <= cfg_state[c*`JRT_CST_W+:`JRT_CST_W];
      end
      run2_reg        <= run1;
      weight_sum2_reg <= weight_sum1;
    end
  end

  // Quota copies are reloaded in every cycle and read only by decisions, the
  // first of which comes several cycles after reset, so they have no reset
  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight1_reg[c] <= cfg_weight[c*`JRT_WEIGHT_W+:`JRT_WEIGHT_W];
      min1_reg[c]    <= cfg_min[c*CNT_W+:CNT_W];
      max1_reg[c]    <= cfg_max[c*CNT_W+:CNT_W];
      weight2_reg[c] <= weight1_reg[c];
      min2_reg[c]    <= min1_reg[c];
      max2_reg[c]    <= max1_reg[c];
    end
  end

  // Slot occupancy
  reg  [      SLOTS-1:0] used_reg;
  reg  [ `JRT_CTX_W-1:0] slot_ctx_reg    [0:SLOTS-1];
  reg  [      CNT_W-1:0] held_reg        [ 0:CTXS-1];
  reg  [      CNT_W-1:0] free_reg;
  reg  [            9:0] reserve_sum_reg;
  reg                    reserve_dec_reg;
  reg                    reserve_inc_reg;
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

  // Decision pipeline registers
  reg s1_valid_reg;
  reg [`JRT_PORT_W-1:0] s1_port_reg;
  reg [`JRT_REQ_W-1:0] s1_req_reg;
  reg [`JRT_TAG_W-1:0] s1_tag_reg;
  reg [`JRT_CTX_W-1:0] s1_ctx_reg;
  reg [`JRT_RFLAG_W-1:0] s1_flags_reg;
  reg [`JRT_WAYS-1:0] s1_mask_reg;
  reg s1_invalid_reg;

  reg s2_valid_reg;
  reg [`JRT_PORT_W-1:0] s2_port_reg;
  reg [`JRT_REQ_W-1:0] s2_req_reg;
  reg [`JRT_TAG_W-1:0] s2_tag_reg;
  reg [`JRT_CTX_W-1:0] s2_ctx_reg;
  reg [`JRT_RFLAG_W-1:0] s2_flags_reg;
  reg [`JRT_WAYS-1:0] s2_mask_reg;
  reg s2_invalid_reg;
  reg s2_running_reg;
  reg s2_ok_alone_reg;
  reg s2_ok_after_reg;
  reg prev_admit_reg;

  reg imm_valid_reg;
  reg [`JRT_TAG_W-1:0] out_tag_reg;
  reg [`JRT_CTX_W-1:0] out_ctx_reg;
  reg [`JRT_PORT_W-1:0] out_port_reg;
  reg [`JRT_STATUS_W-1:0] out_status_reg;

  // Admission queue
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is reserved at the port pick, so the checker only confirms it
  wire adm_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] adm_count;

  // Port pick, round-robin from the port after the last one taken. Room in the
  // admission queue is reserved here for every ray still in the pipeline, so
  // the later stages never stall.
  reg [`JRT_PORT_W-1:0] rr_reg;
  reg pick_valid;
  reg [`JRT_PORT_W-1:0] pick_port;
  reg [`JRT_PORT_W-1:0] candidate;
  wire [3:0] adm_pending = {1'b0, adm_count} + {3'd0, s1_valid_reg} + {3'd0, s2_valid_reg};
  wire adm_room = adm_pending < ADM_DEPTH;

  always @(*) begin
    pick_valid = 1'b0;
    pick_port  = rr_reg;
    for (p = PORTS; p >= 1; p = p - 1) begin
      candidate = rr_reg + p[`JRT_PORT_W-1:0];
      if (port_valid[candidate] && res_room[candidate] && adm_room) begin
        pick_valid = 1'b1;
        pick_port  = candidate;
      end
    end
    port_pop = {PORTS{1'b0}};
    port_pop[pick_port] = pick_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {`JRT_PORT_W{1'b0}};
    end else if (pick_valid) begin
      rr_reg <= pick_port;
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
    s1_port_reg    <= pick_port;
    s1_req_reg     <= port_beat0[pick_port*`JRT_REQ_W+:`JRT_REQ_W];
    s1_tag_reg     <= port_tag[pick_port*`JRT_TAG_W+:`JRT_TAG_W];
    s1_ctx_reg     <= port_ctx[pick_port*`JRT_CTX_W+:`JRT_CTX_W];
    s1_flags_reg   <= port_flags[pick_port*`JRT_RFLAG_W+:`JRT_RFLAG_W];
    s1_mask_reg    <= port_mask[pick_port*`JRT_WAYS+:`JRT_WAYS];
    s1_invalid_reg <= port_invalid[pick_port];
  end

  // Stage 1, quota rules for the counts at the start of this cycle. The "after"
  // variant assumes that the ray now in stage 2 is admitted: it takes one free
  // slot, one more slot of its context, and one reserved slot if its context is
  // below its minimum.
  wire [CNT_W-1:0] held_y = held_reg[s1_ctx_reg];
  wire [CNT_W:0] held_y_next = {1'b0, held_y} + 1'b1;
  wire [CNT_W-1:0] min_y = min2_reg[s1_ctx_reg];
  wire [CNT_W-1:0] max_y = max2_reg[s1_ctx_reg];
  wire running_y = run2_reg[s1_ctx_reg];
  wire same_ctx = s2_valid_reg & (s2_ctx_reg == s1_ctx_reg);
  wire x_reserved = run2_reg[s2_ctx_reg] & (held_reg[s2_ctx_reg] < min2_reg[s2_ctx_reg]);

  wire below_max_alone = held_y < max_y;
  wire below_max_after = same_ctx ? (held_y_next < {1'b0, max_y}) : below_max_alone;
  wire below_min_alone = held_y < min_y;
  wire below_min_after = same_ctx ? (held_y_next < {1'b0, min_y}) : below_min_alone;

  // Weight share, held * W < 256 * weight
  wire [16:0] share_product = held_y * weight_sum2_reg;
  wire [11:0] share_limit = {weight2_reg[s1_ctx_reg], 8'd0};
  wire [12:0] share_limit_less = {1'b0, share_limit} - {5'd0, weight_sum2_reg};
  wire share_alone = share_product < {5'd0, share_limit};
  wire share_next = !share_limit_less[12] & (share_product < {5'd0, share_limit_less[11:0]});
  wire share_after = same_ctx ? share_next : share_alone;

  // Free slots against the reservations of the other running contexts
  wire [CNT_W-1:0] own_reserve = (running_y && below_min_alone) ? (min_y - held_y) : {CNT_W{1'b0}};
  wire signed [12:0] reserve_margin = $signed(
      {4'd0, free_reg}
  ) + $signed(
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
  // covers the rule that a slot must be free
  wire ok_alone = below_max_alone & reserve_alone & (below_min_alone | share_alone);
  wire ok_after = below_max_after & reserve_after & (below_min_after | share_after);

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_port_reg     <= s1_port_reg;
    s2_req_reg      <= s1_req_reg;
    s2_tag_reg      <= s1_tag_reg;
    s2_ctx_reg      <= s1_ctx_reg;
    s2_flags_reg    <= s1_flags_reg;
    s2_mask_reg     <= s1_mask_reg;
    s2_invalid_reg  <= s1_invalid_reg;
    s2_running_reg  <= running_y;
    s2_ok_alone_reg <= ok_alone;
    s2_ok_after_reg <= ok_after;
  end

  // Stage 2, decision and slot allocation
  wire                   admit = s2_valid_reg & !s2_invalid_reg & s2_running_reg &
                                 (prev_admit_reg ? s2_ok_after_reg : s2_ok_alone_reg);
  wire [`JRT_STATUS_W-1:0] refuse_status = s2_invalid_reg ? `JRT_ST_INVALID :
                                           !s2_running_reg ? `JRT_ST_REJECTED : `JRT_ST_RETRY;
  wire [`JRT_CTX_W-1:0] free_ctx = slot_ctx_reg[s_free_slot];
  wire free_take = s_free_valid & alive_reg;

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
  reg [CNT_W-1:0] held_next        [0:CTXS-1];
  reg [CNT_W-1:0] deficit          [0:CTXS-1];
  reg [      9:0] sum_l1           [     0:7];
  reg [      9:0] sum_l2           [     0:3];
  reg [      9:0] sum_l3           [     0:1];
  reg [      9:0] reserve_sum_next;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      held_next[c] = held_reg[c];
      if (admit && s2_ctx_reg == c[`JRT_CTX_W-1:0]) begin
        held_next[c] = held_next[c] + 1'b1;
      end
      if (free_take && free_ctx == c[`JRT_CTX_W-1:0]) begin
        held_next[c] = held_next[c] - 1'b1;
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
      end
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      slot_ctx_reg[slot_pick] <= s2_ctx_reg;
    end
  end

  // Output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      imm_valid_reg <= 1'b0;
    end else begin
      imm_valid_reg <= s2_valid_reg & !admit;
    end
  end

  always @(posedge clk) begin
    out_tag_reg    <= s2_tag_reg;
    out_ctx_reg    <= s2_ctx_reg;
    out_port_reg   <= s2_port_reg;
    out_status_reg <= refuse_status;
  end

  assign m_imm_valid  = imm_valid_reg & rst_n;
  assign m_imm_port   = out_port_reg;
  assign m_imm_status = out_status_reg;
  assign m_imm_tag    = out_tag_reg;
  assign m_imm_ctx    = out_ctx_reg;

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
        slot_pick, s2_req_reg, s2_tag_reg, s2_ctx_reg, s2_port_reg, s2_flags_reg, s2_mask_reg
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
      assign slots_idle[gc] = (held_reg[gc] == {CNT_W{1'b0}}) & !run1[gc] & !run2_reg[gc] &
                              !(s1_valid_reg && s1_ctx_reg == gc) & !(s2_valid_reg && s2_ctx_reg == gc);
    end
  endgenerate

  assign free_slots = free_reg;

endmodule
