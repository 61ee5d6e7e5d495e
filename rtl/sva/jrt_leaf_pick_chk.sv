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
    input             s_reissue_valid,
    input             s_inst_room,
    input [`JRT_ESC_AGE_W-1:0] s_esc_age,
    input [`JRT_NUM_CTX-1:0] hold_ready,
    input [`JRT_NUM_CTX*AGE_W-1:0] hold_head_age,
    input [`JRT_CTX_W-1:0] hold_pick_ctx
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

  // Wait bound of the leaf order proof, per path head. A head counts the
  // cycles in which the line queue has room, and a held record only while the
  // instance queue has had room for two cycles, from the cycle it became the
  // head. Every ray older than it goes first once it has waited the
  // escalation age, and there are fewer of those than slots.
  localparam NUM_CTX_WAIT = `JRT_NUM_CTX;
  localparam HEAD_WAIT_W = 12;
  localparam [AGE_W-1:0] HEAD_AGE_MAX = {AGE_W{1'b1}};

  wire [HEAD_WAIT_W-1:0] head_bound = {{(HEAD_WAIT_W - `JRT_ESC_AGE_W) {1'b0}}, s_esc_age} +
      `JRT_NUM_SLOTS + 4;

  reg inst_room_reg;
  reg reissue_seen_reg;
  reg reissue_taken_reg;
  reg [AGE_W-1:0] reissue_seen_age_reg;
  reg [HEAD_WAIT_W-1:0] reissue_wait_reg;
  reg [NUM_CTX_WAIT-1:0] hold_seen_reg;
  reg [NUM_CTX_WAIT-1:0] hold_taken_reg;
  reg [AGE_W-1:0] hold_seen_age_reg[0:NUM_CTX_WAIT-1];
  reg [HEAD_WAIT_W-1:0] hold_wait_reg[0:NUM_CTX_WAIT-1];
  reg [NUM_CTX_WAIT-1:0] hold_new;
  reg [NUM_CTX_WAIT-1:0] hold_taken;
  reg [NUM_CTX_WAIT-1:0] hold_over;
  integer c;

  wire hold_counted = s_room && s_inst_room && inst_room_reg;
  wire reissue_new = reissue_valid && (!reissue_seen_reg || reissue_taken_reg ||
      reissue_age != ((reissue_seen_age_reg == HEAD_AGE_MAX) ? HEAD_AGE_MAX :
                                                                 reissue_seen_age_reg + 1'b1));

  always @(*) begin
    for (c = 0; c < NUM_CTX_WAIT; c = c + 1) begin
      hold_taken[c] = hold_take && hold_pick_ctx == c[`JRT_CTX_W-1:0];
      hold_new[c] = hold_ready[c] && (!hold_seen_reg[c] || hold_taken_reg[c] ||
          hold_head_age[c*AGE_W+:AGE_W] != ((hold_seen_age_reg[c] == HEAD_AGE_MAX) ? HEAD_AGE_MAX :
                                                                     hold_seen_age_reg[c] + 1'b1));
      hold_over[c] = hold_wait_reg[c] >= head_bound;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_room_reg     <= 1'b0;
      reissue_seen_reg  <= 1'b0;
      reissue_taken_reg <= 1'b0;
      hold_seen_reg     <= {NUM_CTX_WAIT{1'b0}};
      hold_taken_reg    <= {NUM_CTX_WAIT{1'b0}};
    end else begin
      inst_room_reg     <= s_inst_room;
      reissue_seen_reg  <= reissue_valid;
      reissue_taken_reg <= reissue_take;
      hold_seen_reg     <= hold_ready;
      hold_taken_reg    <= hold_taken;
    end
    reissue_seen_age_reg <= reissue_age;
    if (!rst_n || !reissue_valid || reissue_take || reissue_new) begin
      reissue_wait_reg <= {HEAD_WAIT_W{1'b0}};
    end else if (s_room && reissue_wait_reg < head_bound) begin
      reissue_wait_reg <= reissue_wait_reg + 1'b1;
    end
    for (c = 0; c < NUM_CTX_WAIT; c = c + 1) begin
      hold_seen_age_reg[c] <= hold_head_age[c*AGE_W+:AGE_W];
      if (!rst_n || !hold_ready[c] || hold_taken[c] || hold_new[c]) begin
        hold_wait_reg[c] <= {HEAD_WAIT_W{1'b0}};
      end else if (hold_counted && !hold_over[c]) begin
        hold_wait_reg[c] <= hold_wait_reg[c] + 1'b1;
      end
    end
  end

  reissue_head_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reissue_wait_reg < head_bound);

  hold_head_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hold_over == {NUM_CTX_WAIT{1'b0}});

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
    .s_reissue_valid  (s_reissue_valid),
    .s_inst_room      (s_inst_room),
    .s_esc_age        (s_esc_age),
    .hold_ready       (hold_ready),
    .hold_head_age    (hold_head_age),
    .hold_pick_ctx    (hold_pick_ctx)
);
