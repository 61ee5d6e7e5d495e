// Slot ownership proof of jrt_ready_lists at eight slots and four contexts
`include "jrt_defs.vh"

`define JRT_PROVE_SLOT_W 3
`define JRT_PROVE_CTX_W 2

module jrt_ready_lists_prove (
    input                         clk,
    input                         rst_n,
    input                         s_prio_valid,
    input [`JRT_PROVE_SLOT_W-1:0] s_prio_slot,
    input [ `JRT_PROVE_CTX_W-1:0] s_prio_ctx,
    input                         s_front_valid,
    input [`JRT_PROVE_SLOT_W-1:0] s_front_slot,
    input [ `JRT_PROVE_CTX_W-1:0] s_front_ctx,
    input                         s_enq_valid,
    input [`JRT_PROVE_SLOT_W-1:0] s_enq_slot,
    input [ `JRT_PROVE_CTX_W-1:0] s_enq_ctx,
    input                         s_deq_valid,
    input [ `JRT_PROVE_CTX_W-1:0] s_deq_ctx
);

  localparam CTX_W = `JRT_PROVE_CTX_W;
  localparam NUM_CTX = 1 << CTX_W;
  localparam SLOT_W = `JRT_PROVE_SLOT_W;
  localparam NUM_SLOTS = 1 << SLOT_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam AGE_W = 4;
  localparam ENTRY_W = SLOT_W + CTX_W;
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  wire                     enq_ready;
  wire [       SLOT_W-1:0] deq_slot;
  wire [      NUM_CTX-1:0] ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CTX*AGE_W-1:0] head_age;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .s_front_valid(s_front_valid),
      .s_front_slot (s_front_slot),
      .s_front_ctx  (s_front_ctx),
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

  // Arbiter output and skid buffer state
  wire               arb_valid = u_lists.arb_valid;
  wire [ SLOT_W-1:0] arb_slot = u_lists.arb_slot;
  wire [  CTX_W-1:0] arb_ctx = u_lists.arb_ctx;
  wire               enq_take = s_enq_valid && enq_ready;
  wire [        1:0] skid_count = u_lists.g_skid[0].u_skid.count_reg;
  wire               skid_rd = u_lists.g_skid[0].u_skid.rd_ptr_reg;
  wire               skid_wr = u_lists.g_skid[0].u_skid.wr_ptr_reg;
  wire [ENTRY_W-1:0] skid_front = u_lists.g_skid[0].u_skid.mem_reg[skid_rd][ENTRY_W-1:0];
  wire [ENTRY_W-1:0] skid_back = u_lists.g_skid[0].u_skid.mem_reg[!skid_rd][ENTRY_W-1:0];

  // Shadow of every slot: listed, its list, and the rays ahead of it
  reg [NUM_SLOTS-1:0] listed_reg;
  reg [CTX_W-1:0] list_reg[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] ahead_reg[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] length_reg[0:NUM_CTX-1];
  reg [ENTRY_W-1:0] skid_reg[0:1];
  reg [1:0] skid_length_reg;
  reg [NUM_SLOTS-1:0] inside_reg;

  integer c;
  integer s;
  integer t;

  // Environment: only held slots are dequeued, only free slots are enqueued
  always @(*) begin
    if (rst_n) begin
      if (s_deq_valid) assume (ready[s_deq_ctx]);
      if (s_prio_valid) assume (!inside_reg[s_prio_slot]);
      if (s_enq_valid) assume (!inside_reg[s_enq_slot]);
      if (s_front_valid) assume (!inside_reg[s_front_slot]);
      if (s_prio_valid && s_enq_valid) assume (s_prio_slot != s_enq_slot);
      if (s_front_valid && s_prio_valid) assume (s_front_slot != s_prio_slot);
      if (s_front_valid && s_enq_valid) assume (s_front_slot != s_enq_slot);
    end
  end

  // Properties, then the invariants that make them inductive
  wire [SLOT_W-1:0] skid_front_slot = skid_reg[0][SLOT_W-1:0];
  wire [SLOT_W-1:0] skid_back_slot = skid_reg[1][SLOT_W-1:0];
  wire refresh_any = u_lists.last_valid_reg;
  wire [CTX_W-1:0] refresh_ctx = u_lists.last_ctx_reg;

  reg length_wrong;
  reg count_wrong;
  reg held_wrong;
  reg rank_wrong;
  reg head_wrong;
  reg tail_wrong;
  reg next_wrong;
  reg link_wrong;
  reg in_skid;
  reg [COUNT_W:0] total;
  reg [COUNT_W:0] held;
  reg [SLOT_W-1:0] pointer;
  reg [SLOT_W-1:0] behind;

  // A list register is checked by looking up the slot it names in the shadow
  always @(*) begin
    length_wrong = 1'b0;
    count_wrong = 1'b0;
    held_wrong = 1'b0;
    rank_wrong = 1'b0;
    head_wrong = 1'b0;
    tail_wrong = 1'b0;
    next_wrong = 1'b0;
    link_wrong = 1'b0;

    // Lists
    total = {{(COUNT_W - 1) {1'b0}}, skid_length_reg};
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      total = total + {1'b0, length_reg[c]};
      if (ready[c] != (length_reg[c] != {COUNT_W{1'b0}})) length_wrong = 1'b1;
      if (u_lists.count_reg[c] != length_reg[c] || length_reg[c] > NUM_SLOTS[COUNT_W-1:0]) count_wrong = 1'b1;
      if (length_reg[c] != {COUNT_W{1'b0}}) begin
        pointer = u_lists.head_reg[c];
        if (!(listed_reg[pointer] && list_reg[pointer] == c[CTX_W-1:0] &&
              ahead_reg[pointer] == {COUNT_W{1'b0}})) begin
          head_wrong = 1'b1;
        end
        pointer = u_lists.tail_reg[c];
        if (!(listed_reg[pointer] && list_reg[pointer] == c[CTX_W-1:0] &&
              ahead_reg[pointer] + ONE == length_reg[c])) begin
          tail_wrong = 1'b1;
        end
      end
      if (length_reg[c] > ONE && !(refresh_any && refresh_ctx == c[CTX_W-1:0])) begin
        pointer = u_lists.next_reg[c];
        if (!(listed_reg[pointer] && list_reg[pointer] == c[CTX_W-1:0] && ahead_reg[pointer] == ONE)) begin
          next_wrong = 1'b1;
        end
      end
    end

    // Every slot
    held = {(COUNT_W + 1) {1'b0}};
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      held = held + {{COUNT_W{1'b0}}, inside_reg[s]};
      in_skid = (skid_length_reg != 2'd0 && skid_front_slot == s[SLOT_W-1:0]) ||
                (skid_length_reg == 2'd2 && skid_back_slot == s[SLOT_W-1:0]);
      if (inside_reg[s] != (listed_reg[s] || in_skid) || (listed_reg[s] && in_skid)) held_wrong = 1'b1;

      if (listed_reg[s]) begin
        if (ahead_reg[s] >= length_reg[list_reg[s]]) rank_wrong = 1'b1;
        for (t = s + 1; t < NUM_SLOTS; t = t + 1) begin
          if (listed_reg[t] && list_reg[t] == list_reg[s] && ahead_reg[t] == ahead_reg[s]) rank_wrong = 1'b1;
        end
        // A front link still in its write register counts as written
        behind = (u_lists.front_write_reg && u_lists.front_write_slot_reg == s[SLOT_W-1:0]) ?
            u_lists.front_write_next_reg : u_lists.link_slot_reg[s];
        if (ahead_reg[s] + ONE < length_reg[list_reg[s]] &&
            !(listed_reg[behind] && list_reg[behind] == list_reg[s] && ahead_reg[behind] == ahead_reg[s] + ONE)) begin
          link_wrong = 1'b1;
        end
      end
    end
    if (skid_length_reg == 2'd2 && skid_front_slot == skid_back_slot) held_wrong = 1'b1;

    if (rst_n && !first_reg) begin
      // A list is ready exactly while it holds rays
      ready_matches_length : assert (!length_wrong);

      // A dequeue takes a held slot at the front of its own list
      if (s_deq_valid) begin
        dequeued_was_inside : assert (inside_reg[deq_slot]);
        leaves_in_order :
        assert (listed_reg[deq_slot] && list_reg[deq_slot] == s_deq_ctx &&
                ahead_reg[deq_slot] == {COUNT_W{1'b0}});
      end

      // The arbiter hands on the oldest ray of the skid buffer
      if (arb_valid) begin
        arbiter_from_skid : assert (skid_length_reg != 2'd0 && {arb_ctx, arb_slot} == skid_reg[0]);
      end

      // A held slot is in one place, at one position
      held_once : assert (!held_wrong);
      positions_distinct : assert (!rank_wrong);

      // List registers against the shadow
      count_matches : assert (!count_wrong);
      total_matches : assert (total == held);
      head_matches : assert (!head_wrong);
      tail_matches : assert (!tail_wrong);
      next_matches : assert (!next_wrong);
      links_match : assert (!link_wrong);

      // Skid buffer against the shadow
      skid_count_matches : assert (skid_count == skid_length_reg && skid_length_reg != 2'd3);
      skid_pointers : assert (skid_wr == (skid_rd ^ skid_count[0]));
      if (skid_count != 2'd0) begin
        skid_front_matches : assert (skid_front == skid_reg[0]);
      end
      if (skid_count == 2'd2) begin
        skid_back_matches : assert (skid_back == skid_reg[1]);
      end
    end
  end

  // Shadow update
  // In one cycle the front of a list may leave, the priority lane joins ahead
  // of the arbiter, and a returned ray goes in front of the list as it then
  // stands.
  wire [COUNT_W-1:0] prio_ahead = length_reg[s_prio_ctx] -
      {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == s_prio_ctx};
  wire [COUNT_W-1:0] arb_ahead = length_reg[arb_ctx] +
      {{(COUNT_W - 1) {1'b0}}, s_prio_valid && s_prio_ctx == arb_ctx} -
      {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == arb_ctx};
  wire [COUNT_W-1:0] prio_behind = {{(COUNT_W - 1) {1'b0}}, s_front_valid && s_front_ctx == s_prio_ctx};
  wire [COUNT_W-1:0] arb_behind = {{(COUNT_W - 1) {1'b0}}, s_front_valid && s_front_ctx == arb_ctx};
  reg  [COUNT_W-1:0] behind_front;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg      <= {NUM_SLOTS{1'b0}};
      listed_reg      <= {NUM_SLOTS{1'b0}};
      skid_length_reg <= 2'd0;
      for (c = 0; c < NUM_CTX; c = c + 1) length_reg[c] <= {COUNT_W{1'b0}};
    end else begin
      if (s_deq_valid) inside_reg[deq_slot] <= 1'b0;
      if (s_prio_valid) inside_reg[s_prio_slot] <= 1'b1;
      if (enq_take) inside_reg[s_enq_slot] <= 1'b1;
      if (s_front_valid) inside_reg[s_front_slot] <= 1'b1;

      for (c = 0; c < NUM_CTX; c = c + 1) begin
        length_reg[c] <= length_reg[c] +
            {{(COUNT_W - 1) {1'b0}}, s_prio_valid && s_prio_ctx == c[CTX_W-1:0]} +
            {{(COUNT_W - 1) {1'b0}}, arb_valid && arb_ctx == c[CTX_W-1:0]} +
            {{(COUNT_W - 1) {1'b0}}, s_front_valid && s_front_ctx == c[CTX_W-1:0]} -
            {{(COUNT_W - 1) {1'b0}}, s_deq_valid && s_deq_ctx == c[CTX_W-1:0]};
      end

      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        behind_front = {{(COUNT_W - 1) {1'b0}}, s_front_valid && s_front_ctx == list_reg[s]};
        if (s_front_valid && s_front_slot == s[SLOT_W-1:0]) begin
          listed_reg[s] <= 1'b1;
          list_reg[s]   <= s_front_ctx;
          ahead_reg[s]  <= {COUNT_W{1'b0}};
        end else if (s_prio_valid && s_prio_slot == s[SLOT_W-1:0]) begin
          listed_reg[s] <= 1'b1;
          list_reg[s]   <= s_prio_ctx;
          ahead_reg[s]  <= prio_ahead + prio_behind;
        end else if (arb_valid && arb_slot == s[SLOT_W-1:0]) begin
          listed_reg[s] <= 1'b1;
          list_reg[s]   <= arb_ctx;
          ahead_reg[s]  <= arb_ahead + arb_behind;
        end else if (listed_reg[s] && s_deq_valid && s_deq_ctx == list_reg[s]) begin
          if (ahead_reg[s] == {COUNT_W{1'b0}}) begin
            listed_reg[s] <= 1'b0;
          end else begin
            ahead_reg[s] <= ahead_reg[s] - ONE + behind_front;
          end
        end else begin
          ahead_reg[s] <= ahead_reg[s] + behind_front;
        end
      end

      // Skid buffer, one in and one out per cycle
      if (arb_valid) begin
        skid_reg[0] <= skid_reg[1];
        if (enq_take) begin
          skid_reg[skid_length_reg[1]] <= {s_enq_ctx, s_enq_slot};
        end
      end else if (enq_take) begin
        skid_reg[skid_length_reg[0]] <= {s_enq_ctx, s_enq_slot};
      end
      skid_length_reg <= skid_length_reg + {1'b0, enq_take} - {1'b0, arb_valid};
    end
  end

endmodule
