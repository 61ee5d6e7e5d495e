// Parked rays and resumes. When commit parks a ray we keep its context, and the
// ray counts as parked once its ANYHIT record has left commit. A resume is
// matched against the slot's parked flag, context, park sequence and tag in the
// cycle it is taken, and a matching one puts the ray on the resume queue. The
// queue is first in first out, so its head is its oldest ray, and the leaf
// lists take that head ahead of their other source whenever it is the older.
// The slot stays marked as resumed until leaf issue takes it, and its decision
// is kept for commit. Parked rays of a context in ERROR or RESETTING end with
// ABORTED at once, one per cycle.
`include "jrt_defs.vh"

module jrt_resume_ctrl (
    input clk,
    input rst_n,
    // !rst_n for the port gates alone, ahead of the reset tree to the flops
    input port_hold,

    // Resume port
    input                      s_resume_valid,
    output                     s_resume_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 31:22 are reserved
    input  [`JRT_RESUME_W-1:0] s_resume_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Control state of the resumed slot
    output [`JRT_SLOT_W-1:0] m_match_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // A resume compares only the tag and the park sequence
    input  [ `JRT_CTL_W-1:0] s_match_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Park, with the context of the parking slot
    input                   s_park_valid,
    input [`JRT_SLOT_W-1:0] s_park_slot,

    // ANYHIT record handed to the result unit, the ray is parked from here
    input                   s_parked_valid,
    input [`JRT_SLOT_W-1:0] s_parked_slot,

    output [`JRT_SLOT_W-1:0] m_park_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the context is kept
    input  [ `JRT_CTL_W-1:0] s_park_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context states
    input [`JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,

    // Dropped resumes by the context named in them
    output [`JRT_NUM_CTX-1:0] m_drop,

    // Parked rays of a stopped context
    output                   m_abort_valid,
    output [`JRT_SLOT_W-1:0] m_abort_slot,

    // Matched resumes toward the leaf lists
    output                   m_rsm_valid,
    input                    m_rsm_ready,
    output [`JRT_SLOT_W-1:0] m_rsm_slot,
    output [ `JRT_CTX_W-1:0] m_rsm_ctx,
    output [            8:0] m_rsm_age,

    // Leaf issue of a resumed slot, and its decision at commit
    output [`JRT_NUM_SLOTS-1:0] m_resumed,
    input                       s_take_valid,
    input  [   `JRT_SLOT_W-1:0] s_take_slot,
    input  [   `JRT_SLOT_W-1:0] s_decision_rd_slot,
    output [               1:0] m_decision_rd_data,

    // Parked slots and waiting resumes, for the checkers
    output [`JRT_NUM_SLOTS-1:0] m_parked,
    output [`JRT_NUM_SLOTS-1:0] m_pending
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;

  integer i;

  reg alive_reg;
  reg [NUM_SLOTS-1:0] parked_reg;
  reg [NUM_SLOTS-1:0] resumed_reg;
  reg [CTX_W-1:0] ctx_reg[0:NUM_SLOTS-1];
  reg [8:0] now_reg;
  reg [8:0] stamp_reg[0:NUM_SLOTS-1];
  reg [1:0] decision_reg[0:NUM_SLOTS-1];
  reg [NUM_CTX-1:0] drop_reg;

  // The resume port is ready from the first cycle after reset
  assign s_resume_ready = alive_reg && !port_hold;

  // Match in the cycle the resume is taken
  wire take = s_resume_valid && s_resume_ready;
  wire [SLOT_W-1:0] r_slot = s_resume_data[`JRT_RSM_SLOT];
  wire [`JRT_SEQ_W-1:0] r_seq = s_resume_data[`JRT_RSM_SEQ];
  wire [CTX_W-1:0] r_ctx = s_resume_data[`JRT_RSM_CTX];
  wire [1:0] r_decision = s_resume_data[`JRT_RSM_DECISION];
  wire [`JRT_TAG_W-1:0] r_tag = s_resume_data[`JRT_RSM_TAG];

  assign m_match_rd_slot = r_slot;

  wire match = parked_reg[r_slot] && ctx_reg[r_slot] == r_ctx &&
               s_match_rd_data[`JRT_CTL_SEQ] == r_seq && s_match_rd_data[`JRT_CTL_TAG] == r_tag &&
               r_decision != 2'd3;
  wire resume = take && match;

  // Parked rays of stopped contexts, taken when no resume is matched
  reg [NUM_CTX-1:0] stopped;
  reg [NUM_SLOTS-1:0] doomed;
  reg [`JRT_CST_W-1:0] state_c;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      state_c = s_ctx_state[i*`JRT_CST_W+:`JRT_CST_W];
      stopped[i] = state_c != `JRT_CST_RUNNING && state_c != `JRT_CST_DRAINING;
    end
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      doomed[i] = parked_reg[i] && stopped[ctx_reg[i]];
    end
  end

  wire doomed_any;
  wire [SLOT_W-1:0] doomed_slot;

  jrt_intake_pick u_doomed (
      .s_bits (doomed),
      .m_any  (doomed_any),
      .m_index(doomed_slot)
  );

  wire abort = doomed_any && !resume;

  assign m_abort_valid  = abort;
  assign m_abort_slot   = doomed_slot;

  // Park
  assign m_park_rd_slot = s_park_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg   <= 1'b0;
      now_reg     <= 9'd0;
      parked_reg  <= {NUM_SLOTS{1'b0}};
      resumed_reg <= {NUM_SLOTS{1'b0}};
      drop_reg    <= {NUM_CTX{1'b0}};
    end else begin
      alive_reg <= 1'b1;
      now_reg   <= now_reg + 9'd1;
      drop_reg  <= {NUM_CTX{1'b0}};
      if (take && !match) begin
        drop_reg[r_ctx] <= 1'b1;
      end
      if (s_take_valid) begin
        resumed_reg[s_take_slot] <= 1'b0;
      end
      if (resume) begin
        parked_reg[r_slot]  <= 1'b0;
        resumed_reg[r_slot] <= 1'b1;
      end
      if (abort) begin
        parked_reg[doomed_slot] <= 1'b0;
      end
      if (s_parked_valid) begin
        parked_reg[s_parked_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_park_valid) begin
      ctx_reg[s_park_slot] <= s_park_rd_data[`JRT_CTL_CTX];
    end
    if (resume) begin
      decision_reg[r_slot] <= r_decision;
      stamp_reg[r_slot]    <= now_reg;
    end
  end

  assign m_drop = drop_reg;

  // Resume queue
  // Resumes are matched at most one per cycle and a slot is queued at most
  // once, so the queue never refuses one.
  wire queue_valid;
  wire queue_take;
  wire [SLOT_W-1:0] queue_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room and occupancy are only watched by the checkers
  wire queue_room;
  wire [SLOT_W:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_fifo #(
      .WIDTH  (SLOT_W),
      .DEPTH  (NUM_SLOTS),
      .PTR_W  (SLOT_W),
      .COUNT_W(SLOT_W + 1)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(resume),
      .s_ready(queue_room),
      .s_data (r_slot),
      .m_valid(queue_valid),
      .m_ready(queue_take),
      .m_data (queue_slot),
      .m_count(queue_count)
  );

  // Head register toward the lists
  reg head_valid_reg;
  reg [SLOT_W-1:0] head_slot_reg;

  assign queue_take = queue_valid && (!head_valid_reg || m_rsm_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      head_slot_reg  <= {SLOT_W{1'b0}};
    end else if (queue_take) begin
      head_valid_reg <= 1'b1;
      head_slot_reg  <= queue_slot;
    end else if (m_rsm_ready) begin
      head_valid_reg <= 1'b0;
    end
  end

  // Queued slots, for the checkers
  reg [NUM_SLOTS-1:0] pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (queue_take) begin
        pending_reg[queue_slot] <= 1'b0;
      end
      if (resume) begin
        pending_reg[r_slot] <= 1'b1;
      end
    end
  end

  assign m_rsm_valid        = head_valid_reg;
  assign m_rsm_slot         = head_slot_reg;
  assign m_pending          = pending_reg;

  // A resume reaches the lists within one cycle per older resume and a few
  // more, far below 512 cycles, so 9-bit stamps are enough
  assign m_rsm_ctx          = ctx_reg[head_slot_reg];
  assign m_rsm_age          = now_reg - stamp_reg[head_slot_reg];
  assign m_resumed          = resumed_reg;
  assign m_decision_rd_data = decision_reg[s_decision_rd_slot];
  assign m_parked           = parked_reg;

endmodule
