// Ray lists of the node cache: one chain per MSHR and one miss-wait list per
// context, linked through a 256-entry link array. A single walker hands out
// closed chains one ray per cycle, and between chain walks it looks at the
// head of one miss-wait list at a time. A head whose line has since gone
// pending moves onto that MSHR's chain, and a head is woken only while a free
// MSHR, room under its context's cap and, if it waited for a way, a freed way
// are left over after the rays already woken and not yet looked up again.
`include "jrt_defs.vh"

module jrt_node_cache_lists (
    input clk,
    input rst_n,

    // Appends from the two lookup ports
    input [                  1:0] s_append_valid,
    input [              2*6-1:0] s_append_list,
    input [    2*`JRT_SLOT_W-1:0] s_append_slot,
    input [                  1:0] s_append_leaf,
    input [                  1:0] s_append_way,
    input [2*(`JRT_ADDR_W-6)-1:0] s_append_line,

    // Chain closed by a fill
    input                   s_close_valid,
    input [`JRT_MSHR_W-1:0] s_close_id,
    input                   s_close_error,
    input                   s_close_discard,

    // Resources for the miss waiters
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_held,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [             `JRT_CAP_W-1:0] s_free_now,
    input [           `JRT_NUM_CTX-1:0] s_stopped,
    input [           `JRT_NUM_CTX-1:0] s_way_freed,
    input                               s_alloc_valid,
    input [             `JRT_CTX_W-1:0] s_alloc_ctx,

    // MSHR state
    input [`JRT_NUM_MSHR*`JRT_CTX_W-1:0] s_mshr_ctx,
    input [           `JRT_NUM_MSHR-1:0] s_mshr_closed,

    // Open MSHR of the line of a miss-wait head, answered in the next cycle
    output [ `JRT_CTX_W-1:0] m_probe_ctx,
    output [`JRT_ADDR_W-7:0] m_probe_line,
    input                    s_probe_hit,
    input  [`JRT_MSHR_W-1:0] s_probe_id,

    // Head moved onto a chain
    output                   m_inc_valid,
    output [`JRT_MSHR_W-1:0] m_inc_id,

    // Lookups of the two ports and the abort input
    input  [              2:0] s_owed_valid,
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
    output [`JRT_NUM_CTX-1:0] m_wait_emptied,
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
  localparam CAP_W = `JRT_CAP_W;
  localparam LINE_W = `JRT_ADDR_W - 6;

  localparam [2:0] WALK_IDLE = 3'd0;
  localparam [2:0] WALK_LOAD = 3'd1;
  localparam [2:0] WALK_RUN = 3'd2;
  localparam [2:0] HEAD_LOAD = 3'd3;
  localparam [2:0] HEAD_CHECK = 3'd4;
  localparam [2:0] HEAD_EMIT = 3'd5;

  localparam [NUM_CTX-1:0] CTX_ONE = {{(NUM_CTX - 1) {1'b0}}, 1'b1};

  integer                i;
  integer                k;

  // Per-slot state
  reg     [  SLOT_W-1:0] link_reg           [  0:SLOTS-1];
  reg     [   SLOTS-1:0] leaf_reg;
  reg     [   SLOTS-1:0] way_reg;
  reg     [   SLOTS-1:0] owed_reg;
  reg     [   SLOTS-1:0] woken_reg;
  reg     [  MSHR_W-1:0] owner_reg          [  0:SLOTS-1];

  // List heads and tails
  reg     [  SLOT_W-1:0] head_reg           [  0:LISTS-1];
  reg     [  SLOT_W-1:0] tail_reg           [  0:LISTS-1];
  reg     [   LISTS-1:0] filled_reg;

  // Miss-wait heads and wake accounting
  reg     [ NUM_CTX-1:0] head_way_reg;
  reg     [ NUM_CTX-1:0] way_flag_reg;
  reg     [ NUM_CTX-1:0] check_reg;
  reg     [   CAP_W-1:0] promised_reg       [0:NUM_CTX-1];
  reg     [   CAP_W-1:0] promised_total_reg;

  // Walker
  reg     [         2:0] state_reg;
  reg     [  LIST_W-1:0] list_reg;
  reg     [  SLOT_W-1:0] cursor_reg;
  reg     [  SLOT_W-1:0] last_reg;
  reg     [   LISTS-1:0] pending_reg;
  reg     [NUM_MSHR-1:0] error_reg;
  reg     [NUM_MSHR-1:0] discard_reg;
  reg     [   LISTS-1:0] chain_turn_reg;
  reg     [   LISTS-1:0] head_turn_list_reg;

  // Replayed-ray lookups
  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_owed
      assign m_owed[g] = owed_reg[s_owed_slot[g*SLOT_W+:SLOT_W]];
      assign m_owed_mshr[g*MSHR_W+:MSHR_W] = owner_reg[s_owed_slot[g*SLOT_W+:SLOT_W]];
    end
  endgenerate

  // Woken rays give their promise back at their next lookup or abort
  reg [2:0] promise_back;
  reg [CTX_W-1:0] promise_ctx[0:2];

  always @(*) begin
    for (k = 0; k < 3; k = k + 1) begin
      promise_back[k] = s_owed_valid[k] && woken_reg[s_owed_slot[k*SLOT_W+:SLOT_W]];
      promise_ctx[k]  = owner_reg[s_owed_slot[k*SLOT_W+:SLOT_W]][CTX_W-1:0];
    end
  end

  // A head may be woken while a free MSHR, room under the cap and, for a ray
  // that found no evictable way, a freed way are left over after the promises.
  // With every MSHR free and nothing promised no way is pinned, so a head that
  // waited for a way may go as well, one at a time.
  wire all_free = s_free_now == NUM_MSHR[CAP_W-1:0] && promised_total_reg == {CAP_W{1'b0}};
  reg [NUM_CTX-1:0] head_ok;
  reg [CAP_W:0] claimed;

  always @(*) begin
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      claimed = {1'b0, s_ctx_held[k*CAP_W+:CAP_W]} + {1'b0, promised_reg[k]};
      head_ok[k] = s_stopped[k] ||
                   (s_free_now > promised_total_reg &&
                    claimed < {1'b0, s_ctx_cap[k*CAP_W+:CAP_W]} &&
                    (!head_way_reg[k] || way_flag_reg[k] || all_free));
    end
  end

  // Walker takes closed chains and miss-wait heads in turn, so that a steady
  // stream of fills cannot starve the waiters
  reg head_turn_reg;
  wire [NUM_CTX-1:0] wait_filled = filled_reg[LISTS-1:NUM_MSHR];
  wire [NUM_CTX-1:0] head_cand = wait_filled & (head_ok | check_reg);
  wire [LISTS-1:0] chain_cand = {{NUM_CTX{1'b0}}, pending_reg[NUM_MSHR-1:0]};
  wire chain_first = (|pending_reg[NUM_MSHR-1:0]) && !(head_turn_reg && (|head_cand));
  wire [LISTS-1:0] cand = chain_first ? chain_cand : {head_cand, {NUM_MSHR{1'b0}}};
  wire [LISTS-1:0] turn = chain_first ? chain_turn_reg : head_turn_list_reg;
  wire [LISTS-1:0] after = cand & ~at_or_below(turn);
  wire [LISTS-1:0] pick = lowest_bit((|after) ? after : cand);
  reg [LIST_W-1:0] pick_id;

  always @(*) begin
    pick_id = {LIST_W{1'b0}};
    for (i = 0; i < LISTS; i = i + 1) begin
      if (pick[i]) begin
        pick_id = pick_id | i[LIST_W-1:0];
      end
    end
  end

  wire walk_start = (state_reg == WALK_IDLE) && (|cand);
  wire walk_load = (state_reg == WALK_LOAD);
  wire walk_mshr = (list_reg < NUM_MSHR);
  wire [MSHR_W-1:0] walk_mshr_id = list_reg[MSHR_W-1:0];
  wire [CTX_W-1:0] head_ctx = list_reg[CTX_W-1:0];
  wire walk_error = walk_mshr && error_reg[walk_mshr_id];
  wire walk_discard = walk_mshr && discard_reg[walk_mshr_id];
  wire walk_owed = walk_mshr && !walk_error && !walk_discard;
  wire [CTX_W-1:0] walk_ctx = walk_mshr ? s_mshr_ctx[walk_mshr_id*CTX_W+:CTX_W] : head_ctx;

  // Lines of the miss waiters, one copy per port since both ports may join in one cycle
  wire [1:0] line_write;
  wire [LINE_W-1:0] line_box;
  wire [LINE_W-1:0] line_leaf;
  wire head_read = (state_reg == HEAD_LOAD);

  assign line_write[0] = s_append_valid[0] && s_append_list[LIST_W-1];
  assign line_write[1] = s_append_valid[1] && s_append_list[2*LIST_W-1];

  jrt_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (LINE_W),
      .ADDR_W(SLOT_W)
  ) u_box_line (
      .clk    (clk),
      .s_we   (line_write[0]),
      .s_waddr(s_append_slot[0+:SLOT_W]),
      .s_wdata(s_append_line[0+:LINE_W]),
      .s_re   (head_read),
      .s_raddr(head_reg[list_reg]),
      .m_rdata(line_box)
  );

  jrt_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (LINE_W),
      .ADDR_W(SLOT_W)
  ) u_leaf_line (
      .clk    (clk),
      .s_we   (line_write[1]),
      .s_waddr(s_append_slot[SLOT_W+:SLOT_W]),
      .s_wdata(s_append_line[LINE_W+:LINE_W]),
      .s_re   (head_read),
      .s_raddr(head_reg[list_reg]),
      .m_rdata(line_leaf)
  );

  assign m_probe_ctx  = head_ctx;
  assign m_probe_line = leaf_reg[cursor_reg] ? line_leaf : line_box;

  // Head decision. A move onto a chain waits while a port appends to that chain.
  wire replay_ready;
  wire [LIST_W-1:0] list0 = s_append_list[0+:LIST_W];
  wire [LIST_W-1:0] list1 = s_append_list[LIST_W+:LIST_W];
  wire [LIST_W-1:0] move_list = {1'b0, s_probe_id};
  wire move_clash = (s_append_valid[0] && list0 == move_list) ||
                    (s_append_valid[1] && list1 == move_list);
  wire head_emit = (state_reg == HEAD_EMIT);
  wire head_live = !s_stopped[head_ctx];
  wire move_ready = head_live && s_probe_hit && !s_mshr_closed[s_probe_id];
  wire head_move = head_emit && move_ready && !move_clash;
  wire head_wake = head_emit && !move_ready && head_ok[head_ctx] && replay_ready;
  wire head_pop = head_move || head_wake;
  wire head_promise = head_wake && head_live;
  wire head_last = head_reg[list_reg] == tail_reg[list_reg];
  wire [SLOT_W-1:0] head_next = link_reg[cursor_reg];

  assign m_inc_valid = head_move;
  assign m_inc_id    = s_probe_id;

  // Output queues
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
      .s_valid((emit && !walk_error) || head_wake),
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
      state_reg          <= WALK_IDLE;
      chain_turn_reg     <= {{(LISTS - 1) {1'b0}}, 1'b1};
      head_turn_list_reg <= {1'b1, {(LISTS - 1) {1'b0}}};
      head_turn_reg      <= 1'b0;
      m_walk_done_valid  <= 1'b0;
    end else begin
      m_walk_done_valid <= 1'b0;
      case (state_reg)
        WALK_IDLE: begin
          if (walk_start) begin
            state_reg     <= chain_first ? WALK_LOAD : HEAD_LOAD;
            head_turn_reg <= chain_first;
            if (chain_first) begin
              chain_turn_reg <= pick;
            end else begin
              head_turn_list_reg <= pick;
            end
          end
        end
        WALK_LOAD: begin
          if (load_empty) begin
            state_reg         <= WALK_IDLE;
            m_walk_done_valid <= 1'b1;
          end else begin
            state_reg <= WALK_RUN;
          end
        end
        WALK_RUN: begin
          if (walk_end) begin
            state_reg         <= WALK_IDLE;
            m_walk_done_valid <= 1'b1;
          end
        end
        HEAD_LOAD: begin
          state_reg <= HEAD_CHECK;
        end
        HEAD_CHECK: begin
          state_reg <= HEAD_EMIT;
        end
        default: begin
          state_reg <= WALK_IDLE;
        end
      endcase
    end
    m_walk_done_id    <= walk_mshr_id;
    m_walk_done_error <= walk_error || walk_discard;
    if (walk_start) begin
      list_reg <= pick_id;
    end
    if (walk_load || head_read) begin
      cursor_reg <= head_reg[list_reg];
      last_reg   <= tail_reg[list_reg];
    end else if (emit) begin
      cursor_reg <= link_reg[cursor_reg];
    end
  end

  // Pending walks: chains closed by a fill
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {LISTS{1'b0}};
      error_reg   <= {NUM_MSHR{1'b0}};
      discard_reg <= {NUM_MSHR{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~((walk_start && chain_first) ? pick : {LISTS{1'b0}})) |
                     (s_close_valid ? ({{(LISTS - 1) {1'b0}}, 1'b1} << s_close_id) : {LISTS{1'b0}});
      if (s_close_valid) begin
        error_reg[s_close_id]   <= s_close_error && !s_close_discard;
        discard_reg[s_close_id] <= s_close_discard;
      end
    end
  end

  // Appends and head pops. A chain loaded by the walker starts afresh, and a
  // miss-wait list whose last ray leaves starts afresh as well.
  reg [LISTS-1:0] filled_next;

  always @(*) begin
    filled_next = filled_reg;
    if (walk_load) begin
      filled_next[list_reg] = 1'b0;
    end
    if (head_pop && head_last) begin
      filled_next[list_reg] = 1'b0;
    end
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
                    (s_append_valid[1] ? ({{(LISTS - 1) {1'b0}}, 1'b1} << list1) : {LISTS{1'b0}}) |
                    (head_move ? ({{(LISTS - 1) {1'b0}}, 1'b1} << move_list) : {LISTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (head_pop && !head_last) begin
      head_reg[list_reg] <= head_next;
    end
    if (head_move) begin
      if (!filled_reg[move_list]) begin
        head_reg[move_list] <= cursor_reg;
      end else begin
        link_reg[tail_reg[move_list]] <= cursor_reg;
      end
      tail_reg[move_list] <= cursor_reg;
    end
    if (s_append_valid[0]) begin
      if (!join0) begin
        head_reg[list0] <= slot0;
      end else begin
        link_reg[tail_reg[list0]] <= slot0;
      end
      tail_reg[list0] <= slot0;
      leaf_reg[slot0] <= s_append_leaf[0];
      way_reg[slot0]  <= s_append_way[0];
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
      way_reg[slot1]  <= s_append_way[1];
    end
  end

  // Head state of the miss-wait lists
  always @(posedge clk) begin
    if (!rst_n) begin
      head_way_reg <= {NUM_CTX{1'b0}};
      way_flag_reg <= {NUM_CTX{1'b0}};
      check_reg    <= {NUM_CTX{1'b0}};
    end else begin
      if (head_pop && !head_last) begin
        head_way_reg[head_ctx] <= way_reg[head_next];
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (s_append_valid[k] && s_append_list[k*LIST_W+LIST_W-1] &&
            !filled_next[s_append_list[k*LIST_W+:LIST_W]] && !(k == 1 && same_list)) begin
          head_way_reg[s_append_list[k*LIST_W+:CTX_W]] <= s_append_way[k];
        end
      end

      // A freed way is used up by the head that waited for one
      way_flag_reg <= (way_flag_reg & ~((head_wake && head_way_reg[head_ctx]) ?
                                        (CTX_ONE << head_ctx) : {NUM_CTX{1'b0}})) |
                      s_way_freed;

      // A new allocation of the context may have made its head's line pending
      check_reg <= (check_reg & ~((state_reg == HEAD_CHECK) ? (CTX_ONE << head_ctx) :
                                                               {NUM_CTX{1'b0}})) |
                   (s_alloc_valid ? (CTX_ONE << s_alloc_ctx) : {NUM_CTX{1'b0}}) |
                   ((head_pop && !head_last) ? (CTX_ONE << head_ctx) : {NUM_CTX{1'b0}}) |
                   ((head_emit && move_ready && move_clash) ?
                    (CTX_ONE << head_ctx) : {NUM_CTX{1'b0}});
    end
  end

  // Promises of woken rays, per context and in all
  reg [CAP_W-1:0] back_ctx[0:NUM_CTX-1];
  reg [CAP_W-1:0] back_total;

  always @(*) begin
    back_total = {CAP_W{1'b0}};
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      back_ctx[k] = {CAP_W{1'b0}};
    end
    for (i = 0; i < 3; i = i + 1) begin
      back_total = back_total + {{(CAP_W - 1) {1'b0}}, promise_back[i]};
      for (k = 0; k < NUM_CTX; k = k + 1) begin
        if (promise_back[i] && promise_ctx[i] == k[CTX_W-1:0]) begin
          back_ctx[k] = back_ctx[k] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CTX; k = k + 1) begin
        promised_reg[k] <= {CAP_W{1'b0}};
      end
      promised_total_reg <= {CAP_W{1'b0}};
    end else begin
      for (k = 0; k < NUM_CTX; k = k + 1) begin
        promised_reg[k] <= promised_reg[k] +
                           {{(CAP_W - 1) {1'b0}}, head_promise && head_ctx == k[CTX_W-1:0]} -
                           back_ctx[k];
      end
      promised_total_reg <= promised_total_reg + {{(CAP_W - 1) {1'b0}}, head_promise} - back_total;
    end
  end

  // Replayed rays owe their MSHR a reissue, and woken rays hold a promise
  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg  <= {SLOTS{1'b0}};
      woken_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < 3; i = i + 1) begin
        if (s_settle_valid[i]) begin
          owed_reg[s_settle_slot[i*SLOT_W+:SLOT_W]] <= 1'b0;
        end
        if (promise_back[i]) begin
          woken_reg[s_owed_slot[i*SLOT_W+:SLOT_W]] <= 1'b0;
        end
      end
      if (emit && walk_owed) begin
        owed_reg[cursor_reg] <= 1'b1;
      end
      if (head_promise) begin
        woken_reg[cursor_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit && walk_owed) begin
      owner_reg[cursor_reg] <= walk_mshr_id;
    end else if (head_promise) begin
      owner_reg[cursor_reg] <= {{(MSHR_W - CTX_W) {1'b0}}, head_ctx};
    end
  end

  // A context's miss-wait list counts as busy while filled or while its head is examined
  wire head_on_ctx = state_reg == HEAD_LOAD || state_reg == HEAD_CHECK || state_reg == HEAD_EMIT;
  assign m_wait_emptied = (head_pop && head_last) ? (CTX_ONE << head_ctx) : {NUM_CTX{1'b0}};
  assign m_wait_busy = wait_filled | (head_on_ctx ? (CTX_ONE << head_ctx) : {NUM_CTX{1'b0}});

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
