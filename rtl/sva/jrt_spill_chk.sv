// Staging, count, ordering and tracker rules of jrt_spill
`include "jrt_defs.vh"

module jrt_spill_chk (
    input                    clk,
    input                    rst_n,
    input                    s_spill_valid,
    input [  `JRT_CTX_W-1:0] spill_ctx,
    input [`JRT_NUM_CTX-1:0] stage_full_reg,
    input [`JRT_NUM_CTX-1:0] reserved_reg,
    input [`JRT_NUM_CTX-1:0] m_deep_ok,
    input                    s_reserve_valid,
    input [  `JRT_CTX_W-1:0] reserve_ctx,
    input                    s_wresp_valid,
    input                    wresp_zero,
    input                    spill_full,
    input                    p1_alloc,
    input                    p1_busy,
    input                    s_sfill_valid,
    input [             1:0] ret_state,
    input                    m_frd_valid,
    input                    m_frd_ready,
    input [             1:0] offer_state,
    input                    m_wr_valid,
    input                    m_wr_ready,
    input                    offer_full,
    input                    offer_room,
    input [  `JRT_CTX_W-1:0] offer_ctx,
    input                    m_end_valid,
    input                    m_land_valid,
    input                    s_land_done,
    input                    s_fill_valid,
    input                    fill_waiting
);

  // The staging reservation leaves every spill an empty staging block
  spill_into_empty_staging :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_spill_valid |-> !stage_full_reg[spill_ctx]);

  reserve_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve_valid |-> m_deep_ok[reserve_ctx]);

  // Every response belongs to a write counted at staging
  no_response_without_spill :
  assert property (@(posedge clk) disable iff (!rst_n) s_wresp_valid |-> !wresp_zero);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_spill_valid |-> !spill_full);

  // A fill never overtakes a spill write of its slot
  fill_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) p1_alloc |-> !p1_busy);

  // Fill responses come only for reading trackers, requests only from issuing ones
  fill_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) s_sfill_valid |-> ret_state == 2'd2);

  fill_request_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_frd_valid && m_frd_ready |-> offer_state == 2'd1);

  // The offered write is a staged block
  write_offer_staged :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> offer_full);

  // An offered write stays until taken, or until its context loses its room
  write_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_wr_valid && !m_wr_ready && offer_room |=> m_wr_valid && $stable(
      offer_ctx
  ));

  landing_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_land_valid && !s_land_done |=> m_land_valid);

  // A ray asks for one fill at a time
  one_fill_per_ray :
  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid |-> !fill_waiting);

endmodule

bind jrt_spill jrt_spill_chk u_spill_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_spill_valid  (s_spill_valid),
    .spill_ctx      (spill_ctx),
    .stage_full_reg (stage_full_reg),
    .reserved_reg   (reserved_reg),
    .m_deep_ok      (m_deep_ok),
    .s_reserve_valid(s_reserve_valid),
    .reserve_ctx    (reserve_ctx),
    .s_wresp_valid  (s_wresp_valid),
    .wresp_zero     (count_reg[s_wresp_slot] == 6'd0),
    .spill_full     (count_reg[s_spill_slot] >= 6'd32),
    .p1_alloc       (p1_alloc),
    .p1_busy        (busy[p1_slot_reg]),
    .s_sfill_valid  (s_sfill_valid),
    .ret_state      (trk_state_reg[ret_trk]),
    .m_frd_valid    (m_frd_valid),
    .m_frd_ready    (m_frd_ready),
    .offer_state    (trk_state_reg[offer_trk]),
    .m_wr_valid     (m_wr_valid),
    .m_wr_ready     (m_wr_ready),
    .offer_full     (stage_full_reg[offer_ctx_reg]),
    .offer_room     (s_ctx_room[offer_ctx_reg]),
    .offer_ctx      (offer_ctx_reg),
    .m_end_valid    (m_end_valid),
    .m_land_valid   (m_land_valid),
    .s_land_done    (s_land_done),
    .s_fill_valid   (s_fill_valid),
    .fill_waiting   (wait_reg[s_fill_slot])
);
