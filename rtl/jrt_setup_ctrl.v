// Setup issue and setup writeback. A ray picked by the setup scheduler reads
// its request from REQ and waits in the world queue, whose room is reserved at
// the pick. Object-space rays go into jrt_setup ahead of world rays, unless the
// oldest head of the setup lists has waited the escalation age and is older
// than the object-space head. While a list head is older than a queued
// object-space ray, only escalated world picks are taken. Writeback stores the
// box and triangle records of the ray's space, initializes the best hit and
// culling distance in world space, puts the ray on its box list and charges an
// object-space setup to its context.
`include "jrt_defs.vh"

module jrt_setup_ctrl #(
    parameter SETUP_TAG_W = 81,
    parameter AGE_W       = 11
) (
    input clk,
    input rst_n,

    // Setup scheduler pick and its escalation candidate
    input                       s_pick_valid,
    output                      s_pick_ready,
    input  [   `JRT_SLOT_W-1:0] s_pick_slot,
    input                       s_oldest_valid,
    input  [         AGE_W-1:0] s_oldest_age,
    input  [`JRT_ESC_AGE_W-1:0] s_esc_age,

    // World rays entering jrt_setup
    output m_world_valid,

    // REQ read
    output                   m_req_valid,
    input                    m_req_ready,
    output [`JRT_SLOT_W-1:0] m_req_slot,
    input                    s_req_valid,
    input  [ `JRT_REQ_W-1:0] s_req_data,

    // Object-space rays from the instance path, and their entry into its queue
    input                    s_obj_enter,
    input                    s_obj_valid,
    output                   s_obj_ready,
    input  [`JRT_SLOT_W-1:0] s_obj_slot,
    input  [           95:0] s_obj_org,
    input  [           95:0] s_obj_dir,
    input  [           31:0] s_obj_tmin,
    input  [           31:0] s_obj_inst_id,
    input  [            7:0] s_obj_inst_flags,

    // jrt_setup
    output                   m_setup_valid,
    input                    m_setup_ready,
    output [SETUP_TAG_W-1:0] m_setup_tag,
    output [           95:0] m_setup_org,
    output [           95:0] m_setup_dir,

    input                    s_setup_valid,
    output                   s_setup_ready,
    input  [SETUP_TAG_W-1:0] s_setup_tag,
    input  [           95:0] s_setup_org,
    /* verilator lint_off UNUSEDSIGNAL */
    // The records keep the reciprocals and shear constants, not the direction
    input  [           95:0] s_setup_dir,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [           95:0] s_setup_inv,
    input  [            5:0] s_setup_axes,
    input  [           95:0] s_setup_shear,

    // Record writes
    output                   m_box_wr_valid,
    output                   m_box_wr_object,
    output [`JRT_SLOT_W-1:0] m_box_wr_slot,
    output [ `JRT_REQ_W-1:0] m_box_wr_data,
    output                   m_tri_wr_valid,
    output                   m_tri_wr_object,
    output [`JRT_SLOT_W-1:0] m_tri_wr_slot,
    output [ `JRT_REQ_W-1:0] m_tri_wr_data,
    output                   m_hit_init_valid,
    input                    m_hit_init_ready,
    output [`JRT_SLOT_W-1:0] m_hit_init_slot,
    output [ `JRT_REQ_W-1:0] m_hit_init_data,
    output                   m_cull_init_valid,
    output [`JRT_SLOT_W-1:0] m_cull_init_slot,
    output [  `JRT_FP_W-1:0] m_cull_init_data,
    output                   m_tmin_wr_valid,
    output [`JRT_SLOT_W-1:0] m_tmin_wr_slot,
    output [  `JRT_FP_W-1:0] m_tmin_wr_data,

    // Object-space setups, charged to the setup deficit of their context
    output                  m_charge_valid,
    output [`JRT_CTX_W-1:0] m_charge_ctx,

    // Box list enqueue
    output                   m_enq_valid,
    input                    m_enq_ready,
    output [`JRT_SLOT_W-1:0] m_enq_slot,
    output [ `JRT_CTX_W-1:0] m_enq_ctx,
    output [`JRT_SLOT_W-1:0] m_ctl_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the context is needed for the enqueue
    input  [ `JRT_CTL_W-1:0] s_ctl_rd_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam REC_W = `JRT_REQ_W;
  localparam FP_W = `JRT_FP_W;
  localparam WORLD_DEPTH = 4;
  localparam WORLD_W = SLOT_W + REC_W;
  localparam CREDIT_W = 3;

  // Setup tag: instance flags, instance ID or tmax, tmin, slot, object space
  localparam TAG_SECOND = `JRT_IFLAG_W;
  localparam TAG_TMIN = TAG_SECOND + FP_W;
  localparam TAG_SLOT = TAG_TMIN + FP_W;
  localparam TAG_OBJECT = TAG_SLOT + SLOT_W;

  // World queue room, taken at the pick and returned as the ray enters setup.
  // An escalated object-space head holds the pick back. While the oldest list
  // head is older than a queued object-space ray, an escalation can later send
  // the world queue ahead of that ray, so only escalated picks are taken then.
  // A round-robin pick could otherwise put a younger ray in the world queue,
  // which the escalation would carry past it. The flags are registered, and
  // the escalation flag is cleared by each pick, because a pick changes the
  // oldest head.
  reg obj_first_reg;
  reg world_older_reg;
  reg world_escalated_reg;
  reg [CREDIT_W-1:0] credit_reg;
  wire credit_take = s_pick_valid && s_pick_ready;
  wire credit_back;

  assign s_pick_ready = credit_reg != {CREDIT_W{1'b0}} && !obj_first_reg &&
      (!world_older_reg || world_escalated_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= WORLD_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, credit_take} +
                    {{(CREDIT_W - 1) {1'b0}}, credit_back};
    end
  end

  // Picked slots wait for their REQ read
  wire pick_q_valid;
  wire [SLOT_W-1:0] pick_q_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  // Room is tracked by the credits
  jrt_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (WORLD_DEPTH),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_pick_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(credit_take),
      .s_ready(),
      .s_data (s_pick_slot),
      .m_valid(pick_q_valid),
      .m_ready(m_req_ready),
      .m_data (pick_q_slot),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_req_valid = pick_q_valid;
  assign m_req_slot  = pick_q_slot;

  reg [SLOT_W-1:0] read_slot_reg;

  always @(posedge clk) begin
    if (m_req_valid && m_req_ready) begin
      read_slot_reg <= pick_q_slot;
    end
  end

  // World queue: slot, origin, direction, tmin, tmax
  wire world_valid;
  wire world_ready;
  wire [WORLD_W-1:0] world_head;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_fifo #(
      .WIDTH  (WORLD_W),
      .DEPTH  (WORLD_DEPTH),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_world_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_req_valid),
      .s_ready(),
      .s_data ({s_req_data, read_slot_reg}),
      .m_valid(world_valid),
      .m_ready(world_ready),
      .m_data (world_head),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign credit_back   = world_valid && world_ready;
  assign m_world_valid = credit_back;

  wire [SLOT_W-1:0] world_slot = world_head[SLOT_W-1:0];
  wire [REC_W-1:0] world_beat = world_head[SLOT_W+:REC_W];
  wire [`JRT_VEC_W-1:0] world_org = world_beat[`JRT_REQ0_ORG];
  wire [`JRT_VEC_W-1:0] world_dir = world_beat[`JRT_REQ0_DIR];
  wire [FP_W-1:0] world_tmin = world_beat[`JRT_REQ0_TMIN];
  wire [FP_W-1:0] world_tmax = world_beat[`JRT_REQ0_TMAX];

  // Ages of the object-space queue entries, which enter with the instance
  // step's mark and leave in order
  localparam OBJ_DEPTH = 4;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  reg     [AGE_W-1:0] obj_age_reg                                    [0:OBJ_DEPTH-1];
  reg     [      2:0] obj_count_reg;
  reg     [AGE_W-1:0] obj_tail_age_reg;
  wire                obj_take = s_obj_valid && s_obj_ready;
  wire    [      2:0] obj_slot_in = obj_count_reg - {2'd0, obj_take};
  integer             entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      obj_count_reg <= 3'd0;
    end else begin
      obj_count_reg <= obj_count_reg - {2'd0, obj_take} + {2'd0, s_obj_enter};
    end
  end

  // Age of the youngest entry
  always @(posedge clk) begin
    if (!rst_n || s_obj_enter) begin
      obj_tail_age_reg <= {AGE_W{1'b0}};
    end else if (obj_tail_age_reg != AGE_MAX) begin
      obj_tail_age_reg <= obj_tail_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < OBJ_DEPTH; entry = entry + 1) begin
      if (s_obj_enter && obj_slot_in == entry[2:0]) begin
        obj_age_reg[entry] <= {AGE_W{1'b0}};
      end else if (obj_take && entry < OBJ_DEPTH - 1) begin
        obj_age_reg[entry] <= (obj_age_reg[entry+1] == AGE_MAX) ? AGE_MAX : obj_age_reg[entry+1] + 1'b1;
      end else begin
        obj_age_reg[entry] <= (obj_age_reg[entry] == AGE_MAX) ? AGE_MAX : obj_age_reg[entry] + 1'b1;
      end
    end
  end

  // Escalation over both paths. The object-space head goes first unless the
  // world candidate has waited the escalation age and is the older one, and an
  // escalated object-space head holds the world pick back. The decision is
  // registered to keep the scheduler's candidate off the pick handshake, so it
  // acts a cycle late, which only delays an escalation by one cycle.
  wire [AGE_W-1:0] esc_age = {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age};
  wire [AGE_W-1:0] obj_head_age = obj_age_reg[0];
  wire world_escalated = s_oldest_valid && s_oldest_age >= esc_age;
  wire world_older = s_oldest_valid && s_obj_valid && s_oldest_age > obj_tail_age_reg;
  wire world_first = world_escalated && (!s_obj_valid || s_oldest_age > obj_head_age);
  wire obj_first = s_obj_valid && obj_head_age >= esc_age &&
      (!s_oldest_valid || obj_head_age >= s_oldest_age);
  reg world_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      world_first_reg     <= 1'b0;
      obj_first_reg       <= 1'b0;
      world_older_reg     <= 1'b0;
      world_escalated_reg <= 1'b0;
    end else begin
      world_first_reg     <= world_first;
      obj_first_reg       <= obj_first;
      world_older_reg     <= world_older;
      world_escalated_reg <= world_escalated && !credit_take;
    end
  end

  wire pick_obj = s_obj_valid && !(world_first_reg && world_valid);

  assign m_setup_valid = world_valid || s_obj_valid;
  assign world_ready = m_setup_ready && !pick_obj;
  assign s_obj_ready = m_setup_ready && pick_obj;
  assign m_setup_org = pick_obj ? s_obj_org : world_org;
  assign m_setup_dir = pick_obj ? s_obj_dir : world_dir;
  assign m_setup_tag = pick_obj ? {1'b1, s_obj_slot, s_obj_tmin, s_obj_inst_id, s_obj_inst_flags} :
                                  {1'b0, world_slot, world_tmin, world_tmax, 8'h00};

  // Writeback
  wire [SLOT_W-1:0] w_slot = s_setup_tag[TAG_SLOT+:SLOT_W];
  wire w_object = s_setup_tag[TAG_OBJECT];
  wire [31:0] w_tmin = s_setup_tag[TAG_TMIN+:FP_W];
  wire [31:0] w_second = s_setup_tag[TAG_SECOND+:FP_W];
  wire [7:0] w_inst_flags = w_object ? s_setup_tag[`JRT_IFLAG_W-1:0] : 8'h00;
  wire [31:0] w_inst_id = w_object ? w_second : 32'hffffffff;
  wire [31:0] w_tmax = w_second;

  wire w_room = w_object || m_hit_init_ready;

  // Records, spare bits zero
  reg [REC_W-1:0] box_record;
  reg [REC_W-1:0] tri_record;
  reg [REC_W-1:0] hit_record;

  always @(*) begin
    box_record = {REC_W{1'b0}};
    box_record[`JRT_WBOX_ORG] = s_setup_org;
    box_record[`JRT_WBOX_INV] = s_setup_inv;
    box_record[`JRT_WBOX_TMIN] = w_tmin;

    tri_record = {REC_W{1'b0}};
    tri_record[`JRT_WTRI_ORG] = s_setup_org;
    tri_record[`JRT_WTRI_SHEAR] = s_setup_shear;
    tri_record[`JRT_WTRI_AXES] = s_setup_axes;
    tri_record[`JRT_WTRI_INST_FLAGS] = w_inst_flags;
    tri_record[`JRT_WTRI_INST_ID] = w_inst_id;

    hit_record = {REC_W{1'b0}};
    hit_record[`JRT_HIT_T] = w_tmax;
    hit_record[`JRT_HIT_DET] = `JRT_FP_ONE;
    hit_record[`JRT_HIT_INST] = 32'hffffffff;
    hit_record[`JRT_HIT_EMPTY] = 1'b1;
  end
  wire w_take = s_setup_valid && w_room && m_enq_ready;

  assign s_setup_ready = w_room && m_enq_ready;

  assign m_box_wr_valid = w_take;
  assign m_box_wr_object = w_object;
  assign m_box_wr_slot = w_slot;
  assign m_box_wr_data = box_record;
  assign m_tri_wr_valid = w_take;
  assign m_tri_wr_object = w_object;
  assign m_tri_wr_slot = w_slot;
  assign m_tri_wr_data = tri_record;

  // Empty best hit: T = tmax over det = 1.0, so commit's reference is tmax
  assign m_hit_init_valid = s_setup_valid && !w_object && m_enq_ready;
  assign m_hit_init_slot = w_slot;
  assign m_hit_init_data = hit_record;
  assign m_cull_init_valid = w_take && !w_object;
  assign m_cull_init_slot = w_slot;
  assign m_cull_init_data = w_tmax;
  assign m_tmin_wr_valid = w_take && !w_object;
  assign m_tmin_wr_slot = w_slot;
  assign m_tmin_wr_data = w_tmin;

  assign m_ctl_rd_slot = w_slot;
  assign m_enq_valid = s_setup_valid && w_room;
  assign m_enq_slot = w_slot;
  assign m_enq_ctx = s_ctl_rd_data[`JRT_CTL_CTX];

  assign m_charge_valid = w_take && w_object;
  assign m_charge_ctx = s_ctl_rd_data[`JRT_CTL_CTX];

endmodule
