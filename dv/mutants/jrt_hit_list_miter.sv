// Two copies of jrt_hit_list, the design's (gold) and the mutant's (gate), on
// the same joins from a reset onwards, for the proof of mutant M69
`include "jrt_defs.vh"

module jrt_hit_list_miter (
    input                      clk,
    input                      rst_n,
    input  [              1:0] s_join_valid,
    input  [2*`JRT_SLOT_W-1:0] s_join_slot,
    input  [              1:0] s_join_kind,
    input                      m_ready
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam POS_W = SLOT_W + 1;

  wire                gold_valid, gate_valid;
  wire [  SLOT_W-1:0] gold_slot, gate_slot;
  wire                gold_kind, gate_kind;

  jrt_hit_list u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid(s_join_valid),
      .s_join_slot (s_join_slot),
      .s_join_kind (s_join_kind),
      .m_valid     (gold_valid),
      .m_ready     (m_ready),
      .m_slot      (gold_slot),
      .m_kind      (gold_kind)
  );

  jrt_hit_list_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid(s_join_valid),
      .s_join_slot (s_join_slot),
      .s_join_kind (s_join_kind),
      .m_valid     (gate_valid),
      .m_ready     (m_ready),
      .m_slot      (gate_slot),
      .m_kind      (gate_kind)
  );

  wire [SLOT_W-1:0] slot0 = s_join_slot[SLOT_W-1:0];
  wire [SLOT_W-1:0] slot1 = s_join_slot[2*SLOT_W-1:SLOT_W];
  wire pop = gold_valid && m_ready;

  // Shadow of the list: which slots are in it, and the place each took in the
  // order of joins. The places only need to be told apart within one list, so
  // they count modulo 512.
  reg [NUM_SLOTS-1:0] member_reg;
  reg [POS_W-1:0] place_reg[0:NUM_SLOTS-1];
  reg [SLOT_W-1:0] slot_at_reg[0:2*NUM_SLOTS-1];
  reg [POS_W-1:0] joined_reg;
  reg [POS_W-1:0] left_reg;
  wire [POS_W-1:0] second_place = joined_reg + {{(POS_W - 1) {1'b0}}, s_join_valid[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg     <= {NUM_SLOTS{1'b0}};
      joined_reg <= {POS_W{1'b0}};
      left_reg   <= {POS_W{1'b0}};
    end else begin
      if (pop) begin
        member_reg[gold_slot] <= 1'b0;
        left_reg <= left_reg + 1'b1;
      end
      if (s_join_valid[0]) begin
        member_reg[slot0] <= 1'b1;
        place_reg[slot0] <= joined_reg;
        slot_at_reg[joined_reg] <= slot0;
      end
      if (s_join_valid[1]) begin
        member_reg[slot1] <= 1'b1;
        place_reg[slot1] <= second_place;
        slot_at_reg[second_place] <= slot1;
      end
      joined_reg <= joined_reg + {{(POS_W - 1) {1'b0}}, s_join_valid[0]} +
          {{(POS_W - 1) {1'b0}}, s_join_valid[1]};
    end
  end

  // A slot has at most one divide job, so a joining slot is not in the list,
  // the head leaving in the same cycle included, two joining slots differ,
  // and the list never holds more jobs than there are slots
  wire [SLOT_W:0] joins = {{SLOT_W{1'b0}}, s_join_valid[0]} + {{SLOT_W{1'b0}}, s_join_valid[1]};

  always @(*) begin
    if (rst_n) begin
      if (s_join_valid[0]) assume (!member_reg[slot0]);
      if (s_join_valid[1]) assume (!member_reg[slot1]);
      if (&s_join_valid) assume (slot0 != slot1);
      assume (u_gold.count_reg + joins <= NUM_SLOTS);
    end
  end

  // Reset in the first cycle. The kinds have no reset and start the same in
  // both copies, as the fault is all that tells them apart.
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
      assume (u_gold.kind_reg == u_gate.kind_reg);
    end
  end

  // Every output the same
  always @(*) begin
    if (!first_cycle) begin
      assert (gold_valid == gate_valid);
      assert (gold_slot == gate_slot);
      assert (gold_kind == gate_kind);
    end
  end

  // Invariants for the induction. The two copies share the head, tail, count
  // and kinds, the head has the oldest place and the tail the newest.
  wire [SLOT_W:0] count = u_gold.count_reg;
  wire [SLOT_W-1:0] head = u_gold.head_reg;
  wire [SLOT_W-1:0] tail = u_gold.tail_reg;

  always @(*) begin
    if (!first_cycle) begin
      assert (u_gate.count_reg == count);
      assert (u_gate.head_reg == head);
      assert (u_gate.tail_reg == tail);
      assert (u_gate.kind_reg == u_gold.kind_reg);
      assert (count <= NUM_SLOTS);
      assert (joined_reg - left_reg == count);
      if (count != 0) begin
        assert (member_reg[head] && place_reg[head] == left_reg);
        assert (member_reg[tail] && place_reg[tail] == joined_reg - 1'b1);
      end
    end
  end

  // Every slot in the list lies between the head and the tail, owns its place,
  // and links to the slot that joined next, unless it is the tail. Only the
  // tail's link may differ between the copies. This is checked for one slot,
  // any one, which keeps its start value, so it holds for every slot. The
  // induction also needs it for the head of the cycle before, which is
  // assumed. That is sound because the assumption only looks one cycle back:
  // in the first cycle in which some slot broke the property, the assumption
  // would still hold and the check on that slot would fail.
  reg [SLOT_W-1:0] watched_reg;

  always @(posedge clk) begin
    watched_reg <= watched_reg;
  end

  wire [SLOT_W-1:0] checked[0:1];
  wire              holds[0:1];

  assign checked[0] = watched_reg;
  assign checked[1] = head;

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_check
      wire [SLOT_W-1:0] slot = checked[gc];
      wire [POS_W-1:0] place = place_reg[slot];
      wire [SLOT_W-1:0] next_slot = u_gold.link_reg[slot];

      assign holds[gc] = !member_reg[slot] ||
          (place - left_reg < count && slot_at_reg[place] == slot &&
           (slot == tail ||
            (member_reg[next_slot] && place_reg[next_slot] == place + 1'b1 &&
             u_gate.link_reg[slot] == next_slot)));
    end
  endgenerate

  reg head_held_reg;

  always @(posedge clk) begin
    head_held_reg <= first_cycle || holds[1];
  end

  always @(*) begin
    if (!first_cycle) begin
      assume (head_held_reg);
      assert (holds[0]);
    end
  end

endmodule
