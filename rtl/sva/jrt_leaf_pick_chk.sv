// Leaf issue order: escalation takes the oldest head, turns are short
`include "jrt_defs.vh"

module jrt_leaf_pick_chk #(
    parameter AGE_W = 11
) (
    input             clk,
    input             rst_n,
    input             s_oldest_valid,
    input [AGE_W-1:0] s_oldest_age,
    input             reissue_valid,
    input [AGE_W-1:0] reissue_age,
    input             hold_oldest_valid,
    input [AGE_W-1:0] hold_oldest_age,
    input             escalate,
    input             s_room,
    input [      2:0] offer,
    input             s_pick_ready,
    input             reissue_take,
    input             hold_take,
    input             go,
    input [      8:0] reissue_stored,
    input             reissue_read_reg,
    input             reissue_held_reg,
    input             s_reissue_valid
);

  wire [AGE_W-1:0] issue_age = s_pick_ready ? s_oldest_age : hold_take ? hold_oldest_age :
      reissue_age;

  // An escalated issue is the oldest head of every path that may issue
  escalation_takes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    escalate && go |-> (!s_oldest_valid || issue_age >= s_oldest_age) &&
      (!reissue_valid || issue_age >= reissue_age) &&
      (!hold_oldest_valid || issue_age >= hold_oldest_age));

  escalation_issues :
  assert property (@(posedge clk) disable iff (!rst_n) escalate && s_room |-> go);

  // Reissue queue: one head at a time, and never more entries than slots
  reissue_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) !(reissue_read_reg && reissue_held_reg));

  reissue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, reissue_stored} + {9'd0, reissue_read_reg || reissue_held_reg} <= 10'd256);

  reissue_never_full_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_reissue_valid |-> {1'b0, reissue_stored} + {9'd0, reissue_read_reg || reissue_held_reg} < 10'd256);

  one_path :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {s_pick_ready, reissue_take, hold_take}
  ));

  // Outside escalation a waiting path is served within two other turns
  wire [2:0] take = {hold_take, reissue_take, s_pick_ready};
  reg [1:0] skipped_reg[0:2];
  integer p;

  always @(posedge clk) begin
    for (p = 0; p < 3; p = p + 1) begin
      if (!rst_n || !offer[p] || take[p]) begin
        skipped_reg[p] <= 2'd0;
      end else if (s_room && !escalate && skipped_reg[p] != 2'd3) begin
        skipped_reg[p] <= skipped_reg[p] + 2'd1;
      end
    end
  end

  turn_within_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    skipped_reg[0] != 2'd3 && skipped_reg[1] != 2'd3 && skipped_reg[2] != 2'd3);

  cover_escalated_reissue :
  cover property (@(posedge clk) disable iff (!rst_n) escalate && reissue_take);

  cover_escalated_hold :
  cover property (@(posedge clk) disable iff (!rst_n) escalate && hold_take);

  cover_three_paths :
  cover property (@(posedge clk) disable iff (!rst_n) offer == 3'b111);

endmodule

bind jrt_leaf_pick jrt_leaf_pick_chk #(
    .AGE_W(AGE_W)
) u_leaf_pick_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_oldest_valid   (s_oldest_valid),
    .s_oldest_age     (s_oldest_age),
    .reissue_valid    (reissue_valid),
    .reissue_age      (reissue_age),
    .hold_oldest_valid(hold_oldest_valid),
    .hold_oldest_age  (hold_oldest_age),
    .escalate         (escalate),
    .s_room           (s_room),
    .offer            (offer),
    .s_pick_ready     (s_pick_ready),
    .reissue_take     (reissue_take),
    .hold_take        (hold_take),
    .go               (go),
    .reissue_stored   (reissue_stored_reg),
    .reissue_read_reg (reissue_read_reg),
    .reissue_held_reg (reissue_held_reg),
    .s_reissue_valid  (s_reissue_valid)
);
