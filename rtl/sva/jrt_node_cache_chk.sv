// Allocation, chain and line invariants of jrt_node_cache
`include "jrt_defs.vh"

module jrt_node_cache_chk (
    input clk,
    input rst_n,

    input [ `JRT_NUM_CTX*`JRT_WAYS-1:0] s_ctx_way_mask,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] held,

    input                   alloc_valid,
    input [ `JRT_CTX_W-1:0] alloc_ctx,
    input [`JRT_ADDR_W-7:0] alloc_line,
    input [            2:0] alloc_way,
    input                   free_valid,
    input                   alloc_q_valid_reg,
    input [ `JRT_SET_W-1:0] alloc_q_set_reg,
    input [            2:0] alloc_q_way_reg,

    input [1:0] p3_valid,
    input [1:0] p3_reissue,
    input [1:0] owed,

    input [                 1:0] p4_valid_reg,
    input [                 3:0] p4_outcome_reg,
    input [2*(`JRT_SET_W+3)-1:0] p4_line_reg,

    input                   s_next_fill,
    input [`JRT_MSHR_W-1:0] s_next_fill_id,
    input                   s_fill_valid,
    input [`JRT_MSHR_W-1:0] s_fill_id,
    input                   s_fill_error,

    input                   close_valid,
    input [`JRT_MSHR_W-1:0] close_id,
    input [`JRT_MSHR_W-1:0] fill_mshr,
    input [`JRT_ADDR_W-7:0] close_line,
    input [            2:0] close_way,
    input [ `JRT_SET_W-1:0] fill_set,
    input [            2:0] fill_way,
    input [ `JRT_CTX_W-1:0] fill_ctx,
    input [  `JRT_SETS-1:0] fill_set_hot,
    input [  `JRT_WAYS-1:0] fill_way_hot,

    input fill_discard,
    input fill_install,

    input                                drop_valid,
    input [             `JRT_MSHR_W-1:0] drop_id,
    input [            `JRT_NUM_CTX-1:0] resetting,
    input [`JRT_NUM_MSHR*`JRT_CTX_W-1:0] mshr_ctx,
    input                                m_rd_valid,
    input [             `JRT_MSHR_W-1:0] m_rd_id,

    input [`JRT_SETS*`JRT_WAYS-1:0] line_valid,
    input [`JRT_SETS*`JRT_WAYS-1:0] line_pending,
    input [`JRT_SETS*`JRT_WAYS-1:0] line_pin,

    input                    s_box_valid,
    input [  `JRT_CTX_W-1:0] s_box_ctx,
    input                    s_leaf_valid,
    input [  `JRT_CTX_W-1:0] s_leaf_ctx,
    input [`JRT_NUM_CTX-1:0] s_sweep_req,
    input [`JRT_NUM_CTX-1:0] m_ctx_quiet
);

  localparam WAYS = `JRT_WAYS;
  localparam SET_W = `JRT_SET_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam TAG_W = `JRT_CTX_W + LINE_W - SET_W;
  localparam LINES = `JRT_SETS * WAYS;

  wire [SET_W-1:0] alloc_set = alloc_line[SET_W-1:0];
  wire [TAG_W-1:0] alloc_tag = {alloc_ctx, alloc_line[LINE_W-1:SET_W]};

  // Allocation only in the context's mask, on an unpinned way, under the cap
  alloc_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> s_ctx_way_mask[alloc_ctx*WAYS+alloc_way]);

  alloc_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !line_pin[{
    alloc_set, alloc_way
  }]);

  alloc_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> held[alloc_ctx*`JRT_CAP_W+:`JRT_CAP_W] < s_ctx_cap[alloc_ctx*`JRT_CAP_W+:`JRT_CAP_W]);

  alloc_has_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_valid);

  // A victim just taken is never taken again by the next allocation
  alloc_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_q_valid_reg |-> {alloc_set, alloc_way} != {alloc_q_set_reg, alloc_q_way_reg});

  // Allocations of the last four cycles, newest first
  localparam TAKEN_DEPTH = 4;

  reg [TAKEN_DEPTH-1:0] taken_valid_reg;
  reg [SET_W+2:0] taken_line_reg[0:TAKEN_DEPTH-1];
  reg [1:0] hit_unseen;
  integer t;
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_reg <= '0;
    end else begin
      taken_valid_reg <= {taken_valid_reg[TAKEN_DEPTH-2:0], alloc_valid};
    end
    taken_line_reg[0] <= {alloc_set, alloc_way};
    for (t = 1; t < TAKEN_DEPTH; t = t + 1) taken_line_reg[t] <= taken_line_reg[t-1];
  end

  // A hit in P4 never reads a way allocated in its P0 to P2 cycles (entries 1
  // to 3), which its tag copy could not show. An allocation in its decision
  // cycle may take the way, because the old data stays until the fill.
  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      hit_unseen[p] = 1'b0;
      for (t = 1; t < TAKEN_DEPTH; t = t + 1) begin
        if (p4_valid_reg[p] && p4_outcome_reg[2*p+:2] == 2'd0 && taken_valid_reg[t] &&
            taken_line_reg[t] == p4_line_reg[p*(SET_W+3)+:SET_W+3]) begin
          hit_unseen[p] = 1'b1;
        end
      end
    end
  end

  hit_box_way_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !hit_unseen[0]);

  hit_leaf_way_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !hit_unseen[1]);

  // The reissue flag agrees with the cache's record of replayed rays
  reissue_box_matches :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid[0] |-> p3_reissue[0] == owed[0]);

  reissue_leaf_matches :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid[1] |-> p3_reissue[1] == owed[1]);

  // A good fill always finds its line pending
  fill_installs :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_valid && !s_fill_error && !fill_discard |-> fill_install);

  // Every fill is announced in the cycle before, with its ID
  reg                   announced_reg;
  reg [`JRT_MSHR_W-1:0] announced_id_reg;

  always @(posedge clk) begin
    announced_reg    <= rst_n && s_next_fill;
    announced_id_reg <= s_next_fill_id;
  end

  fill_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_valid == announced_reg && (!s_fill_valid || s_fill_id == announced_id_reg));

  // The close's line, way and context, read a cycle early, are those of its MSHR
  localparam [`JRT_SETS-1:0] SET_ONE = {{(`JRT_SETS - 1) {1'b0}}, 1'b1};
  localparam [WAYS-1:0] WAY_ONE = {{(WAYS - 1) {1'b0}}, 1'b1};

  close_line_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> fill_mshr == close_id && fill_set == close_line[SET_W-1:0] &&
      fill_way == close_way &&
      fill_ctx == mshr_ctx[close_id*`JRT_CTX_W+:`JRT_CTX_W]);

  close_line_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> fill_set_hot == (SET_ONE << fill_set) && fill_way_hot == (WAY_ONE << fill_way));

  // Only an unsent read of a resetting context is dropped, never beside a fill
  drop_resetting :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> resetting[mshr_ctx[drop_id*`JRT_CTX_W+:`JRT_CTX_W]] && !s_fill_valid);

  drop_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> !(m_rd_valid && m_rd_id == drop_id));

  // A sweep is requested only for a quiet context
  sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (s_sweep_req & ~m_ctx_quiet) == '0);

  // A lookup keeps its context from reading quiet while it is in P0 to P3
  localparam [`JRT_NUM_CTX-1:0] CTX_ONE = {{(`JRT_NUM_CTX - 1) {1'b0}}, 1'b1};
  localparam LOOKUP_STAGES = 4;

  wire [`JRT_NUM_CTX-1:0] lookup_new = (s_box_valid ? (CTX_ONE << s_box_ctx) : '0) |
                                       (s_leaf_valid ? (CTX_ONE << s_leaf_ctx) : '0);
  reg [`JRT_NUM_CTX-1:0] lookup_stage_reg[0:LOOKUP_STAGES-1];
  reg [`JRT_NUM_CTX-1:0] lookup_busy;
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < LOOKUP_STAGES; s = s + 1) lookup_stage_reg[s] <= '0;
    end else begin
      lookup_stage_reg[0] <= lookup_new;
      for (s = 1; s < LOOKUP_STAGES; s = s + 1) lookup_stage_reg[s] <= lookup_stage_reg[s-1];
    end
  end

  always @(*) begin
    lookup_busy = '0;
    for (s = 0; s < LOOKUP_STAGES; s = s + 1) lookup_busy = lookup_busy | lookup_stage_reg[s];
  end

  lookup_not_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (lookup_busy & m_ctx_quiet) == '0);

  // Shadow tags: a line is never present twice in a set
  reg [TAG_W-1:0] shadow_tag[0:LINES-1];
  integer w;

  always @(posedge clk) begin
    if (rst_n && alloc_valid) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (w[2:0] != alloc_way && (line_valid[{alloc_set, w[2:0]}] || line_pending[{alloc_set, w[2:0]}])) begin
          line_unique :
          assert (shadow_tag[{alloc_set, w[2:0]}] != alloc_tag)
          else
            $error(
                "line %h of context %0d allocated twice in set %0d",
                alloc_line,
                alloc_ctx,
                alloc_set
            );
        end
      end
      shadow_tag[{alloc_set, alloc_way}] <= alloc_tag;
    end
  end

endmodule

bind jrt_node_cache jrt_node_cache_chk u_node_cache_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_ctx_way_mask   (s_ctx_way_mask),
    .s_ctx_cap        (s_ctx_cap),
    .held             (held),
    .alloc_valid      (alloc_valid),
    .alloc_ctx        (alloc_ctx),
    .alloc_line       (alloc_line),
    .alloc_way        (alloc_way),
    .free_valid       (free_valid),
    .alloc_q_valid_reg(alloc_q_valid_reg),
    .alloc_q_set_reg  (alloc_q_set_reg),
    .alloc_q_way_reg  (alloc_q_way_reg),
    .p3_valid         (p3_valid),
    .p3_reissue       (p3_reissue),
    .owed             (owed[1:0]),
    .p4_valid_reg     (p4_valid_reg),
    .p4_outcome_reg   (p4_outcome_reg),
    .p4_line_reg      (p4_line_reg),
    .s_next_fill      (s_next_fill),
    .s_next_fill_id   (s_next_fill_id),
    .s_fill_valid     (s_fill_valid),
    .s_fill_id        (s_fill_id),
    .s_fill_error     (s_fill_error),
    .close_valid      (close_valid),
    .close_id         (close_id),
    .fill_mshr        (fill_mshr),
    .close_line       (u_mshr.line_reg[close_id]),
    .close_way        (u_mshr.way_reg[close_id]),
    .fill_set         (fill_set),
    .fill_way         (fill_way),
    .fill_ctx         (fill_ctx),
    .fill_set_hot     (fill_set_hot),
    .fill_way_hot     (fill_way_hot),
    .fill_discard     (fill_discard),
    .fill_install     (fill_install),
    .drop_valid       (drop_valid),
    .drop_id          (drop_id),
    .resetting        (resetting),
    .mshr_ctx         (mshr_ctx),
    .m_rd_valid       (m_rd_valid),
    .m_rd_id          (m_rd_id),
    .line_valid       (u_lines.valid_reg),
    .line_pending     (u_lines.pending_reg),
    .line_pin         (u_lines.pin_reg),
    .s_box_valid      (s_box_valid),
    .s_box_ctx        (s_box_ctx),
    .s_leaf_valid     (s_leaf_valid),
    .s_leaf_ctx       (s_leaf_ctx),
    .s_sweep_req      (s_sweep_req),
    .m_ctx_quiet      (m_ctx_quiet)
);
