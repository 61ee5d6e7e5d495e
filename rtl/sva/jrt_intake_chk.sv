// Slot ownership, count and handshake checks for jrt_intake
module jrt_intake_chk (
    input         clk,
    input         rst_n,
    input         port_hold,
    input         alive_reg,
    input [  3:0] s_ray_ready,
    input         slot_any,
    input [255:0] used_reg,
    input         free_take,
    input [  7:0] s_free_slot,
    input         admit,
    input         m_adm_valid,
    input         m_adm_ready,
    input [  7:0] m_adm_slot,
    input         adm_push_ready,
    input [  8:0] free_reg,
    input [143:0] held_count,
    input         m_setup_valid,
    input         m_setup_ready,
    input [ 11:0] setup_data,
    input [  3:0] refuse,
    input [  1:0] s2_port_reg,
    input         issue_take,
    input [  8:0] issue_count,
    input         path_exit,
    input [  8:0] path_exit_count,
    input         list_take,
    input [  8:0] list_take_count,
    input [ 63:0] weight_now,
    input [ 63:0] weight_effective,
    input [ 15:0] counted,
    input [ 63:0] limit_weight,
    input [  7:0] limit_weight_sum,
    input [  7:0] limit_share_slots,
    input [143:0] limit
);

  // Cycles for every weighted limit to follow a new weight sum
  localparam LIMIT_LAG = 130;

  integer c;
  reg [12:0] held_total;
  reg [12:0] limit_total;
  reg effective_ok;

  always @(*) begin
    held_total   = 13'd0;
    limit_total  = 13'd0;
    effective_ok = 1'b1;
    for (c = 0; c < 16; c = c + 1) begin
      held_total = held_total + {4'd0, held_count[9*c+:9]};
      if (counted[c]) limit_total = limit_total + {4'd0, limit[9*c+:9]};
      if (counted[c] && weight_effective[4*c+:4] < weight_now[4*c+:4]) effective_ok = 1'b0;
    end
  end

  // Cycles since the inputs of the limits last changed
  reg  [95:0] limit_inputs_reg;
  reg  [ 7:0] limit_age_reg;
  wire [95:0] limit_inputs = {counted, limit_weight_sum, limit_share_slots, limit_weight};

  always @(posedge clk) begin
    limit_inputs_reg <= limit_inputs;
    if (!rst_n || limit_inputs != limit_inputs_reg) begin
      limit_age_reg <= 8'd0;
    end else if (limit_age_reg != 8'hff) begin
      limit_age_reg <= limit_age_reg + 8'd1;
    end
  end

  port_hold_is_reset :
  assert property (@(posedge clk) port_hold == !rst_n);

  no_ready_in_reset :
  assert property (@(posedge clk) (!rst_n || !alive_reg) |-> s_ray_ready == 4'b0);

  admit_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> slot_any);

  free_of_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n) free_take |-> used_reg[s_free_slot]);

  adm_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> adm_push_ready);

  free_count_matches_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(~used_reg) == free_reg);

  held_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) held_total + {4'd0, free_reg} == 13'd256);

  admission_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_adm_valid && !m_adm_ready |=> m_adm_valid && $stable(
      m_adm_slot
  ));

  setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_setup_valid && !m_setup_ready |=> m_setup_valid && $stable(
      setup_data
  ));

  refusal_not_on_admitted_port :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !refuse[s2_port_reg]);

  issue_from_counted_list :
  assert property (@(posedge clk) disable iff (!rst_n) issue_take |-> issue_count != 9'd0);

  instance_exit_counted :
  assert property (@(posedge clk) disable iff (!rst_n) path_exit |-> path_exit_count != 9'd0);

  list_take_counted :
  assert property (@(posedge clk) disable iff (!rst_n) list_take |-> list_take_count != 9'd0);

  // Releases only add free slots, so the decision's count still holds
  total_below_224 :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> free_reg > 9'd32);

  // No context counts in the weight sum below its programmed weight
  effective_not_below :
  assert property (@(posedge clk) disable iff (!rst_n) effective_ok);

  // Once the limits have followed the weight sum, those of the contexts in it
  // fit the 224 slots, so the total rule never refuses a context below its
  // own limit while every other context is within its limit
  limits_fit_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    limit_age_reg >= LIMIT_LAG && limit_inputs == limit_inputs_reg |-> limit_total <= 13'd224);

endmodule

bind jrt_intake jrt_intake_chk u_intake_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_hold(port_hold),
    .alive_reg(alive_reg),
    .s_ray_ready(s_ray_ready),
    .admit(admit),
    .slot_any(slot_any),
    .used_reg(used_reg),
    .free_take(free_take),
    .s_free_slot(s_free_slot),
    .m_adm_valid(m_adm_valid),
    .m_adm_ready(m_adm_ready),
    .m_adm_slot(m_adm_slot),
    .adm_push_ready(adm_push_ready),
    .free_reg(free_reg),
    .held_count(held_count),
    .m_setup_valid(m_setup_valid),
    .m_setup_ready(m_setup_ready),
    .setup_data({m_setup_ctx, m_setup_slot}),
    .refuse(refuse),
    .s2_port_reg(s2_port_reg),
    .issue_take(issue_take),
    .issue_count(setup_reg[s_issue_ctx]),
    .path_exit(exit_take || object_take),
    .path_exit_count(setup_reg[exit_take?exit_ctx : object_ctx]),
    .list_take(list_take),
    .list_take_count(listed_count_reg[take_ctx]),
    .weight_now({
      weight2_reg[15],
      weight2_reg[14],
      weight2_reg[13],
      weight2_reg[12],
      weight2_reg[11],
      weight2_reg[10],
      weight2_reg[9],
      weight2_reg[8],
      weight2_reg[7],
      weight2_reg[6],
      weight2_reg[5],
      weight2_reg[4],
      weight2_reg[3],
      weight2_reg[2],
      weight2_reg[1],
      weight2_reg[0]
    }),
    .weight_effective({
      effective_reg[15],
      effective_reg[14],
      effective_reg[13],
      effective_reg[12],
      effective_reg[11],
      effective_reg[10],
      effective_reg[9],
      effective_reg[8],
      effective_reg[7],
      effective_reg[6],
      effective_reg[5],
      effective_reg[4],
      effective_reg[3],
      effective_reg[2],
      effective_reg[1],
      effective_reg[0]
    }),
    .counted(counted1),
    .limit_weight(weight1_flat),
    .limit_weight_sum(weight_sum1),
    .limit_share_slots(share_slots1),
    .limit(limit_flat)
);
