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
    input [`JRT_SLOT_W-1:0] s_pop_slot,
    input                   read_valid_reg,
    input [`JRT_SLOT_W-1:0] read_slot_reg,
    input [            3:0] read_depth_reg,
    input [            3:0] read_boundary_reg,
    input                   read_boundary_active_reg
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

  depth_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg |-> read_depth_reg <= `JRT_STACK_RING);

  boundary_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_reg && read_boundary_active_reg |-> read_boundary_reg <= read_depth_reg);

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
    .s_pop_slot              (s_pop_slot),
    .read_valid_reg          (read_valid_reg),
    .read_slot_reg           (read_slot_reg),
    .read_depth_reg          (read_depth_reg),
    .read_boundary_reg       (read_boundary_reg),
    .read_boundary_active_reg(read_boundary_active_reg)
);
