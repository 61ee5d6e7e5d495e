`include "jrt_defs.vh"

// Commit divide list. Slots wait here in arrival order, linked through a link array with one
// entry per slot, since a slot has at most one divide job. Each slot also keeps the kind of
// job it left (0 finish from HIT, 1 any-hit record from CAND). Two slots may join in one
// cycle, lane 0 ahead of lane 1, and the head leaves when m_ready is high.
module jrt_hit_list (
    input clk,
    input rst_n,

    // Joining slots
    input [              1:0] s_join_valid,
    input [2*`JRT_SLOT_W-1:0] s_join_slot,
    input [              1:0] s_join_kind,

    // Head of the list
    output                   m_valid,
    input                    m_ready,
    output [`JRT_SLOT_W-1:0] m_slot,
    output                   m_kind
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam COUNT_W = SLOT_W + 1;

  reg [SLOT_W-1:0] link_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] kind_reg;
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_slot  = head_reg;
  assign m_kind  = kind_reg[head_reg];

  // Joining order
  wire [SLOT_W-1:0] slot0 = s_join_slot[SLOT_W-1:0];
  wire [SLOT_W-1:0] slot1 = s_join_slot[2*SLOT_W-1:SLOT_W];
  wire joining = |s_join_valid;
  wire joining_both = &s_join_valid;
  wire [SLOT_W-1:0] join_first = s_join_valid[0] ? slot0 : slot1;
  wire [SLOT_W-1:0] join_last = s_join_valid[1] ? slot1 : slot0;
  wire [COUNT_W-1:0] joins = {{(COUNT_W - 1) {1'b0}}, s_join_valid[0]} +
      {{(COUNT_W - 1) {1'b0}}, s_join_valid[1]};

  // Slots that stay after the head leaves
  wire pop = m_valid & m_ready;
  wire [COUNT_W-1:0] kept = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};
  wire kept_any = kept != {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {SLOT_W{1'b0}};
      tail_reg  <= {SLOT_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= kept + joins;
      if (joining) begin
        tail_reg <= join_last;
      end
      if (!kept_any) begin
        head_reg <= join_first;
      end else if (pop) begin
        head_reg <= link_reg[head_reg];
      end
    end
  end

  // Links and kinds
  always @(posedge clk) begin
    if (joining && kept_any) begin
      link_reg[tail_reg] <= join_first;
    end
    if (joining_both) begin
      link_reg[slot0] <= slot1;
    end
    if (s_join_valid[0]) begin
      kind_reg[slot0] <= s_join_kind[0];
    end
    if (s_join_valid[1]) begin
      kind_reg[slot1] <= s_join_kind[1];
    end
  end

endmodule
