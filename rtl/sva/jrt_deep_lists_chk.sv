// Routing and pick rules of jrt_deep_lists
`include "jrt_defs.vh"

module jrt_deep_lists_chk (
    input                               clk,
    input                               rst_n,
    input [         `JRT_NUM_SLOTS-1:0] s_deep,
    input                               m_prio_valid,
    input [            `JRT_SLOT_W-1:0] m_prio_slot,
    input [                        1:0] m_enq_valid,
    input [          2*`JRT_SLOT_W-1:0] m_enq_slot,
    input                               take,
    input                               take_deep,
    input [             `JRT_CTX_W-1:0] s_pick_ctx,
    input [           `JRT_NUM_CTX-1:0] m_ready,
    input [           `JRT_NUM_CTX-1:0] room,
    input [`JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state
);

  wire [`JRT_CST_W-1:0] pick_state = s_ctx_state[s_pick_ctx*`JRT_CST_W+:`JRT_CST_W];
  wire pick_running = pick_state == `JRT_CST_RUNNING || pick_state == `JRT_CST_DRAINING;

  // The box lists never hold a deep ray
  shallow_prio_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_prio_valid |-> !s_deep[m_prio_slot]);

  shallow_enq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_enq_valid[0] |-> !s_deep[m_enq_slot[0+:`JRT_SLOT_W]]);

  shallow_enq_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_enq_valid[1] |-> !s_deep[m_enq_slot[`JRT_SLOT_W+:`JRT_SLOT_W]]);

  // A deep head leaves only with room for its block, or to be aborted
  deep_pick_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_deep |-> room[s_pick_ctx] || !pick_running);

  pick_of_ready_context :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> m_ready[s_pick_ctx]);

  // Deep issues per context, printed at the end of the run
  reg [63:0] cycles_reg;
  reg [63:0] deep_issues_reg[0:`JRT_NUM_CTX-1];
  integer c;

  initial begin
    cycles_reg = 64'd0;
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) deep_issues_reg[c] = 64'd0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycles_reg = cycles_reg + 64'd1;
      if (take_deep) deep_issues_reg[s_pick_ctx] = deep_issues_reg[s_pick_ctx] + 64'd1;
    end
  end

  final begin
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) begin
      if (deep_issues_reg[c] != 64'd0) begin
        $display("deep-lists: ctx=%0d deep-list issues=%0d, %0.4f per cycle, one per %0.1f cycles", c,
                 deep_issues_reg[c], real'(deep_issues_reg[c]) / real'(cycles_reg),
                 real'(cycles_reg) / real'(deep_issues_reg[c]));
      end
    end
  end

endmodule

bind jrt_deep_lists jrt_deep_lists_chk u_deep_lists_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_deep      (s_deep),
    .m_prio_valid(m_prio_valid),
    .m_prio_slot (m_prio_slot),
    .m_enq_valid (m_enq_valid),
    .m_enq_slot  (m_enq_slot),
    .take        (take),
    .take_deep   (take_deep),
    .s_pick_ctx  (s_pick_ctx),
    .m_ready     (m_ready),
    .room        (room),
    .s_ctx_state (s_ctx_state)
);
