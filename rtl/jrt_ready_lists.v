// Per-context FIFO ready lists of one family (setup, box or leaf), linked
// through a 256-entry link array. Each skid-buffered source goes through a
// round-robin enqueue arbiter, and the priority port (box writeback) has a lane
// of its own, so up to two rays join the lists per cycle. Every head carries
// its age, and the scheduler's pick dequeues one head per cycle. A ray that
// was ready before it reached the lists brings the age it already has, so a
// head's age counts from the cycle its ray became ready. A picked ray that
// comes back without issuing goes in front of its list again, which keeps each
// list in ready order. With OLDEST_FIRST the enqueue arbiter takes the oldest
// skid head instead of rotating, so sources that are each in ready order join
// the lists in ready order too.
`include "jrt_defs.vh"

module jrt_ready_lists #(
    parameter NUM_SRC      = 3,
    parameter OLDEST_FIRST = 0,
    parameter AGE_W        = 11,
    parameter NUM_SLOTS    = `JRT_NUM_SLOTS,
    parameter SLOT_W       = `JRT_SLOT_W,
    parameter NUM_CTX      = `JRT_NUM_CTX,
    parameter CTX_W        = `JRT_CTX_W
) (
    input clk,
    input rst_n,

    // Priority enqueue, never refused
    input              s_prio_valid,
    input [SLOT_W-1:0] s_prio_slot,
    input [ CTX_W-1:0] s_prio_ctx,
    input [ AGE_W-1:0] s_prio_age,

    // Return to the front of a list, never refused
    input              s_front_valid,
    input [SLOT_W-1:0] s_front_slot,
    input [ CTX_W-1:0] s_front_ctx,
    input [ AGE_W-1:0] s_front_age,

    // Skid-buffered enqueue sources
    input  [       NUM_SRC-1:0] s_enq_valid,
    output [       NUM_SRC-1:0] s_enq_ready,
    input  [NUM_SRC*SLOT_W-1:0] s_enq_slot,
    input  [ NUM_SRC*CTX_W-1:0] s_enq_ctx,
    input  [ NUM_SRC*AGE_W-1:0] s_enq_age,

    // Dequeue by the scheduler's pick
    input               s_deq_valid,
    input  [ CTX_W-1:0] s_deq_ctx,
    output [SLOT_W-1:0] m_deq_slot,

    // List state for the scheduler
    output [NUM_CTX-1:0] m_ready,
    output [NUM_CTX*AGE_W-1:0] m_head_age
);

  localparam COUNT_W = SLOT_W + 1;
  localparam ENTRY_W = AGE_W + SLOT_W + CTX_W;
  localparam SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  integer i;
  integer k;

  // Cycle stamp
  reg [AGE_W-1:0] now_reg;

  // Skid buffers, each entry with the cycle its ray became ready
  wire [NUM_SRC-1:0] skid_valid;
  reg [NUM_SRC-1:0] skid_take;
  wire [NUM_SRC*ENTRY_W-1:0] skid_data;

  genvar g;
  generate
    for (g = 0; g < NUM_SRC; g = g + 1) begin : g_skid
      /* verilator lint_off UNUSEDSIGNAL */
      // The occupancy output is only watched by the FIFO checker
      wire [1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      jrt_fifo #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (2),
          .PTR_W  (1),
          .COUNT_W(2)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_enq_valid[g]),
          .s_ready(s_enq_ready[g]),
          .s_data({
            now_reg - s_enq_age[g*AGE_W+:AGE_W],
            s_enq_ctx[g*CTX_W+:CTX_W],
            s_enq_slot[g*SLOT_W+:SLOT_W]
          }),
          .m_valid(skid_valid[g]),
          .m_ready(skid_take[g]),
          .m_data(skid_data[g*ENTRY_W+:ENTRY_W]),
          .m_count(count)
      );
    end
  endgenerate

  // Skid heads on offer
  // With OLDEST_FIRST a head is offered only while no other head is older, so
  // the round robin below decides only between heads of equal age.
  wire [NUM_SRC-1:0] skid_offer;

  generate
    if (OLDEST_FIRST != 0) begin : g_oldest
      wire    [NUM_SRC*AGE_W-1:0] skid_age;
      reg     [      NUM_SRC-1:0] skid_passed;
      integer                     head;
      integer                     other;

      for (g = 0; g < NUM_SRC; g = g + 1) begin : g_age
        assign skid_age[g*AGE_W+:AGE_W] = now_reg - skid_data[g*ENTRY_W+SLOT_W+CTX_W+:AGE_W];
      end

      always @(*) begin
        for (head = 0; head < NUM_SRC; head = head + 1) begin
          skid_passed[head] = 1'b0;
          for (other = 0; other < NUM_SRC; other = other + 1) begin
            if (skid_valid[other] && skid_age[other*AGE_W+:AGE_W] > skid_age[head*AGE_W+:AGE_W]) begin
              skid_passed[head] = 1'b1;
            end
          end
        end
      end

      assign skid_offer = skid_valid & ~skid_passed;
    end else begin : g_rotate
      assign skid_offer = skid_valid;
    end
  endgenerate

  // Enqueue arbiter, round robin from the source after the last grant
  reg [SRC_W-1:0] arb_pointer_reg;
  reg arb_valid;
  reg [SRC_W-1:0] arb_source;
  reg [SRC_W-1:0] candidate;

  always @(*) begin
    arb_valid  = 1'b0;
    arb_source = {SRC_W{1'b0}};
    for (k = NUM_SRC - 1; k >= 0; k = k - 1) begin
      if ({1'b0, arb_pointer_reg} + k[SRC_W:0] >= NUM_SRC[SRC_W:0]) begin
        candidate = arb_pointer_reg + k[SRC_W-1:0] - NUM_SRC[SRC_W-1:0];
      end else begin
        candidate = arb_pointer_reg + k[SRC_W-1:0];
      end
      if (skid_offer[candidate]) begin
        arb_valid  = 1'b1;
        arb_source = candidate;
      end
    end
    skid_take = {NUM_SRC{1'b0}};
    skid_take[arb_source] = arb_valid;
  end

  wire [ENTRY_W-1:0] arb_entry = skid_data[arb_source*ENTRY_W+:ENTRY_W];
  wire [ SLOT_W-1:0] arb_slot = arb_entry[SLOT_W-1:0];
  wire [  CTX_W-1:0] arb_ctx = arb_entry[SLOT_W+CTX_W-1:SLOT_W];
  wire [  AGE_W-1:0] arb_stamp = arb_entry[ENTRY_W-1:SLOT_W+CTX_W];
  wire [  AGE_W-1:0] prio_stamp = now_reg - s_prio_age;
  wire [  AGE_W-1:0] front_stamp = now_reg - s_front_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      arb_pointer_reg <= {SRC_W{1'b0}};
    end else if (arb_valid) begin
      arb_pointer_reg <= (arb_source == NUM_SRC[SRC_W-1:0] - 1'b1) ? {SRC_W{1'b0}} : arb_source + 1'b1;
    end
  end

  // List state
  reg  [ SLOT_W-1:0] head_reg                                     [  0:NUM_CTX-1];
  reg  [ SLOT_W-1:0] tail_reg                                     [  0:NUM_CTX-1];
  reg  [ SLOT_W-1:0] next_reg                                     [  0:NUM_CTX-1];
  reg  [  AGE_W-1:0] next_stamp_reg                               [  0:NUM_CTX-1];
  reg  [  AGE_W-1:0] age_reg                                      [  0:NUM_CTX-1];
  reg  [COUNT_W-1:0] count_reg                                    [  0:NUM_CTX-1];
  reg  [ SLOT_W-1:0] head_next                                    [  0:NUM_CTX-1];
  reg  [ SLOT_W-1:0] tail_next                                    [  0:NUM_CTX-1];
  reg  [ SLOT_W-1:0] next_next                                    [  0:NUM_CTX-1];
  reg  [  AGE_W-1:0] next_stamp_next                              [  0:NUM_CTX-1];
  reg  [  AGE_W-1:0] age_next                                     [  0:NUM_CTX-1];
  reg  [COUNT_W-1:0] count_next                                   [  0:NUM_CTX-1];
  reg                last_valid_reg;
  reg  [  CTX_W-1:0] last_ctx_reg;

  // Link array, each entry holding the successor and the cycle it was linked
  reg  [ SLOT_W-1:0] link_slot_reg                                [0:NUM_SLOTS-1];
  reg  [  AGE_W-1:0] link_stamp_reg                               [0:NUM_SLOTS-1];

  // Successor of the list dequeued last cycle
  // The cached successor of that list moved to its head, so the new successor
  // is read from the link array here, one read per cycle at a registered address.
  // A front link written last cycle is still in its write register, so its
  // slot is read from there.
  reg                front_write_reg;
  reg  [ SLOT_W-1:0] front_write_slot_reg;
  reg  [ SLOT_W-1:0] front_write_next_reg;
  reg  [  AGE_W-1:0] front_write_stamp_reg;
  wire [ SLOT_W-1:0] refresh_head = head_reg[last_ctx_reg];
  wire               refresh_bypass = front_write_reg & (front_write_slot_reg == refresh_head);
  wire [ SLOT_W-1:0] refresh_slot = refresh_bypass ? front_write_next_reg : link_slot_reg[refresh_head];
  wire [  AGE_W-1:0] refresh_stamp = refresh_bypass ? front_write_stamp_reg :
      link_stamp_reg[refresh_head];

  // Per-list update
  reg                prio_hit;
  reg                arb_hit;
  reg  [        1:0] enq_count;
  reg  [ SLOT_W-1:0] first_slot;
  reg  [  AGE_W-1:0] first_stamp;
  reg                dequeue;
  reg                refreshing;
  reg                empty;
  reg                single;
  reg  [ SLOT_W-1:0] successor;
  reg  [  AGE_W-1:0] successor_stamp;
  reg                front_hit;
  reg  [NUM_CTX-1:0] front_behind;
  reg  [ SLOT_W-1:0] front_next_slot;
  reg  [  AGE_W-1:0] front_next_stamp;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      prio_hit = s_prio_valid & (s_prio_ctx == i[CTX_W-1:0]);
      arb_hit = arb_valid & (arb_ctx == i[CTX_W-1:0]);
      enq_count = {1'b0, prio_hit} + {1'b0, arb_hit};
      first_slot = prio_hit ? s_prio_slot : arb_slot;
      first_stamp = prio_hit ? prio_stamp : arb_stamp;
      dequeue = s_deq_valid & (s_deq_ctx == i[CTX_W-1:0]);
      refreshing = last_valid_reg & (last_ctx_reg == i[CTX_W-1:0]);
      empty = (count_reg[i] == {COUNT_W{1'b0}});
      single = (count_reg[i] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      successor = refreshing ? refresh_slot : next_reg[i];
      successor_stamp = refreshing ? refresh_stamp : next_stamp_reg[i];

      head_next[i] = head_reg[i];
      tail_next[i] = tail_reg[i];
      next_next[i] = next_reg[i];
      next_stamp_next[i] = next_stamp_reg[i];
      age_next[i] = (age_reg[i] == AGE_MAX) ? AGE_MAX : age_reg[i] + 1'b1;
      count_next[i] = count_reg[i] + {{(COUNT_W - 2) {1'b0}}, enq_count} -
          {{(COUNT_W - 1) {1'b0}}, dequeue};

      // Head and its age
      if (dequeue && !empty && !single) begin
        head_next[i] = successor;
        age_next[i]  = now_reg - successor_stamp;
      end else if ((empty || (dequeue && single)) && enq_count != 2'd0) begin
        head_next[i] = first_slot;
        age_next[i]  = now_reg - first_stamp;
      end else if (empty || dequeue) begin
        age_next[i] = {AGE_W{1'b0}};
      end

      // Cached successor of the head, refreshed next cycle after a dequeue
      if (!dequeue) begin
        if (empty && enq_count == 2'd2) begin
          next_next[i] = arb_slot;
          next_stamp_next[i] = arb_stamp;
        end else if (single && enq_count != 2'd0) begin
          next_next[i] = first_slot;
          next_stamp_next[i] = first_stamp;
        end else if (refreshing && !empty && !single) begin
          next_next[i] = refresh_slot;
          next_stamp_next[i] = refresh_stamp;
        end
      end

      // Tail
      if (enq_count == 2'd2) begin
        tail_next[i] = arb_slot;
      end else if (enq_count == 2'd1) begin
        tail_next[i] = first_slot;
      end

      // Return to the front, ahead of the list as it stands after this cycle
      front_hit = s_front_valid & (s_front_ctx == i[CTX_W-1:0]);
      front_behind[i] = front_hit && count_next[i] != {COUNT_W{1'b0}};
      if (front_hit) begin
        if (count_next[i] == {COUNT_W{1'b0}}) begin
          tail_next[i] = s_front_slot;
        end
        next_next[i] = head_next[i];
        next_stamp_next[i] = now_reg - age_next[i];
        head_next[i] = s_front_slot;
        age_next[i] = now_reg - front_stamp;
        count_next[i] = count_next[i] + 1'b1;
      end
    end
  end

  always @(*) begin
    front_next_slot  = next_next[s_front_ctx];
    front_next_stamp = next_stamp_next[s_front_ctx];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        head_reg[i]       <= {SLOT_W{1'b0}};
        tail_reg[i]       <= {SLOT_W{1'b0}};
        next_reg[i]       <= {SLOT_W{1'b0}};
        next_stamp_reg[i] <= {AGE_W{1'b0}};
        age_reg[i]        <= {AGE_W{1'b0}};
        count_reg[i]      <= {COUNT_W{1'b0}};
      end
      last_valid_reg <= 1'b0;
      last_ctx_reg   <= {CTX_W{1'b0}};
      now_reg        <= {AGE_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        head_reg[i]       <= head_next[i];
        tail_reg[i]       <= tail_next[i];
        next_reg[i]       <= next_next[i];
        next_stamp_reg[i] <= next_stamp_next[i];
        age_reg[i]        <= age_next[i];
        count_reg[i]      <= count_next[i];
      end
      last_valid_reg <= s_deq_valid;
      last_ctx_reg   <= s_deq_ctx;
      now_reg        <= now_reg + 1'b1;
    end
  end

  // Link writes
  // A second ray for the same list in one cycle links behind the first.
  wire prio_linked = s_prio_valid & (count_reg[s_prio_ctx] != {COUNT_W{1'b0}});
  wire same_list = s_prio_valid & (s_prio_ctx == arb_ctx);
  wire arb_linked = arb_valid & (same_list | (count_reg[arb_ctx] != {COUNT_W{1'b0}}));
  wire [SLOT_W-1:0] arb_link_addr = same_list ? s_prio_slot : tail_reg[arb_ctx];

  // Front link register
  // The link of a ray returned to the front follows the scheduler's pick of the
  // same cycle, which leaves no time to decode its slot across the link array.
  // It is written a cycle later, ahead of the other writes of that cycle, so a
  // newer link to the same entry still wins.
  always @(posedge clk) begin
    if (!rst_n) begin
      front_write_reg <= 1'b0;
    end else begin
      front_write_reg <= front_behind[s_front_ctx];
    end
  end

  always @(posedge clk) begin
    front_write_slot_reg  <= s_front_slot;
    front_write_next_reg  <= front_next_slot;
    front_write_stamp_reg <= front_next_stamp;
  end

  // The link array holds data only, read where a list says it is valid
  always @(posedge clk) begin
    if (front_write_reg) begin
      link_slot_reg[front_write_slot_reg]  <= front_write_next_reg;
      link_stamp_reg[front_write_slot_reg] <= front_write_stamp_reg;
    end
    if (prio_linked) begin
      link_slot_reg[tail_reg[s_prio_ctx]]  <= s_prio_slot;
      link_stamp_reg[tail_reg[s_prio_ctx]] <= prio_stamp;
    end
    if (arb_linked) begin
      link_slot_reg[arb_link_addr]  <= arb_slot;
      link_stamp_reg[arb_link_addr] <= arb_stamp;
    end
  end

  // Outputs
  assign m_deq_slot = head_reg[s_deq_ctx];

  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_out
      assign m_ready[g] = (count_reg[g] != {COUNT_W{1'b0}});
      assign m_head_age[g*AGE_W+:AGE_W] = age_reg[g];
    end
  endgenerate

endmodule
