// Slot ownership in the ready lists: a slot handed to the lists leaves them
// exactly once, in its own list's order, and never while it is elsewhere
`include "jrt_defs.vh"

// Small configuration: four slots and two contexts
`define JRT_PROVE_SLOT_W 2
`define JRT_PROVE_CTX_W 1

module jrt_ready_lists_prove (
    input                   clk,
    input                   rst_n,
    input                   s_prio_valid,
    input [`JRT_PROVE_SLOT_W-1:0] s_prio_slot,
    input [ `JRT_PROVE_CTX_W-1:0] s_prio_ctx,
    input                   s_enq_valid,
    input [`JRT_PROVE_SLOT_W-1:0] s_enq_slot,
    input [ `JRT_PROVE_CTX_W-1:0] s_enq_ctx,
    input                   s_deq_valid,
    input [ `JRT_PROVE_CTX_W-1:0] s_deq_ctx,
    input [`JRT_PROVE_SLOT_W-1:0] watch_slot
);

  localparam CTX_W = `JRT_PROVE_CTX_W;
  localparam NUM_CTX = 1 << CTX_W;
  localparam SLOT_W = `JRT_PROVE_SLOT_W;
  localparam NUM_SLOTS = 1 << SLOT_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam AGE_W = 4;

  wire                    enq_ready;
  wire [      SLOT_W-1:0] deq_slot;
  wire [     NUM_CTX-1:0] ready;
  wire [NUM_CTX*AGE_W-1:0] head_age;

  jrt_ready_lists #(
      .NUM_SRC  (1),
      .AGE_W    (AGE_W),
      .NUM_SLOTS(NUM_SLOTS),
      .SLOT_W   (SLOT_W),
      .NUM_CTX  (NUM_CTX),
      .CTX_W    (CTX_W)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_prio_valid(s_prio_valid),
      .s_prio_slot (s_prio_slot),
      .s_prio_ctx  (s_prio_ctx),
      .s_prio_age  ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({SLOT_W{1'b0}}),
      .s_front_ctx  ({CTX_W{1'b0}}),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid (s_enq_valid),
      .s_enq_ready (enq_ready),
      .s_enq_slot  (s_enq_slot),
      .s_enq_ctx   (s_enq_ctx),
      .s_enq_age   ({AGE_W{1'b0}}),
      .s_deq_valid (s_deq_valid),
      .s_deq_ctx   (s_deq_ctx),
      .m_deq_slot  (deq_slot),
      .m_ready     (ready),
      .m_head_age  (head_age)
  );

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) assume (rst_n == !first_reg);

  // The watched slot is any one slot, fixed for the whole run
  reg [SLOT_W-1:0] watch_first_reg;

  always @(posedge clk) watch_first_reg <= watch_slot;

  always @(*) if (!first_reg) assume (watch_slot == watch_first_reg);

  // Rays reaching the lists this cycle: the priority lane first, then the arbiter
  wire              arb_valid = u_lists.arb_valid;
  wire [SLOT_W-1:0] arb_slot = u_lists.arb_slot;
  wire [ CTX_W-1:0] arb_ctx = u_lists.arb_ctx;
  wire              enq_take = s_enq_valid && enq_ready;

  // Shadow: slots held by the lists or their skid buffer, and list lengths
  reg [NUM_SLOTS-1:0] inside_reg;
  reg [COUNT_W-1:0] length_reg[0:NUM_CTX-1];

  // The watched slot: in the skid buffer, in a list, and how many rays are ahead of it
  reg watch_skid_reg;
  reg watch_listed_reg;
  reg [CTX_W-1:0] watch_ctx_reg;
  reg [COUNT_W-1:0] watch_ahead_reg;

  integer c;

  // Environment: only held slots are dequeued, only free slots are enqueued
  always @(*) begin
    if (rst_n) begin
      if (s_deq_valid) assume (ready[s_deq_ctx]);
      if (s_prio_valid) assume (!inside_reg[s_prio_slot]);
      if (s_enq_valid) assume (!inside_reg[s_enq_slot]);
      if (s_prio_valid && s_enq_valid) assume (s_prio_slot != s_enq_slot);
    end
  end

  // Properties
  wire watch_front = watch_listed_reg && watch_ahead_reg == {COUNT_W{1'b0}};
  reg  length_wrong;

  always @(*) begin
    length_wrong = 1'b0;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (ready[c] != (length_reg[c] != {COUNT_W{1'b0}})) length_wrong = 1'b1;
    end
    if (rst_n && !first_reg) begin
      // A list is ready exactly while it holds rays
      ready_matches_length : assert (!length_wrong);

      // Nothing leaves the lists that was not in them
      if (s_deq_valid) begin
        dequeued_was_inside : assert (inside_reg[deq_slot]);
      end

      // The watched slot leaves at its turn in its own list, and only then
      if (s_deq_valid && s_deq_ctx == watch_ctx_reg && watch_front) begin
        watched_leaves_in_order : assert (deq_slot == watch_slot);
      end
      if (s_deq_valid && !(s_deq_ctx == watch_ctx_reg && watch_front)) begin
        watched_stays : assert (deq_slot != watch_slot);
      end

      // The arbiter hands on only what the skid buffer took
      if (arb_valid && arb_slot == watch_slot) begin
        watched_from_skid : assert (watch_skid_reg);
      end
    end
  end

  // Shadow update
  reg [1:0] joined;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg       <= {NUM_SLOTS{1'b0}};
      watch_skid_reg   <= 1'b0;
      watch_listed_reg <= 1'b0;
      watch_ctx_reg    <= {CTX_W{1'b0}};
      watch_ahead_reg  <= {COUNT_W{1'b0}};
      for (c = 0; c < NUM_CTX; c = c + 1) length_reg[c] <= {COUNT_W{1'b0}};
    end else begin
      if (s_deq_valid) inside_reg[deq_slot] <= 1'b0;
      if (s_prio_valid) inside_reg[s_prio_slot] <= 1'b1;
      if (enq_take) inside_reg[s_enq_slot] <= 1'b1;

      for (c = 0; c < NUM_CTX; c = c + 1) begin
        joined = {1'b0, s_prio_valid && s_prio_ctx == c[CTX_W-1:0]} +
                 {1'b0, arb_valid && arb_ctx == c[CTX_W-1:0]};
        length_reg[c] <= length_reg[c] + {{(COUNT_W - 2) {1'b0}}, joined} -
                         {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == c[CTX_W-1:0]};
      end

      // Watched slot
      if (enq_take && s_enq_slot == watch_slot) watch_skid_reg <= 1'b1;
      if (arb_valid && arb_slot == watch_slot) watch_skid_reg <= 1'b0;

      if (s_prio_valid && s_prio_slot == watch_slot) begin
        watch_listed_reg <= 1'b1;
        watch_ctx_reg    <= s_prio_ctx;
        watch_ahead_reg  <= length_reg[s_prio_ctx] -
            {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == s_prio_ctx};
      end else if (arb_valid && arb_slot == watch_slot) begin
        watch_listed_reg <= 1'b1;
        watch_ctx_reg    <= arb_ctx;
        watch_ahead_reg  <= length_reg[arb_ctx] +
            {{(COUNT_W - 1) {1'b0}}, s_prio_valid && s_prio_ctx == arb_ctx} -
            {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == arb_ctx};
      end else if (watch_listed_reg && s_deq_valid && s_deq_ctx == watch_ctx_reg) begin
        if (watch_front) begin
          watch_listed_reg <= 1'b0;
        end else begin
          watch_ahead_reg <= watch_ahead_reg - 1'b1;
        end
      end
    end
  end

endmodule
