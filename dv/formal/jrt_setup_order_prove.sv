// Bounded wait of the setup order: the setup scheduler's world picks against
// the object-space queue in jrt_setup_ctrl
`include "jrt_defs.vh"

module jrt_setup_order_prove (
    input                                  clk,
    input                                  rst_n,
    input  [                          1:0] s_push,
    input                                  s_obj_push,
    input  [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [                `JRT_CTX_W-1:0] s_charge_ctx,
    input                                  s_setup_ready
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam AGE_W = 11;

  // Small configuration: two context setup lists and the object-space queue,
  // each a queue of two rays, escalation after two cycles. The REQ read is
  // granted at once, because its arbitration is a pause of the ray buffer.
  localparam USED = 2;
  localparam OBJ_SRC = USED;
  localparam NUM_SRC = USED + 1;
  localparam DEPTH = 2;
  localparam NUM_RAY = NUM_SRC * DEPTH;
  localparam ESC_AGE = 2;
  localparam WORLD_DEPTH = 4;
  localparam BOUND = ESC_AGE + NUM_RAY + WORLD_DEPTH;
  localparam RAY_AGE_W = 10;
  localparam WAIT_W = 6;

  reg  [      NUM_RAY-1:0] valid_reg;
  reg  [    RAY_AGE_W-1:0] age_reg       [0:NUM_RAY-1];
  reg  [       WAIT_W-1:0] wait_reg      [0:NUM_RAY-1];
  reg                      req_data_reg;

  wire [NUM_CTX*AGE_W-1:0] head_age;
  wire [      NUM_CTX-1:0] list_ready;
  wire                     pick_valid;
  wire                     pick_ready;
  wire [        CTX_W-1:0] pick_ctx;
  wire                     pick_escalated;
  wire                     oldest_valid;
  wire [        AGE_W-1:0] oldest_age;
  wire                     req_valid;
  wire                     obj_ready;
  wire                     obj_valid = valid_reg[OBJ_SRC*DEPTH];
  wire                     obj_take = obj_valid && obj_ready;

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_list
      if (g < USED) begin : g_used
        assign list_ready[g] = valid_reg[g*DEPTH];
        assign head_age[g*AGE_W+:AGE_W] = {{(AGE_W - RAY_AGE_W) {1'b0}}, age_reg[g*DEPTH]};
      end else begin : g_unused
        assign list_ready[g] = 1'b0;
        assign head_age[g*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end
    end
  endgenerate

  wire take = pick_valid && pick_ready;

  // Setup scheduler, charged for every object-space setup
  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (list_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (s_weight),
      .s_head_age      (head_age),
      .s_esc_age       (ESC_AGE[`JRT_ESC_AGE_W-1:0]),
      .s_charge_valid  (obj_take),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_ctx      (pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (oldest_valid),
      .m_oldest_age    (oldest_age)
  );

  // Request data, writeback and record ports are left out: the REQ read
  // answers a cycle after its grant and writeback always has room.
  /* verilator lint_off PINCONNECTEMPTY */
  jrt_setup_ctrl #(
      .AGE_W(AGE_W)
  ) u_setup_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_pick_valid     (pick_valid),
      .s_pick_ready     (pick_ready),
      .s_pick_slot      ({SLOT_W{1'b0}}),
      .s_oldest_valid   (oldest_valid),
      .s_oldest_age     (oldest_age),
      .s_esc_age        (ESC_AGE[`JRT_ESC_AGE_W-1:0]),
      .m_world_valid    (),
      .m_req_valid      (req_valid),
      .m_req_ready      (1'b1),
      .m_req_slot       (),
      .s_req_valid      (req_data_reg),
      .s_req_data       ({`JRT_REQ_W{1'b0}}),
      .s_obj_enter      (s_obj_push),
      .s_obj_valid      (obj_valid),
      .s_obj_ready      (obj_ready),
      .s_obj_slot       ({SLOT_W{1'b0}}),
      .s_obj_org        (96'd0),
      .s_obj_dir        (96'd0),
      .s_obj_tmin       (32'd0),
      .s_obj_inst_id    (32'd0),
      .s_obj_inst_flags (8'd0),
      .m_setup_valid    (),
      .m_setup_ready    (s_setup_ready),
      .m_setup_tag      (),
      .m_setup_org      (),
      .m_setup_dir      (),
      .s_setup_valid    (1'b0),
      .s_setup_ready    (),
      .s_setup_tag      (81'd0),
      .s_setup_org      (96'd0),
      .s_setup_dir      (96'd0),
      .s_setup_inv      (96'd0),
      .s_setup_axes     (6'd0),
      .s_setup_shear    (96'd0),
      .m_box_wr_valid   (),
      .m_box_wr_object  (),
      .m_box_wr_slot    (),
      .m_box_wr_data    (),
      .m_tri_wr_valid   (),
      .m_tri_wr_object  (),
      .m_tri_wr_slot    (),
      .m_tri_wr_data    (),
      .m_hit_init_valid (),
      .m_hit_init_ready (1'b1),
      .m_hit_init_slot  (),
      .m_hit_init_data  (),
      .m_cull_init_valid(),
      .m_cull_init_slot (),
      .m_cull_init_data (),
      .m_tmin_wr_valid  (),
      .m_tmin_wr_slot   (),
      .m_tmin_wr_data   (),
      .m_charge_valid   (),
      .m_charge_ctx     (),
      .m_enq_valid      (),
      .m_enq_ready      (1'b1),
      .m_enq_slot       (),
      .m_enq_ctx        (),
      .m_ctl_rd_slot    (),
      .s_ctl_rd_data    ({`JRT_CTL_W{1'b0}})
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reset in the first cycle only. Weights are registers, so they hold, and
  // only the contexts in use have rays to charge.
  reg first_reg = 1'b1;
  reg [NUM_CTX*`JRT_WEIGHT_W-1:0] weight_reg;

  always @(posedge clk) begin
    first_reg  <= 1'b0;
    weight_reg <= s_weight;
  end

  integer k;

  always @(*) begin
    assume (rst_n == !first_reg);
    if (!first_reg) assume (s_weight == weight_reg);
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      if (k >= USED) assume (s_weight[k*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] == 4'd1);
      else assume (s_weight[k*`JRT_WEIGHT_W+:`JRT_WEIGHT_W] != 4'd0);
    end
    assume (s_charge_ctx < USED);
  end

  // Issue and arrival per source. A world ray issues at its pick, and an
  // object-space ray as setup takes it.
  wire [NUM_SRC-1:0] issue;
  wire [NUM_SRC-1:0] push;

  generate
    for (g = 0; g < NUM_SRC; g = g + 1) begin : g_source
      if (g < USED) begin : g_list_source
        assign issue[g] = take && pick_ctx == g;
        assign push[g]  = s_push[g];
      end else begin : g_obj_source
        assign issue[g] = obj_take;
        assign push[g]  = s_obj_push;
      end
    end
  endgenerate

  // Environment: a ray joins only a queue with room
  integer e;

  always @(*) begin
    for (e = 0; e < NUM_SRC; e = e + 1) begin
      if (push[e]) assume (!valid_reg[e*DEPTH+DEPTH-1] || issue[e]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_data_reg <= 1'b0;
    end else begin
      req_data_reg <= req_valid;
    end
  end

  // Queues shift on an issue and every waiting ray ages. A wait counts the
  // cycles in which setup would take an entry.
  wire [NUM_RAY-1:0] kept_valid;
  wire [NUM_RAY-1:0] fill;

  generate
    for (g = 0; g < NUM_RAY; g = g + 1) begin : g_ray
      localparam SRC = g / DEPTH;
      localparam POS = g % DEPTH;
      wire from_valid;
      wire [RAY_AGE_W-1:0] from_age;
      wire [WAIT_W-1:0] from_wait;

      if (POS == DEPTH - 1) begin : g_tail
        assign from_valid = !issue[SRC] && valid_reg[g];
        assign from_age   = age_reg[g];
        assign from_wait  = wait_reg[g];
      end else begin : g_inner
        assign from_valid = issue[SRC] ? valid_reg[g+1] : valid_reg[g];
        assign from_age   = issue[SRC] ? age_reg[g+1] : age_reg[g];
        assign from_wait  = issue[SRC] ? wait_reg[g+1] : wait_reg[g];
      end
      if (POS == 0) begin : g_first
        assign fill[g] = push[SRC] && !from_valid;
      end else begin : g_later
        assign fill[g] = push[SRC] && !from_valid && kept_valid[g-1];
      end

      assign kept_valid[g] = from_valid;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[g] <= 1'b0;
        end else begin
          valid_reg[g] <= from_valid || fill[g];
        end
        age_reg[g] <= fill[g] ? {RAY_AGE_W{1'b0}} :
            (from_age == {RAY_AGE_W{1'b1}}) ? from_age : from_age + 1'b1;
        wait_reg[g] <= fill[g] ? {WAIT_W{1'b0}} :
            (from_wait == {WAIT_W{1'b1}} || !s_setup_ready) ? from_wait : from_wait + 1'b1;
      end
    end
  endgenerate

  // Property: every ray issues within the bound
  reg late;
  reg long_wait;
  integer w;

  always @(*) begin
    late = 1'b0;
    long_wait = 1'b0;
    for (w = 0; w < NUM_RAY; w = w + 1) begin
      if (valid_reg[w] && wait_reg[w] >= BOUND) late = 1'b1;
      if (valid_reg[w] && wait_reg[w] >= BOUND - 2) long_wait = 1'b1;
    end
    if (rst_n) begin
      wait_bounded : assert (!late);
      cover_long_wait : cover (long_wait);
    end
  end

endmodule
