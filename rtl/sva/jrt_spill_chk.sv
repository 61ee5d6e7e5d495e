// Staging, count, ordering and tracker rules of jrt_spill
`include "jrt_defs.vh"

module jrt_spill_chk (
    input                    clk,
    input                    rst_n,
    input                    s_spill_valid,
    input                    spill_reserved,
    input                    spill_block_full,
    input                    s_reserve_valid,
    input [  `JRT_CTX_W-1:0] reserve_ctx,
    input [`JRT_NUM_CTX-1:0] m_deep_ok,
    input                    s_wresp_valid,
    input                    wresp_zero,
    input                    spill_full,
    input                    p1_load,
    input                    p1_busy,
    input                    frd_take,
    input                    fetch_busy,
    input                    fetch_room,
    input                    s_sfill_valid,
    input [             1:0] ret_state,
    input                    m_frd_valid,
    input [             1:0] free_state,
    input                    m_wr_valid,
    input                    m_wr_ready,
    input                    offer_full,
    input                    offer_go,
    input [`JRT_STAGE_W-1:0] offer_blk,
    input                    drop_any,
    input                    drop_running,
    input                    s_land_done,
    input [             1:0] land_done_state,
    input                    s_fill_valid,
    input                    fill_waiting,

    // Staged-write waits per context
    input                                 stage_valid,
    input [             `JRT_STAGE_W-1:0] stage_blk,
    input [               `JRT_CTX_W-1:0] stage_ctx,
    input                                 take_valid,
    input [               `JRT_CTX_W-1:0] take_ctx,
    input                                 drop_valid,
    input [             `JRT_STAGE_W-1:0] drop_blk,
    input [             `JRT_NUM_CTX-1:0] ctx_free,
    input [               `JRT_CTX_W-1:0] blk_ctx    [0:`JRT_STAGE_BLOCKS-1],
    input [        `JRT_STAGE_BLOCKS-1:0] blk_full,
    // Pool occupancy and the published parts
    input [             `JRT_STAGE_W-1:0] total,
    input [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] part,
    input [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] limit
);

  // A spill comes only from a ray holding a reservation, so a block is free
  spill_reserved_ray :
  assert property (@(posedge clk) disable iff (!rst_n) s_spill_valid |-> spill_reserved);

  spill_into_free_block :
  assert property (@(posedge clk) disable iff (!rst_n) s_spill_valid |-> !spill_block_full);

  reserve_only_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve_valid |-> m_deep_ok[reserve_ctx]);

  // The pool is never overcommitted, the parts never promise more than the
  // pool, and no context's own limit passes its part
  reg [`JRT_STAGE_W+3:0] part_sum;
  reg limit_over;
  integer p;
  always @(*) begin
    part_sum   = {(`JRT_STAGE_W + 4) {1'b0}};
    limit_over = 1'b0;
    for (p = 0; p < `JRT_NUM_CTX; p = p + 1) begin
      part_sum = part_sum + {4'd0, part[p*`JRT_STAGE_W+:`JRT_STAGE_W]};
      limit_over = limit_over ||
          limit[p*`JRT_STAGE_W+:`JRT_STAGE_W] > part[p*`JRT_STAGE_W+:`JRT_STAGE_W];
    end
  end
  pool_not_overcommitted :
  assert property (@(posedge clk) disable iff (!rst_n) total <= `JRT_STAGE_BLOCKS);
  parts_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n) part_sum <= `JRT_STAGE_BLOCKS);
  limit_within_part :
  assert property (@(posedge clk) disable iff (!rst_n) !limit_over);
  // Every response belongs to a write counted at staging
  no_response_without_spill :
  assert property (@(posedge clk) disable iff (!rst_n) s_wresp_valid |-> !wresp_zero);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_spill_valid |-> !spill_full);

  // A fill never overtakes a spill write of its slot
  fill_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) p1_load |-> !p1_busy);

  fill_issue_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) frd_take |-> !fetch_busy);

  // A tracker is taken only when the master accepts the read, and only for a
  // context with room
  fill_request_free_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) m_frd_valid |-> free_state == 2'd0);

  fill_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_frd_valid |-> fetch_room);

  fill_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) s_sfill_valid |-> ret_state == 2'd2);

  // The offered write is a staged block
  write_offer_staged :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> offer_full);

  // An offered write stays until taken, or until its context loses its room or stops
  write_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_wr_valid && !m_wr_ready && offer_go |=> m_wr_valid && $stable(
      offer_blk
  ));

  // Only a stopped context loses its staged blocks
  drop_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) drop_any |-> !drop_running);

  // A tracker is freed by its landing only while it holds a returned block
  landing_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_land_done |-> land_done_state == 2'd3);

  // A ray asks for one fill at a time
  one_fill_per_ray :
  assert property (@(posedge clk) disable iff (!rst_n) s_fill_valid |-> !fill_waiting);

  // Staged-write waits, from staging to the write's acceptance. The turn
  // wait leaves out the cycles in which the context had no write room.
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam NUM_BLK = `JRT_STAGE_BLOCKS;

  reg [31:0] blk_wait_reg[0:NUM_BLK-1];
  reg [31:0] blk_turn_reg[0:NUM_BLK-1];
  reg [63:0] writes_reg[0:NUM_CTX-1];
  reg [63:0] wait_sum_reg[0:NUM_CTX-1];
  reg [31:0] wait_max_reg[0:NUM_CTX-1];
  reg [31:0] turn_max_reg[0:NUM_CTX-1];
  integer c;
  integer b;

  initial begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      writes_reg[c]   = 64'd0;
      wait_sum_reg[c] = 64'd0;
      wait_max_reg[c] = 32'd0;
      turn_max_reg[c] = 32'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (take_valid) begin
        writes_reg[take_ctx]   = writes_reg[take_ctx] + 64'd1;
        wait_sum_reg[take_ctx] = wait_sum_reg[take_ctx] + {32'd0, blk_wait_reg[offer_blk]};
        if (blk_wait_reg[offer_blk] > wait_max_reg[take_ctx]) begin
          wait_max_reg[take_ctx] = blk_wait_reg[offer_blk];
        end
        if (blk_turn_reg[offer_blk] > turn_max_reg[take_ctx]) begin
          turn_max_reg[take_ctx] = blk_turn_reg[offer_blk];
        end
      end
      for (b = 0; b < NUM_BLK; b = b + 1) begin
        if (blk_full[b]) begin
          blk_wait_reg[b] = blk_wait_reg[b] + 32'd1;
          if (ctx_free[blk_ctx[b]]) blk_turn_reg[b] = blk_turn_reg[b] + 32'd1;
        end
      end
      if (drop_valid) begin
        blk_wait_reg[drop_blk] = 32'd0;
        blk_turn_reg[drop_blk] = 32'd0;
      end
      if (stage_valid) begin
        blk_wait_reg[stage_blk] = 32'd0;
        blk_turn_reg[stage_blk] = 32'd0;
      end
    end
  end

  // A context's writes leave in the order it staged the blocks, whatever
  // offers were withdrawn or drops and other contexts' turns came between
  reg [63:0] stage_seq_reg;
  reg [63:0] blk_seq_reg[0:NUM_BLK-1];
  reg older_staged;
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_seq_reg <= 64'd0;
    end else if (stage_valid) begin
      blk_seq_reg[stage_blk] <= stage_seq_reg;
      stage_seq_reg <= stage_seq_reg + 64'd1;
    end
  end

  always @(*) begin
    older_staged = 1'b0;
    for (q = 0; q < NUM_BLK; q = q + 1) begin
      if (blk_full[q] && q != {26'd0, offer_blk} && blk_ctx[q] == take_ctx &&
          blk_seq_reg[q] < blk_seq_reg[offer_blk]) begin
        older_staged = 1'b1;
      end
    end
  end

  writes_in_staging_order :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !older_staged);

  final begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (writes_reg[c] != 64'd0) begin
        $display(
            "spill-check: ctx=%0d staged writes=%0d wait mean=%0.1f max=%0d, with write room max=%0d",
            c, writes_reg[c], real'(wait_sum_reg[c]) / real'(writes_reg[c]), wait_max_reg[c],
            turn_max_reg[c]);
      end
    end
  end

endmodule

bind jrt_spill jrt_spill_chk u_spill_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_spill_valid   (s_spill_valid),
    .spill_reserved  (reserved_reg[s_spill_slot]),
    .spill_block_full(blk_full_reg[spill_blk]),
    .s_reserve_valid (s_reserve_valid),
    .reserve_ctx     (reserve_ctx),
    .m_deep_ok       (m_deep_ok),
    .s_wresp_valid   (s_wresp_valid),
    .wresp_zero      (count_reg[s_wresp_slot] == 6'd0),
    .spill_full      (count_reg[s_spill_slot] >= 6'd32),
    .p1_load         (p1_load),
    .p1_busy         (busy[p1_slot_reg]),
    .frd_take        (frd_take),
    .fetch_busy      (busy[fetch_slot_reg]),
    .fetch_room      (s_ctx_room[fetch_ctx_reg] && running[fetch_ctx_reg]),
    .s_sfill_valid   (s_sfill_valid),
    .ret_state       (trk_state_reg[ret_trk]),
    .m_frd_valid     (m_frd_valid),
    .free_state      (trk_state_reg[m_frd_id]),
    .m_wr_valid      (m_wr_valid),
    .m_wr_ready      (m_wr_ready),
    .offer_full      (blk_full_reg[offer_blk_reg]),
    .offer_go        (s_ctx_wroom[offer_ctx] && running[offer_ctx]),
    .offer_blk       (offer_blk_reg),
    .drop_any        (drop_any),
    .drop_running    (running[drop_ctx]),
    .s_land_done     (s_land_done),
    .land_done_state (trk_state_reg[s_land_trk]),
    .s_fill_valid    (s_fill_valid),
    .fill_waiting    (wait_reg[s_fill_slot]),
    .stage_valid     (s_spill_valid),
    .stage_blk       (spill_blk),
    .stage_ctx       (spill_ctx),
    .take_valid      (offer_take),
    .take_ctx        (offer_ctx),
    .drop_valid      (drop_any),
    .drop_blk        (drop_blk),
    .ctx_free        (s_ctx_wroom & running),
    .blk_ctx         (blk_ctx_reg),
    .blk_full        (blk_full_reg),
    .total           (total_reg),
    .part            (part_flat),
    .limit           (limit_flat)
);
