// Slot ownership and dequeue checks for jrt_ready_lists
`include "jrt_defs.vh"

module jrt_ready_lists_chk #(
    parameter NUM_SRC      = 3,
    parameter SRC_W        = 2,
    parameter ENTRY_W      = 23,
    parameter OLDEST_FIRST = 0,
    parameter AGE_W        = 11,
    parameter NUM_CTX      = `JRT_NUM_CTX,
    parameter CTX_W        = `JRT_CTX_W
) (
    input                       clk,
    input                       rst_n,
    input                       s_prio_valid,
    input [    `JRT_SLOT_W-1:0] s_prio_slot,
    input                       s_front_valid,
    input [    `JRT_SLOT_W-1:0] s_front_slot,
    input                       arb_valid,
    input [    `JRT_SLOT_W-1:0] arb_slot,
    input [          SRC_W-1:0] arb_source,
    input [        NUM_SRC-1:0] skid_valid,
    input [NUM_SRC*ENTRY_W-1:0] skid_data,
    input [          AGE_W-1:0] now_reg,
    input                       s_deq_valid,
    input [          CTX_W-1:0] s_deq_ctx,
    input [    `JRT_SLOT_W-1:0] m_deq_slot,
    input [        NUM_CTX-1:0] m_ready,
    input [  NUM_CTX*AGE_W-1:0] m_head_age
);

  // Shadow of the slots on any list of this family
  reg [`JRT_NUM_SLOTS-1:0] listed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      listed_reg <= {`JRT_NUM_SLOTS{1'b0}};
    end else begin
      if (s_deq_valid) begin
        listed_reg[m_deq_slot] <= 1'b0;
      end
      if (s_prio_valid) begin
        listed_reg[s_prio_slot] <= 1'b1;
      end
      if (arb_valid) begin
        listed_reg[arb_slot] <= 1'b1;
      end
      if (s_front_valid) begin
        listed_reg[s_front_slot] <= 1'b1;
      end
    end
  end

  // A slot is on at most one list
  prio_slot_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_prio_valid |-> !listed_reg[s_prio_slot] || (s_deq_valid && m_deq_slot == s_prio_slot));

  arb_slot_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_valid |-> !listed_reg[arb_slot] || (s_deq_valid && m_deq_slot == arb_slot));

  front_slot_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_front_valid |-> !listed_reg[s_front_slot] || (s_deq_valid && m_deq_slot == s_front_slot));

  front_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_front_valid |-> !(s_prio_valid && s_prio_slot == s_front_slot) &&
      !(arb_valid && arb_slot == s_front_slot));

  lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_prio_valid && arb_valid |-> s_prio_slot != arb_slot);

  dequeue_from_ready_list :
  assert property (@(posedge clk) disable iff (!rst_n) s_deq_valid |-> m_ready[s_deq_ctx]);

  dequeued_slot_listed :
  assert property (@(posedge clk) disable iff (!rst_n) s_deq_valid |-> listed_reg[m_deq_slot]);

  // Oldest skid head first
  wire [AGE_W-1:0] arb_age = now_reg - skid_data[arb_source*ENTRY_W+`JRT_SLOT_W+CTX_W+:AGE_W];

  genvar src;
  generate
    if (OLDEST_FIRST != 0) begin : g_oldest
      for (src = 0; src < NUM_SRC; src = src + 1) begin : g_src
        oldest_head_first :
        assert property (@(posedge clk) disable iff (!rst_n)
          skid_valid[src] |-> arb_valid &&
            arb_age >= AGE_W'(now_reg - skid_data[src*ENTRY_W+`JRT_SLOT_W+CTX_W+:AGE_W]));
      end
    end
  endgenerate

  // An empty list reports age zero
  genvar ctx;
  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_age
      empty_list_age_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        !m_ready[ctx] |-> m_head_age[ctx*AGE_W+:AGE_W] == 0);
    end
  endgenerate

endmodule

bind jrt_ready_lists jrt_ready_lists_chk #(
    .NUM_SRC     (NUM_SRC),
    .SRC_W       (SRC_W),
    .ENTRY_W     (ENTRY_W),
    .OLDEST_FIRST(OLDEST_FIRST),
    .AGE_W       (AGE_W),
    .NUM_CTX     (NUM_CTX),
    .CTX_W       (CTX_W)
) u_ready_lists_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_prio_valid (s_prio_valid),
    .s_prio_slot  (s_prio_slot),
    .s_front_valid(s_front_valid),
    .s_front_slot (s_front_slot),
    .arb_valid    (arb_valid),
    .arb_slot     (arb_slot),
    .arb_source   (arb_source),
    .skid_valid   (skid_valid),
    .skid_data    (skid_data),
    .now_reg      (now_reg),
    .s_deq_valid  (s_deq_valid),
    .s_deq_ctx    (s_deq_ctx),
    .m_deq_slot   (m_deq_slot),
    .m_ready      (m_ready),
    .m_head_age   (m_head_age)
);
