// Wake accounting invariants of jrt_node_cache_lists
`include "jrt_defs.vh"

module jrt_node_cache_lists_chk (
    input clk,
    input rst_n,

    input [`JRT_NUM_SLOTS-1:0] owed_reg,
    input [`JRT_NUM_SLOTS-1:0] woken_reg,
    input [    `JRT_CAP_W-1:0] promised_total_reg,
    input [    `JRT_CAP_W-1:0] s_free_now,

    input                    head_wake,
    input                    head_move,
    input                    head_promise,
    input [`JRT_NUM_CTX-1:0] head_ok,
    input [  `JRT_CTX_W-1:0] head_ctx,
    input [`JRT_NUM_CTX-1:0] s_stopped,

    input                                  load_empty,
    input [`JRT_NUM_MSHR+`JRT_NUM_CTX-1:0] filled_reg,
    input [                           5:0] move_list
);

  // Every promise belongs to exactly one woken ray
  wire [31:0] woken_count = $countones(woken_reg);

  promises_match_rays :
  assert property (@(posedge clk) disable iff (!rst_n) woken_count == {26'd0, promised_total_reg});

  // A replayed ray owes its MSHR or holds a promise, never both
  owed_or_woken :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_reg & woken_reg) == '0);

  // A head is woken only while its resources are left over, and a promise
  // is only made while a free MSHR is not yet promised to another ray
  wake_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) head_wake |-> head_ok[head_ctx]);

  promise_has_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_promise |-> s_free_now > promised_total_reg);

  // A stopped context's rays are handed back without a move or a promise
  stopped_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_stopped[head_ctx] |-> !head_move && !head_promise);

  wake_or_move :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_wake && head_move));

  // The allocating ray joins its chain before the MSHR can close or be
  // probed, so no chain the walker loads or a waiter moves onto is empty
  chain_loaded_filled :
  assert property (@(posedge clk) disable iff (!rst_n) !load_empty);

  chain_moved_filled :
  assert property (@(posedge clk) disable iff (!rst_n) head_move |-> filled_reg[move_list]);

endmodule

bind jrt_node_cache_lists jrt_node_cache_lists_chk u_node_cache_lists_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .owed_reg          (owed_reg),
    .woken_reg         (woken_reg),
    .promised_total_reg(promised_total_reg),
    .s_free_now        (s_free_now),
    .head_wake         (head_wake),
    .head_move         (head_move),
    .head_promise      (head_promise),
    .head_ok           (head_ok),
    .head_ctx          (head_ctx),
    .s_stopped         (s_stopped),
    .load_empty        (load_empty),
    .filled_reg        (filled_reg),
    .move_list         (move_list)
);
