// Request rules and depth invariants of jrt_stack
`include "jrt_defs.vh"

module jrt_stack_chk (
    input                   clk,
    input                   rst_n,
    input                   s_init_valid,
    input [`JRT_SLOT_W-1:0] s_init_slot,
    input                   s_push_valid,
    input [`JRT_SLOT_W-1:0] s_push_slot,
    input [            1:0] s_push_count,
    input                   s_mark_valid,
    input [`JRT_SLOT_W-1:0] s_mark_slot,
    input                   s_pop_valid,
    input                   s_pop_ready,
    input [`JRT_SLOT_W-1:0] s_pop_slot,
    input                   read_valid_reg,
    input [`JRT_SLOT_W-1:0] read_slot_reg,
    input [            3:0] read_depth_reg,
    input [            5:0] read_blocks_reg,
    input [            8:0] read_boundary_reg,
    input                   read_boundary_active_reg,
    input                   spill_go,
    input                   land_done,
    input [`JRT_SLOT_W-1:0] land_slot,
    input                   m_pop_valid,
    input                   m_repop_valid,
    input [`JRT_SLOT_W-1:0] m_repop_slot,
    input [`JRT_SLOT_W-1:0] m_pop_slot,
    input                   m_gap_valid,
    input                   fill_keep,
    input [            2:0] fill_tracker,
    input [            7:0] land_held,
    input [            7:0] land_written,
    input [           63:0] land_slots,
    input                   land_first,
    input [            2:0] land_first_trk,
    input [            2:0] land_trk,
    input [            7:0] push_we,
    input [            7:0] next_window
);

  push_count_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_push_valid |-> s_push_count != 2'd0);

  // One request per slot per cycle
  push_pop_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_push_valid && s_pop_valid |-> s_push_slot != s_pop_slot);

  push_mark_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_push_valid && s_mark_valid |-> s_push_slot != s_mark_slot);

  pop_mark_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pop_valid && s_mark_valid |-> s_pop_slot != s_mark_slot);

  init_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_init_valid |-> !(s_push_valid && s_push_slot == s_init_slot) &&
                     !(s_pop_valid && s_pop_slot == s_init_slot) &&
                     !(s_mark_valid && s_mark_slot == s_init_slot));

  // Nothing touches a slot while its pop is being culled
  no_request_behind_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg |-> !(s_push_valid && s_push_slot == read_slot_reg) &&
                       !(s_pop_valid && s_pop_slot == read_slot_reg) &&
                       !(s_mark_valid && s_mark_slot == read_slot_reg) &&
                       !(s_init_valid && s_init_slot == read_slot_reg));

  // A ray whose block is landing or written belongs to the stack until its repop
  reg request_on_landing;
  integer h;

  always @(*) begin
    request_on_landing = 1'b0;
    for (h = 0; h < 8; h = h + 1) begin
      if (land_held[h] && ((s_push_valid && s_push_slot == land_slots[h*8+:8]) ||
                           (s_pop_valid && s_pop_slot == land_slots[h*8+:8]) ||
                           (s_mark_valid && s_mark_slot == land_slots[h*8+:8]) ||
                           (s_init_valid && s_init_slot == land_slots[h*8+:8]) ||
                           (read_valid_reg && read_slot_reg == land_slots[h*8+:8]))) begin
        request_on_landing = 1'b1;
      end
    end
  end

  no_request_while_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !request_on_landing);

  // A pop waits only in the cycle of a spilling push
  pop_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !s_pop_ready |-> spill_go);

  // A pop request is held until taken
  pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pop_valid && !s_pop_ready |=> s_pop_valid && $stable(
      s_pop_slot
  ));

  depth_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg |-> read_depth_reg <= `JRT_STACK_RING);

  blocks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg |-> read_blocks_reg <= `JRT_STACK_MAX_BLOCKS);

  // A pop that culls past the boundary into fills reports the crossing with
  // its final result, so only the range of the boundary is fixed
  boundary_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg && read_boundary_active_reg |-> read_boundary_reg <= 9'd264);

  // A ray leaves the stack by one way in a cycle
  one_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pop_valid && m_repop_valid |-> m_pop_slot != m_repop_slot);

  // A gap is asked for only in the first landing cycle of a returned block,
  // so at most once per stack fill
  one_gap_per_landing :
  assert property (@(posedge clk) disable iff (!rst_n) m_gap_valid |-> land_first);

  // Every push lies in the banks foreseen for its ray when it entered the box
  // pipe, which is what lets a landing skip its gap
  reg [7:0] push_window_reg;

  always @(posedge clk) begin
    push_window_reg <= next_window;
  end

  push_foreseen :
  assert property (@(posedge clk) disable iff (!rst_n) (push_we & ~push_window_reg) == 8'd0);

  // A returned block reaches the stack two cycles after its last read beat,
  // and it must be in the ring 24 cycles later, whatever returns beside it
  localparam [7:0] RETURN_TO_RING = 8'd24;

  reg [7:0] fill_open_reg;
  reg [7:0] fill_age_reg[0:7];
  reg [7:0] land_late;
  reg [7:0] land_stuck;
  reg [2:0] land_late_trk;
  reg [7:0] land_max_reg;
  reg land_long;
  integer t;

  initial land_max_reg = 8'd0;

  always @(*) begin
    land_late     = 8'd0;
    land_stuck    = 8'd0;
    land_late_trk = 3'd0;
    land_long     = 1'b0;
    for (t = 7; t >= 0; t = t - 1) begin
      land_late[t]  = land_written[t] && fill_open_reg[t] && fill_age_reg[t] > RETURN_TO_RING;
      land_stuck[t] = fill_open_reg[t] && fill_age_reg[t] >= `JRT_LAND_BOUND;
      if (land_late[t]) land_late_trk = t[2:0];
      if (land_written[t] && fill_open_reg[t] && fill_age_reg[t] >= 8'd19) land_long = 1'b1;
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < 8; t = t + 1) begin
      if (fill_age_reg[t] != 8'hff) fill_age_reg[t] <= fill_age_reg[t] + 8'd1;
      if (rst_n && land_written[t] && fill_open_reg[t] && fill_age_reg[t] > land_max_reg) begin
        land_max_reg <= fill_age_reg[t];
      end
    end
    if (!rst_n) begin
      fill_open_reg <= 8'd0;
    end else begin
      fill_open_reg <= fill_open_reg & ~land_written;
      if (fill_keep) begin
        fill_open_reg[fill_tracker] <= 1'b1;
        fill_age_reg[fill_tracker]  <= 8'd1;
      end
    end
  end

  // Only a returned block is written, and its ray leaves only after that
  landing_returned :
  assert property (@(posedge clk) disable iff (!rst_n) (land_written & ~fill_open_reg) == 8'd0);

  landing_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) land_stuck == 8'd0);

  landing_from_return_24 :
  assert property (@(posedge clk) disable iff (!rst_n) land_late == 8'd0)
  else
    $error(
        "stack-bound: block of slot %0d in the ring %0d cycles after it returned",
        land_slots[land_late_trk*8+:8],
        fill_age_reg[land_late_trk]
    );

  repop_after_written :
  assert property (@(posedge clk) disable iff (!rst_n) land_done |-> !fill_open_reg[land_trk]);

  cover_landing_20_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) land_long);

  final begin
    if (land_max_reg != 8'd0) begin
      $display("stack-bound: longest landing %0d cycles after return (stated 24)", land_max_reg);
    end
  end

endmodule

bind jrt_stack jrt_stack_chk u_stack_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_init_valid            (s_init_valid),
    .s_init_slot             (s_init_slot),
    .s_push_valid            (s_push_valid),
    .s_push_slot             (s_push_slot),
    .s_push_count            (s_push_count),
    .s_mark_valid            (s_mark_valid),
    .s_mark_slot             (s_mark_slot),
    .s_pop_valid             (s_pop_valid),
    .s_pop_ready             (s_pop_ready),
    .s_pop_slot              (s_pop_slot),
    .read_valid_reg          (read_valid_reg),
    .read_slot_reg           (read_slot_reg),
    .read_depth_reg          (read_depth_reg),
    .read_blocks_reg         (read_blocks_reg),
    .read_boundary_reg       (read_boundary_reg),
    .read_boundary_active_reg(read_boundary_active_reg),
    .spill_go                (spill_go),
    .land_done               (land_done),
    .land_slot               (land_slot),
    .m_pop_valid             (m_pop_valid),
    .m_repop_valid           (m_repop_valid),
    .m_repop_slot            (m_repop_slot),
    .m_pop_slot              (m_pop_slot),
    .m_gap_valid             (m_gap_valid),
    .fill_keep               (land_new),
    .fill_tracker            (land_new_trk),
    .land_held               (land_pend_reg | land_wrote_reg),
    .land_written            (land_written),
    .land_slots              (land_slots),
    .land_first              (land_first_reg),
    .land_first_trk          (land_first_trk_reg),
    .land_trk                (land_trk),
    .push_we                 (push_we),
    .next_window             (pipe_window_reg[(LOOK-1)*RING+:RING])
);
