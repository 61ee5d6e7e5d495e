// Set of waiting slots with a round-robin pick. Any number of sources may add
// a slot in a cycle without a handshake, because a slot is in one place at a
// time and its own bit is its reserved room. One slot per cycle leaves through
// a registered valid/ready output, taken in rotating order so that no slot
// waits behind a stream of lower-numbered ones.
`include "jrt_defs.vh"

module jrt_slot_queue #(
    parameter NUM_SET = 2
) (
    input clk,
    input rst_n,

    // Slots joining the set
    input [            NUM_SET-1:0] s_set_valid,
    input [NUM_SET*`JRT_SLOT_W-1:0] s_set_slot,

    // Slot leaving the set
    output                   m_valid,
    input                    m_ready,
    output [`JRT_SLOT_W-1:0] m_slot,

    // Waiting slots, for the checkers
    output [`JRT_NUM_SLOTS-1:0] m_pending
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;

  integer i;

  reg [NUM_SLOTS-1:0] pending_reg;
  reg [NUM_SLOTS-1:0] above_reg;
  reg out_valid_reg;
  reg [SLOT_W-1:0] out_slot_reg;

  // Slots above the last pick go first
  wire upper_any;
  wire [SLOT_W-1:0] upper_index;
  wire lower_any;
  wire [SLOT_W-1:0] lower_index;

  jrt_intake_pick u_upper (
      .s_bits (pending_reg & above_reg),
      .m_any  (upper_any),
      .m_index(upper_index)
  );

  jrt_intake_pick u_lower (
      .s_bits (pending_reg),
      .m_any  (lower_any),
      .m_index(lower_index)
  );

  wire take = lower_any && (!out_valid_reg || m_ready);
  wire [SLOT_W-1:0] pick = upper_any ? upper_index : lower_index;

  reg [NUM_SLOTS-1:0] set_bits;
  wire [NUM_SLOTS-1:0] above_next = ({NUM_SLOTS{1'b1}} << pick) << 1;
  wire [NUM_SLOTS-1:0] pick_bit = {{(NUM_SLOTS - 1) {1'b0}}, take} << pick;

  always @(*) begin
    set_bits = {NUM_SLOTS{1'b0}};
    for (i = 0; i < NUM_SET; i = i + 1) begin
      if (s_set_valid[i]) begin
        set_bits[s_set_slot[i*SLOT_W+:SLOT_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {NUM_SLOTS{1'b0}};
      above_reg     <= {NUM_SLOTS{1'b0}};
      out_valid_reg <= 1'b0;
      out_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~pick_bit) | set_bits;
      if (take) begin
        above_reg     <= above_next;
        out_valid_reg <= 1'b1;
        out_slot_reg  <= pick;
      end else if (m_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  assign m_valid   = out_valid_reg;
  assign m_slot    = out_slot_reg;
  assign m_pending = pending_reg;

endmodule
