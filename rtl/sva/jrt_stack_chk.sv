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
    input                   land_valid,
    input                   land_done,
    input [`JRT_SLOT_W-1:0] land_slot,
    input                   m_pop_valid,
    input                   m_repop_valid,
    input [`JRT_SLOT_W-1:0] m_repop_slot,
    input [`JRT_SLOT_W-1:0] m_pop_slot,
    input                   m_gap_valid,
    input [            3:0] land_queue,
    input                   fill_keep,
    input [            2:0] fill_tracker,
    input [            2:0] land_tracker,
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

  // A ray whose block is landing belongs to the stack
  no_request_while_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |-> !(s_push_valid && s_push_slot == land_slot) &&
                   !(s_pop_valid && s_pop_slot == land_slot) &&
                   !(s_mark_valid && s_mark_slot == land_slot) &&
                   !(s_init_valid && s_init_slot == land_slot) &&
                   !(read_valid_reg && read_slot_reg == land_slot));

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

  // Landing wait, with box issue leaving the requested gap
  reg [7:0] land_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !land_valid || land_done) begin
      land_wait_reg <= 8'd0;
    end else if (land_wait_reg != 8'hff) begin
      land_wait_reg <= land_wait_reg + 8'd1;
    end
  end

  landing_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |-> land_wait_reg < `JRT_LAND_BOUND);

  // A ray leaves the stack by one way in a cycle
  one_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pop_valid && m_repop_valid |-> m_pop_slot != m_repop_slot);

  // Landing within 26 cycles, counting its first cycle as one. The gap is
  // asked for in the first cycle, and its empty pick reaches box writeback
  // 22 cycles later.
  localparam [7:0] LAND_STATED = 8'd26;

  landing_within_26 :
  assert property (@(posedge clk) disable iff (!rst_n) land_done |-> land_wait_reg < LAND_STATED)
  else $error("stack-bound: landing of slot %0d took %0d cycles", land_slot, land_wait_reg + 8'd1);

  // At most one empty box pick per stack fill. A gap asked in cycle t reaches
  // writeback in t + 22, so in any cycle the gaps still to come are those of
  // the last 21 cycles, and they never outnumber the blocks landing or waiting
  // to land.
  reg [20:0] gap_line_reg;
  reg [ 4:0] gap_flight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_line_reg   <= 21'd0;
      gap_flight_reg <= 5'd0;
    end else begin
      gap_line_reg   <= {gap_line_reg[19:0], m_gap_valid};
      gap_flight_reg <= gap_flight_reg + {4'd0, m_gap_valid} - {4'd0, gap_line_reg[20]};
    end
  end

  wire [4:0] land_blocks = {4'd0, land_valid && !land_done} + {1'b0, land_queue};

  one_gap_per_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_gap_valid |-> gap_flight_reg < land_blocks);

  // Every push lies in the banks foreseen for its ray when it entered the box
  // pipe, which is what lets a landing skip its gap
  reg [7:0] push_window_reg;

  always @(posedge clk) begin
    push_window_reg <= next_window;
  end

  push_foreseen :
  assert property (@(posedge clk) disable iff (!rst_n) (push_we & ~push_window_reg) == 8'd0);

  // A returned block reaches the stack two cycles after its last read beat,
  // and it must be in the ring 24 cycles later, whatever waits ahead of it
  localparam [7:0] RETURN_TO_RING = 8'd24;

  reg [7:0] fill_open_reg;
  reg [7:0] fill_age_reg[0:7];
  integer t;

  always @(posedge clk) begin
    for (t = 0; t < 8; t = t + 1) begin
      if (fill_age_reg[t] != 8'hff) fill_age_reg[t] <= fill_age_reg[t] + 8'd1;
    end
    if (!rst_n) begin
      fill_open_reg <= 8'd0;
    end else begin
      if (land_done) fill_open_reg[land_tracker] <= 1'b0;
      if (fill_keep) begin
        fill_open_reg[fill_tracker] <= 1'b1;
        fill_age_reg[fill_tracker]  <= 8'd1;
      end
    end
  end

  landing_from_return_24 :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_done && fill_open_reg[land_tracker] |-> fill_age_reg[land_tracker] <= RETURN_TO_RING)
  else
    $error(
        "stack-bound: block of slot %0d in the ring %0d cycles after it returned",
        land_slot,
        fill_age_reg[land_tracker]
    );

  // Longest landing over the run, kept through resets for the report
  reg [7:0] land_max_reg;

  initial land_max_reg = 8'd0;

  always @(posedge clk) begin
    if (rst_n && land_done && land_wait_reg + 8'd1 > land_max_reg) begin
      land_max_reg <= land_wait_reg + 8'd1;
    end
  end

  cover_landing_20_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) land_done && land_wait_reg >= 8'd19);

  final begin
    if (land_max_reg != 8'd0) begin
      $display("stack-bound: longest landing %0d cycles (stated 26)", land_max_reg);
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
    .land_valid              (land_valid),
    .land_done               (land_done),
    .land_slot               (land_slot),
    .m_pop_valid             (m_pop_valid),
    .m_repop_valid           (m_repop_valid),
    .m_repop_slot            (m_repop_slot),
    .m_pop_slot              (m_pop_slot),
    .m_gap_valid             (m_gap_valid),
    .land_queue              (land_queue),
    .fill_keep               (u_spill.ret_keep),
    .fill_tracker            (u_spill.ret_trk),
    .land_tracker            (u_spill.land_trk_reg),
    .push_we                 (push_we),
    .next_window             (pipe_window_reg[(LOOK-1)*RING+:RING])
);
