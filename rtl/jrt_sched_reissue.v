// Chained rays handed back by fills, waiting beside the box or leaf scheduler.
// The queue is first in, first out, so its head is its oldest ray, and the
// head's age decides its turn against the scheduler's pick. A head that has
// waited ESC_AGE cycles goes first unless an escalated pick is older. Younger
// heads alternate with round-robin picks and give way to escalated ones.
`include "jrt_defs.vh"

module jrt_sched_reissue #(
    parameter AGE_W = 11
) (
    input clk,
    input rst_n,

    // Ray handed back by a fill
    input                   s_set_valid,
    input [`JRT_SLOT_W-1:0] s_set_slot,

    // Neither side may issue this cycle
    input s_hold,

    // Scheduler pick
    input                       s_pick_valid,
    input                       s_pick_escalated,
    input  [         AGE_W-1:0] s_pick_age,
    input  [`JRT_ESC_AGE_W-1:0] s_esc_age,
    output                      m_pick_ready,

    // Reissue of the head
    output                   m_take,
    output [`JRT_SLOT_W-1:0] m_slot,

    // Waiting slots, for the checkers
    output [`JRT_NUM_SLOTS-1:0] m_pending
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // Slot and stamp rings, kept apart so that each stays a small flop array
  reg [SLOT_W-1:0] slot_mem_reg[0:NUM_SLOTS-1];
  reg [AGE_W-1:0] stamp_mem_reg[0:NUM_SLOTS-1];
  reg [SLOT_W-1:0] wr_ptr_reg;
  reg [SLOT_W-1:0] rd_ptr_reg;
  reg [SLOT_W:0] count_reg;
  reg [AGE_W-1:0] now_reg;
  reg [AGE_W-1:0] head_age_reg;
  reg turn_reg;
  reg [NUM_SLOTS-1:0] pending_reg;

  wire head_valid = count_reg != {(SLOT_W + 1) {1'b0}};
  wire pop = m_take;
  wire [SLOT_W-1:0] rd_ptr_next = rd_ptr_reg + {{(SLOT_W - 1) {1'b0}}, pop};
  wire [SLOT_W:0] count_next = count_reg + {{SLOT_W{1'b0}}, s_set_valid} - {{SLOT_W{1'b0}}, pop};

  // Turn
  wire [AGE_W-1:0] esc_age = {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age};
  wire head_old = head_valid && head_age_reg >= esc_age;
  wire head_first = head_old && (!s_pick_escalated || head_age_reg >= s_pick_age);

  assign m_take = head_valid && !s_hold &&
      (!s_pick_valid || head_first || (turn_reg && !s_pick_escalated));
  assign m_pick_ready = !s_hold && !m_take;
  assign m_slot = slot_mem_reg[rd_ptr_reg];
  assign m_pending = pending_reg;

  // Head age for the next cycle
  // A stamp is the cycle of the push, and the ray becomes the head one cycle
  // later at the earliest with an age of zero.
  wire next_is_new = s_set_valid && count_next == {{SLOT_W{1'b0}}, 1'b1};
  wire head_moves = pop || !head_valid;
  reg [AGE_W-1:0] head_age_next;

  always @(*) begin
    if (next_is_new) begin
      head_age_next = {AGE_W{1'b0}};
    end else if (head_moves) begin
      head_age_next = now_reg - stamp_mem_reg[rd_ptr_next];
    end else if (head_age_reg == AGE_MAX) begin
      head_age_next = AGE_MAX;
    end else begin
      head_age_next = head_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg   <= {SLOT_W{1'b0}};
      rd_ptr_reg   <= {SLOT_W{1'b0}};
      count_reg    <= {(SLOT_W + 1) {1'b0}};
      now_reg      <= {AGE_W{1'b0}};
      head_age_reg <= {AGE_W{1'b0}};
      turn_reg     <= 1'b0;
      pending_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      if (s_set_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      rd_ptr_reg   <= rd_ptr_next;
      count_reg    <= count_next;
      now_reg      <= now_reg + 1'b1;
      head_age_reg <= head_age_next;
      if (head_valid && s_pick_valid && !s_hold) begin
        turn_reg <= !m_take;
      end
      if (pop) begin
        pending_reg[m_slot] <= 1'b0;
      end
      if (s_set_valid) begin
        pending_reg[s_set_slot] <= 1'b1;
      end
    end
  end

  // Storage needs no reset
  always @(posedge clk) begin
    if (s_set_valid) begin
      slot_mem_reg[wr_ptr_reg]  <= s_set_slot;
      stamp_mem_reg[wr_ptr_reg] <= now_reg;
    end
  end

endmodule
