// Leaf issue order. Three paths offer a ray for the leaf issue slot: the leaf
// scheduler's pick from the context lists, chained rays handed back by fills,
// and held instance records, which wait in lists of their own per context and
// are picked by weight once the instance queue has room. Normally the paths
// take turns. Once the oldest head of all three has waited the escalation age,
// that head issues, whatever its path.
`include "jrt_defs.vh"

module jrt_leaf_pick #(
    parameter AGE_W = 11
) (
    input clk,
    input rst_n,

    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input [            `JRT_ESC_AGE_W-1:0] s_esc_age,

    // Leaf scheduler
    input                    s_pick_valid,
    output                   s_pick_ready,
    input  [`JRT_SLOT_W-1:0] s_pick_slot,
    input  [      AGE_W-1:0] s_pick_age,
    input                    s_oldest_valid,
    input  [      AGE_W-1:0] s_oldest_age,

    // Chained rays handed back by fills
    input                   s_reissue_valid,
    input [`JRT_SLOT_W-1:0] s_reissue_slot,

    // Instance records that found the instance queue full
    input                    s_hold_valid,
    input  [`JRT_SLOT_W-1:0] s_hold_slot,
    input  [ `JRT_CTX_W-1:0] s_hold_ctx,
    output                   m_hold_any,

    // Line queue and instance queue room
    input s_room,
    input s_inst_room,

    // Issue
    output                   m_issue_valid,
    output [`JRT_SLOT_W-1:0] m_issue_slot,
    output                   m_issue_reissue,
    output                   m_issue_hold,
    output                   m_issue_escalated,
    output [      AGE_W-1:0] m_issue_age
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam ESC_W = `JRT_ESC_AGE_W;

  localparam [1:0] PATH_PICK = 2'd0;
  localparam [1:0] PATH_REISSUE = 2'd1;
  localparam [1:0] PATH_HOLD = 2'd2;

  reg [AGE_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {AGE_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // Reissue queue
  // Fills hand back at most one chained ray per cycle and a slot is in one
  // place at a time, so one entry per slot is enough and no ready is needed.
  // The entries sit in a RAM, and the head is either the read data of the
  // last cycle's read or a register, so it can be taken in every cycle. A ray
  // that arrives while no head follows goes straight to the head register.
  localparam REISSUE_W = SLOT_W + AGE_W;

  wire reissue_valid;
  wire reissue_take;
  wire [REISSUE_W-1:0] reissue_head;
  wire [REISSUE_W-1:0] reissue_entry = {now_reg, s_reissue_slot};
  wire [REISSUE_W-1:0] reissue_rdata;

  reg [SLOT_W-1:0] reissue_wr_ptr_reg;
  reg [SLOT_W-1:0] reissue_rd_ptr_reg;
  reg [SLOT_W:0] reissue_stored_reg;
  reg reissue_read_reg;
  reg reissue_held_reg;
  reg [REISSUE_W-1:0] reissue_held_entry_reg;

  assign reissue_valid = reissue_read_reg || reissue_held_reg;
  assign reissue_head = reissue_read_reg ? reissue_rdata : reissue_held_entry_reg;

  wire reissue_next = !reissue_valid || reissue_take;
  wire reissue_read = reissue_next && reissue_stored_reg != {(SLOT_W + 1) {1'b0}};
  wire reissue_direct = s_reissue_valid && reissue_next && !reissue_read;
  wire reissue_store = s_reissue_valid && !reissue_direct;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REISSUE_W),
      .ADDR_W(SLOT_W)
  ) u_reissue_ram (
      .clk    (clk),
      .s_we   (reissue_store),
      .s_waddr(reissue_wr_ptr_reg),
      .s_wdata(reissue_entry),
      .s_re   (reissue_read),
      .s_raddr(reissue_rd_ptr_reg),
      .m_rdata(reissue_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      reissue_wr_ptr_reg <= {SLOT_W{1'b0}};
      reissue_rd_ptr_reg <= {SLOT_W{1'b0}};
      reissue_stored_reg <= {(SLOT_W + 1) {1'b0}};
      reissue_read_reg   <= 1'b0;
      reissue_held_reg   <= 1'b0;
    end else begin
      reissue_wr_ptr_reg <= reissue_wr_ptr_reg + {{(SLOT_W - 1) {1'b0}}, reissue_store};
      reissue_rd_ptr_reg <= reissue_rd_ptr_reg + {{(SLOT_W - 1) {1'b0}}, reissue_read};
      reissue_stored_reg <= reissue_stored_reg + {{SLOT_W{1'b0}}, reissue_store} -
          {{SLOT_W{1'b0}}, reissue_read};
      reissue_read_reg <= reissue_read;
      reissue_held_reg <= !reissue_read && (reissue_direct || (reissue_valid && !reissue_take));
    end
  end

  // Read data is kept in the head register when the head waits
  always @(posedge clk) begin
    if (reissue_direct) begin
      reissue_held_entry_reg <= reissue_entry;
    end else if (reissue_read_reg && !reissue_take) begin
      reissue_held_entry_reg <= reissue_rdata;
    end
  end

  wire [SLOT_W-1:0] reissue_slot = reissue_head[SLOT_W-1:0];
  wire [AGE_W-1:0] reissue_age = now_reg - reissue_head[SLOT_W+:AGE_W];

  // Held records by context
  wire [NUM_CTX-1:0] hold_ready;
  wire [NUM_CTX*AGE_W-1:0] hold_head_age;
  wire hold_pick_valid;
  wire hold_take;
  wire [`JRT_CTX_W-1:0] hold_pick_ctx;
  wire hold_oldest_valid;
  wire [AGE_W-1:0] hold_oldest_age;
  wire [SLOT_W-1:0] hold_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  // Held records enter on the priority lane, which is never refused
  jrt_ready_lists #(
      .NUM_SRC(1),
      .AGE_W  (AGE_W)
  ) u_hold_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (s_hold_valid),
      .s_prio_slot  (s_hold_slot),
      .s_prio_ctx   (s_hold_ctx),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({SLOT_W{1'b0}}),
      .s_front_ctx  ({`JRT_CTX_W{1'b0}}),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid  (1'b0),
      .s_enq_ready  (),
      .s_enq_slot   ({SLOT_W{1'b0}}),
      .s_enq_ctx    ({`JRT_CTX_W{1'b0}}),
      .s_enq_age    ({AGE_W{1'b0}}),
      .s_deq_valid  (hold_take),
      .s_deq_ctx    (hold_pick_ctx),
      .m_deq_slot   (hold_slot),
      .m_ready      (hold_ready),
      .m_head_age   (hold_head_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  // Without instance queue room no held record may issue, so none is offered.
  // Whether the hold pick escalated follows from its age below.
  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_hold_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (hold_ready),
      .s_eligible      ({NUM_CTX{s_inst_room}}),
      .s_weight        (s_weight),
      .s_head_age      (hold_head_age),
      .s_esc_age       (s_esc_age),
      .s_charge_valid  (1'b0),
      .s_charge_ctx    ({`JRT_CTX_W{1'b0}}),
      .m_pick_valid    (hold_pick_valid),
      .m_pick_ready    (hold_take),
      .m_pick_ctx      (hold_pick_ctx),
      .m_pick_escalated(),
      .m_oldest_valid  (hold_oldest_valid),
      .m_oldest_age    (hold_oldest_age)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_hold_any = |hold_ready;

  // Oldest head of all paths
  wire [AGE_W-1:0] esc_age = {{(AGE_W - ESC_W) {1'b0}}, s_esc_age};
  wire pick_old = s_oldest_valid && s_oldest_age >= esc_age;
  wire reissue_old = reissue_valid && reissue_age >= esc_age;
  wire hold_old = hold_oldest_valid && hold_oldest_age >= esc_age;
  wire escalate = pick_old || reissue_old || hold_old;

  // Equal ages go to the pick, then to the held record
  wire pick_beats_hold = !hold_oldest_valid || s_oldest_age >= hold_oldest_age;
  wire pick_beats_reissue = !reissue_valid || s_oldest_age >= reissue_age;
  wire hold_beats_reissue = !reissue_valid || hold_oldest_age >= reissue_age;
  wire pick_oldest = s_oldest_valid && pick_beats_hold && pick_beats_reissue;
  wire hold_oldest = !pick_oldest && hold_oldest_valid && hold_beats_reissue;

  reg [1:0] escalate_path;

  always @(*) begin
    if (pick_oldest) begin
      escalate_path = PATH_PICK;
    end else if (hold_oldest) begin
      escalate_path = PATH_HOLD;
    end else begin
      escalate_path = PATH_REISSUE;
    end
  end

  // Turns
  // The path after the last one served goes first, so each waiting path
  // issues at least every third cycle.
  reg  [1:0] last_path_reg;
  reg  [1:0] turn_path;

  wire [2:0] offer = {hold_pick_valid, reissue_valid, s_pick_valid};

  always @(*) begin
    case (last_path_reg)
      PATH_PICK:
      turn_path = offer[PATH_REISSUE] ? PATH_REISSUE : offer[PATH_HOLD] ? PATH_HOLD : PATH_PICK;
      PATH_REISSUE:
      turn_path = offer[PATH_HOLD] ? PATH_HOLD : offer[PATH_PICK] ? PATH_PICK : PATH_REISSUE;
      default:
      turn_path = offer[PATH_PICK] ? PATH_PICK : offer[PATH_REISSUE] ? PATH_REISSUE : PATH_HOLD;
    endcase
  end

  wire [1:0] path = escalate ? escalate_path : turn_path;
  wire go = s_room && (|offer);

  assign s_pick_ready = go && path == PATH_PICK;
  assign reissue_take = go && path == PATH_REISSUE;
  assign hold_take = go && path == PATH_HOLD;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_path_reg <= PATH_PICK;
    end else if (go && !escalate) begin
      last_path_reg <= turn_path;
    end
  end

  assign m_issue_valid = go;
  assign m_issue_slot = hold_take ? hold_slot : reissue_take ? reissue_slot : s_pick_slot;
  assign m_issue_reissue = reissue_take;
  assign m_issue_hold = hold_take;
  assign m_issue_escalated = escalate && go;

  // Age of the issued ray, kept in case its lookup is answered with RETRY
  wire [AGE_W-1:0] hold_pick_age = hold_head_age[hold_pick_ctx*AGE_W+:AGE_W];

  assign m_issue_age = hold_take ? hold_pick_age : reissue_take ? reissue_age : s_pick_age;

endmodule
