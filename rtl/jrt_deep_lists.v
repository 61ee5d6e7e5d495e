// Deep lists in front of box issue. A ray whose ring holds six or more
// entries may spill at its next writeback, so it joins its context's deep
// list instead of the box list, and the box scheduler sees a context's deep
// head only while the context can reserve a staging block. A waiting deep ray
// therefore never holds back the shallow rays of its context. Within a
// context the older of the two heads goes first. Rays that come back through
// the box queue (replays, pops and lookup retries) bring the cycle they became
// ready, kept per slot here, so every head's age counts from that cycle.
`include "jrt_defs.vh"

module jrt_deep_lists #(
    parameter AGE_W = 11
) (
    input clk,
    input rst_n,

    // Rays on their way to the box lists
    input                      s_prio_valid,
    input  [  `JRT_SLOT_W-1:0] s_prio_slot,
    input  [   `JRT_CTX_W-1:0] s_prio_ctx,
    input  [              1:0] s_enq_valid,
    output [              1:0] s_enq_ready,
    input  [2*`JRT_SLOT_W-1:0] s_enq_slot,
    input  [ 2*`JRT_CTX_W-1:0] s_enq_ctx,

    // Picked rays back in front of their lists
    input                    s_front_valid,
    input  [`JRT_SLOT_W-1:0] s_front_slot,
    input  [ `JRT_CTX_W-1:0] s_front_ctx,
    input  [      AGE_W-1:0] s_front_age,
    output                   m_front_valid,
    output [`JRT_SLOT_W-1:0] m_front_slot,
    output [ `JRT_CTX_W-1:0] m_front_ctx,
    output [      AGE_W-1:0] m_front_age,

    // Rays joining the box queue, with the age they already have
    input [              2:0] s_stamp_valid,
    input [3*`JRT_SLOT_W-1:0] s_stamp_slot,
    input [      3*AGE_W-1:0] s_stamp_age,

    // Shallow rays to the box lists
    output                     m_prio_valid,
    output [  `JRT_SLOT_W-1:0] m_prio_slot,
    output [   `JRT_CTX_W-1:0] m_prio_ctx,
    output [              1:0] m_enq_valid,
    input  [              1:0] m_enq_ready,
    output [2*`JRT_SLOT_W-1:0] m_enq_slot,
    output [ 2*`JRT_CTX_W-1:0] m_enq_ctx,
    output [      2*AGE_W-1:0] m_enq_age,

    // Box lists
    input  [      `JRT_NUM_CTX-1:0] s_box_ready,
    input  [`JRT_NUM_CTX*AGE_W-1:0] s_box_age,
    input  [       `JRT_SLOT_W-1:0] s_box_slot,
    output                          m_box_deq_valid,

    // Stack: deep slots, room for one and for two more blocks per context
    input [         `JRT_NUM_SLOTS-1:0] s_deep,
    input [           `JRT_NUM_CTX-1:0] s_deep_ok,
    input [           `JRT_NUM_CTX-1:0] s_deep_ok2,
    input [`JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,

    // Contexts with a deep ray waiting, for reissued deep rays at box issue
    output [`JRT_NUM_CTX-1:0] m_deep_waiting,

    // Box scheduler
    output [      `JRT_NUM_CTX-1:0] m_ready,
    output [`JRT_NUM_CTX*AGE_W-1:0] m_head_age,
    input                           s_pick_valid,
    input                           s_pick_ready,
    input  [        `JRT_CTX_W-1:0] s_pick_ctx,
    output [       `JRT_SLOT_W-1:0] m_pick_slot,
    output                          m_pick_deep,
    output [             AGE_W-1:0] m_pick_age
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam CST_W = `JRT_CST_W;

  integer i;

  // Ready cycles of rays in the box queue
  reg [AGE_W-1:0] now_reg;
  reg [AGE_W-1:0] stamp_reg[0:`JRT_NUM_SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {AGE_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      if (s_stamp_valid[i]) begin
        stamp_reg[s_stamp_slot[i*SLOT_W+:SLOT_W]] <= now_reg - s_stamp_age[i*AGE_W+:AGE_W];
      end
    end
  end

  // Source 0 is setup, whose rays are new. Source 1 is the box queue.
  wire [AGE_W-1:0] queue_age = now_reg - stamp_reg[s_enq_slot[SLOT_W+:SLOT_W]];
  wire [2*AGE_W-1:0] enq_age = {queue_age, {AGE_W{1'b0}}};

  // Routing by the deep flag, which stays fixed while a ray waits in a list
  wire prio_deep = s_deep[s_prio_slot];
  wire front_deep = s_deep[s_front_slot];
  wire [1:0] enq_deep = {s_deep[s_enq_slot[SLOT_W+:SLOT_W]], s_deep[s_enq_slot[0+:SLOT_W]]};
  wire [1:0] deep_enq_ready;

  assign m_front_valid = s_front_valid && !front_deep;
  assign m_front_slot  = s_front_slot;
  assign m_front_ctx   = s_front_ctx;
  assign m_front_age   = s_front_age;
  assign m_prio_valid  = s_prio_valid && !prio_deep;
  assign m_prio_slot  = s_prio_slot;
  assign m_prio_ctx   = s_prio_ctx;
  assign m_enq_valid  = s_enq_valid & ~enq_deep;
  assign m_enq_slot   = s_enq_slot;
  assign m_enq_ctx    = s_enq_ctx;
  assign m_enq_age    = enq_age;
  assign s_enq_ready  = (m_enq_ready & ~enq_deep) | (deep_enq_ready & enq_deep);

  // Deep lists
  wire [NUM_CTX-1:0] deep_ready;
  wire [NUM_CTX*AGE_W-1:0] deep_age;
  wire [SLOT_W-1:0] deep_slot;
  wire deep_deq;

  jrt_ready_lists #(
      .NUM_SRC(2),
      .AGE_W  (AGE_W)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (s_prio_valid && prio_deep),
      .s_prio_slot  (s_prio_slot),
      .s_prio_ctx   (s_prio_ctx),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(s_front_valid && front_deep),
      .s_front_slot (s_front_slot),
      .s_front_ctx  (s_front_ctx),
      .s_front_age  (s_front_age),
      .s_enq_valid  (s_enq_valid & enq_deep),
      .s_enq_ready  (deep_enq_ready),
      .s_enq_slot   (s_enq_slot),
      .s_enq_ctx    (s_enq_ctx),
      .s_enq_age    (enq_age),
      .s_deq_valid  (deep_deq),
      .s_deq_ctx    (s_pick_ctx),
      .m_deq_slot   (deep_slot),
      .m_ready      (deep_ready),
      .m_head_age   (deep_age)
  );

  // A deep pick reserves at box issue one cycle later, so in the next cycle
  // its context needs room for two more blocks. A reissued ray at box issue
  // reserves only for a context with no deep ray waiting, so it never takes
  // the block of a head offered here.
  reg pending_valid_reg;
  reg [CTX_W-1:0] pending_ctx_reg;

  reg [NUM_CTX-1:0] room;
  reg [NUM_CTX-1:0] eligible;
  reg [NUM_CTX-1:0] deep_first;
  reg [NUM_CTX-1:0] choose_deep;
  reg [NUM_CTX*AGE_W-1:0] head_age;
  reg stopped;

  // A stopped context's deep heads are offered whatever the room, so that
  // box issue can abort them
  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      stopped = s_ctx_state[i*CST_W+:CST_W] != `JRT_CST_RUNNING &&
                s_ctx_state[i*CST_W+:CST_W] != `JRT_CST_DRAINING;
      room[i] = (pending_valid_reg && pending_ctx_reg == i[CTX_W-1:0]) ? s_deep_ok2[i] :
          s_deep_ok[i];
      eligible[i] = deep_ready[i] && (room[i] || stopped);
      deep_first[i] = !s_box_ready[i] || deep_age[i*AGE_W+:AGE_W] > s_box_age[i*AGE_W+:AGE_W];
      choose_deep[i] = eligible[i] && deep_first[i];
      head_age[i*AGE_W+:AGE_W] = choose_deep[i] ? deep_age[i*AGE_W+:AGE_W] :
          s_box_age[i*AGE_W+:AGE_W];
    end
  end

  assign m_ready        = s_box_ready | eligible;
  assign m_head_age     = head_age;
  assign m_deep_waiting = deep_ready;

  wire take = s_pick_valid && s_pick_ready;
  wire take_deep = take && choose_deep[s_pick_ctx];

  assign deep_deq        = take_deep;
  assign m_box_deq_valid = take && !choose_deep[s_pick_ctx];
  assign m_pick_slot     = choose_deep[s_pick_ctx] ? deep_slot : s_box_slot;
  assign m_pick_deep     = choose_deep[s_pick_ctx];
  assign m_pick_age      = head_age[s_pick_ctx*AGE_W+:AGE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
    end else begin
      pending_valid_reg <= take_deep;
    end
    pending_ctx_reg <= s_pick_ctx;
  end

endmodule
