// Ray lists of the node cache: one chain per MSHR and one miss-wait list per
// context, linked through a 256-entry link array. A single walker takes a
// closed chain or a woken miss-wait list at a time and hands its rays out one
// per cycle, to the replay queue or, for a failed read, to the MEM_ERROR
// queue. Rays replayed from a chain are remembered until they are issued again
// or aborted, so that their MSHR can count them down.
`include "jrt_defs.vh"

module jrt_node_cache_lists (
    input clk,
    input rst_n,

    // Appends from the two lookup ports
    input [              1:0] s_append_valid,
    input [          2*6-1:0] s_append_list,
    input [2*`JRT_SLOT_W-1:0] s_append_slot,
    input [              1:0] s_append_leaf,

    // Chain closed by a fill
    input                   s_close_valid,
    input [`JRT_MSHR_W-1:0] s_close_id,
    input                   s_close_error,
    input                   s_close_discard,

    // Miss-wait lists to release
    input [`JRT_NUM_CTX-1:0] s_wake,

    // Context of every MSHR
    input [`JRT_NUM_MSHR*`JRT_CTX_W-1:0] s_mshr_ctx,

    // Replayed-ray lookups for the two ports and the abort input
    input  [3*`JRT_SLOT_W-1:0] s_owed_slot,
    output [              2:0] m_owed,
    output [3*`JRT_MSHR_W-1:0] m_owed_mshr,

    // Replayed rays issued again or aborted
    input [              2:0] s_settle_valid,
    input [3*`JRT_SLOT_W-1:0] s_settle_slot,

    // Chain walk finished
    output reg                   m_walk_done_valid,
    output reg [`JRT_MSHR_W-1:0] m_walk_done_id,
    output reg                   m_walk_done_error,

    // Replay queue
    output                   m_replay_valid,
    input                    m_replay_ready,
    output [`JRT_SLOT_W-1:0] m_replay_slot,
    output [ `JRT_CTX_W-1:0] m_replay_ctx,
    output                   m_replay_leaf,
    output                   m_replay_chained,

    // MEM_ERROR queue
    output                   m_fail_valid,
    input                    m_fail_ready,
    output [`JRT_SLOT_W-1:0] m_fail_slot,
    output [ `JRT_CTX_W-1:0] m_fail_ctx,

    // List occupancy
    output [`JRT_NUM_CTX-1:0] m_wait_filled,
    output [`JRT_NUM_CTX-1:0] m_wait_busy
);

  localparam NUM_MSHR = `JRT_NUM_MSHR;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam LISTS = NUM_MSHR + NUM_CTX;
  localparam LIST_W = 6;
  localparam SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam MSHR_W = `JRT_MSHR_W;

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_LOAD = 2'd1;
  localparam [1:0] WALK_RUN = 2'd2;

  integer                i;

  // Per-slot state
  reg     [  SLOT_W-1:0] link_reg    [0:SLOTS-1];
  reg     [   SLOTS-1:0] leaf_reg;
  reg     [   SLOTS-1:0] owed_reg;
  reg     [  MSHR_W-1:0] owner_reg   [0:SLOTS-1];

  // List heads and tails
  reg     [  SLOT_W-1:0] head_reg    [0:LISTS-1];
  reg     [  SLOT_W-1:0] tail_reg    [0:LISTS-1];
  reg     [   LISTS-1:0] filled_reg;

  // Walker
  reg     [         1:0] state_reg;
  reg     [  LIST_W-1:0] list_reg;
  reg     [  SLOT_W-1:0] cursor_reg;
  reg     [  SLOT_W-1:0] last_reg;
  reg     [   LISTS-1:0] pending_reg;
  reg     [NUM_MSHR-1:0] error_reg;
  reg     [NUM_MSHR-1:0] discard_reg;
  reg     [   LISTS-1:0] rotate_reg;

  // Replayed-ray lookups
  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_owed
      assign m_owed[g] = owed_reg[s_owed_slot[g*SLOT_W+:SLOT_W]];
      assign m_owed_mshr[g*MSHR_W+:MSHR_W] = owner_reg[s_owed_slot[g*SLOT_W+:SLOT_W]];
    end
  endgenerate

  // Walker picks among closed chains and woken miss-wait lists
  wire [ LISTS-1:0] after = pending_reg & ~at_or_below(rotate_reg);
  wire [ LISTS-1:0] candidates = (|after) ? after : pending_reg;
  wire [ LISTS-1:0] pick = lowest_bit(candidates);
  reg  [LIST_W-1:0] pick_id;

  always @(*) begin
    pick_id = {LIST_W{1'b0}};
    for (i = 0; i < LISTS; i = i + 1) begin
      if (pick[i]) begin
        pick_id = pick_id | i[LIST_W-1:0];
      end
    end
  end

  wire walk_start = (state_reg == WALK_IDLE) && (|pending_reg);
  wire walk_load = (state_reg == WALK_LOAD);
  wire walk_mshr = (list_reg < NUM_MSHR);
  wire [MSHR_W-1:0] walk_mshr_id = list_reg[MSHR_W-1:0];
  wire walk_error = walk_mshr && error_reg[walk_mshr_id];
  wire walk_discard = walk_mshr && discard_reg[walk_mshr_id];
  wire walk_owed = walk_mshr && !walk_error && !walk_discard;
  wire [ CTX_W-1:0] walk_ctx = walk_mshr ? s_mshr_ctx[walk_mshr_id*CTX_W+:CTX_W] :
                                           list_reg[CTX_W-1:0];

  // Output queues
  wire replay_ready;
  wire fail_ready;
  wire emit_ok = walk_error ? fail_ready : replay_ready;
  wire emit = (state_reg == WALK_RUN) && emit_ok;
  wire walk_end = emit && (cursor_reg == last_reg);
  wire load_empty = walk_load && !filled_reg[list_reg];

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue occupancy is only watched by the FIFO checker
  wire [2:0] replay_count;
  wire [2:0] fail_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jrt_fifo #(
      .WIDTH  (SLOT_W + CTX_W + 2),
      .DEPTH  (4),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_replay (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit && !walk_error),
      .s_ready(replay_ready),
      .s_data ({walk_owed, leaf_reg[cursor_reg], walk_ctx, cursor_reg}),
      .m_valid(m_replay_valid),
      .m_ready(m_replay_ready),
      .m_data ({m_replay_chained, m_replay_leaf, m_replay_ctx, m_replay_slot}),
      .m_count(replay_count)
  );

  jrt_fifo #(
      .WIDTH  (SLOT_W + CTX_W),
      .DEPTH  (4),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_fail (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit && walk_error),
      .s_ready(fail_ready),
      .s_data ({walk_ctx, cursor_reg}),
      .m_valid(m_fail_valid),
      .m_ready(m_fail_ready),
      .m_data ({m_fail_ctx, m_fail_slot}),
      .m_count(fail_count)
  );

  // Walker state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= WALK_IDLE;
      rotate_reg        <= {{(LISTS - 1) {1'b0}}, 1'b1};
      m_walk_done_valid <= 1'b0;
    end else begin
      m_walk_done_valid <= 1'b0;
      case (state_reg)
        WALK_IDLE: begin
          if (walk_start) begin
            state_reg  <= WALK_LOAD;
            rotate_reg <= pick;
          end
        end
        WALK_LOAD: begin
          if (load_empty) begin
            state_reg         <= WALK_IDLE;
            m_walk_done_valid <= walk_mshr;
          end else begin
            state_reg <= WALK_RUN;
          end
        end
        default: begin
          if (walk_end) begin
            state_reg         <= WALK_IDLE;
            m_walk_done_valid <= walk_mshr;
          end
        end
      endcase
    end
    m_walk_done_id    <= walk_mshr_id;
    m_walk_done_error <= walk_error || walk_discard;
    if (walk_start) begin
      list_reg <= pick_id;
    end
    if (walk_load) begin
      cursor_reg <= head_reg[list_reg];
      last_reg   <= tail_reg[list_reg];
    end else if (emit) begin
      cursor_reg <= link_reg[cursor_reg];
    end
  end

  // Pending walks: chains closed by a fill and woken miss-wait lists
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {LISTS{1'b0}};
      error_reg   <= {NUM_MSHR{1'b0}};
      discard_reg <= {NUM_MSHR{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~(walk_start ? pick : {LISTS{1'b0}})) |
                     {s_wake, {NUM_MSHR{1'b0}}} |
                     (s_close_valid ? ({{(LISTS - 1) {1'b0}}, 1'b1} << s_close_id) : {LISTS{1'b0}});
      if (s_close_valid) begin
        error_reg[s_close_id]   <= s_close_error && !s_close_discard;
        discard_reg[s_close_id] <= s_close_discard;
      end
    end
  end

  // Appends; a list being loaded by the walker starts afresh
  reg [ LISTS-1:0] filled_next;
  reg [LIST_W-1:0] list0;
  reg [LIST_W-1:0] list1;

  always @(*) begin
    filled_next = filled_reg;
    if (walk_load) begin
      filled_next[list_reg] = 1'b0;
    end
    list0 = s_append_list[0+:LIST_W];
    list1 = s_append_list[LIST_W+:LIST_W];
  end

  wire join0 = s_append_valid[0] && filled_next[list0];
  wire same_list = s_append_valid[0] && list0 == list1;
  wire join1 = s_append_valid[1] && (same_list || filled_next[list1]);
  wire [SLOT_W-1:0] slot0 = s_append_slot[0+:SLOT_W];
  wire [SLOT_W-1:0] slot1 = s_append_slot[SLOT_W+:SLOT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      filled_reg <= {LISTS{1'b0}};
    end else begin
      filled_reg <= filled_next |
                    (s_append_valid[0] ? ({{(LISTS - 1) {1'b0}}, 1'b1} << list0) : {LISTS{1'b0}}) |
                    (s_append_valid[1] ? ({{(LISTS - 1) {1'b0}}, 1'b1} << list1) : {LISTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (s_append_valid[0]) begin
      if (!join0) begin
        head_reg[list0] <= slot0;
      end else begin
        link_reg[tail_reg[list0]] <= slot0;
      end
      tail_reg[list0] <= slot0;
      leaf_reg[slot0] <= s_append_leaf[0];
    end
    if (s_append_valid[1]) begin
      if (!join1) begin
        head_reg[list1] <= slot1;
      end else if (same_list) begin
        link_reg[slot0] <= slot1;
      end else begin
        link_reg[tail_reg[list1]] <= slot1;
      end
      tail_reg[list1] <= slot1;
      leaf_reg[slot1] <= s_append_leaf[1];
    end
  end

  // Replayed rays owe their MSHR a reissue
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < 3; i = i + 1) begin
        if (s_settle_valid[i]) begin
          owed_reg[s_settle_slot[i*SLOT_W+:SLOT_W]] <= 1'b0;
        end
      end
      if (emit && walk_owed) begin
        owed_reg[cursor_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit && walk_owed) begin
      owner_reg[cursor_reg] <= walk_mshr_id;
    end
  end

  // A context's miss-wait list counts as busy while filled or being walked
  wire walk_on_ctx = (state_reg != WALK_IDLE) && !walk_mshr;
  assign m_wait_filled = filled_reg[LISTS-1:NUM_MSHR];
  assign m_wait_busy = filled_reg[LISTS-1:NUM_MSHR] | pending_reg[LISTS-1:NUM_MSHR] |
                       (walk_on_ctx ? ({{(NUM_CTX - 1) {1'b0}}, 1'b1} << list_reg[CTX_W-1:0]) :
                                      {NUM_CTX{1'b0}});


  // Lowest set bit, with a log-depth prefix OR
  function automatic [LISTS-1:0] lowest_bit;
    input [LISTS-1:0] vector;
    reg [LISTS-1:0] below;
    integer step;
    begin
      below = vector;
      for (step = 1; step < LISTS; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_bit = vector & ~(below << 1);
    end
  endfunction

  // Bits at and below a one-hot position
  function automatic [LISTS-1:0] at_or_below;
    input [LISTS-1:0] onehot;
    reg [LISTS-1:0] spread;
    integer step;
    begin
      spread = onehot;
      for (step = 1; step < LISTS; step = step * 2) begin
        spread = spread | (spread >> step);
      end
      at_or_below = spread;
    end
  endfunction

endmodule
