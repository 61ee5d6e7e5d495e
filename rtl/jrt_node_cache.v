// Non-blocking, way-partitioned node cache with a box and a leaf lookup port.
// Each port has its own tag and data copy, so neither port waits for the other
// or for a fill. A lookup is decided in P3: a hit reads its data copy in P4, a
// secondary miss joins the chain of the line's MSHR, and a primary miss takes
// an MSHR and a victim way of its context's mask, one allocation per cycle
// over both ports. Misses that find no MSHR, no evictable way or no room under
// the context's cap wait on the context's miss-wait list, and the lists wake
// them one per resource that becomes free.
`include "jrt_defs.vh"

module jrt_node_cache (
    input clk,
    input rst_n,

    // Box lookup port
    input                    s_box_valid,
    input  [`JRT_SLOT_W-1:0] s_box_slot,
    input  [ `JRT_CTX_W-1:0] s_box_ctx,
    input  [`JRT_ADDR_W-1:0] s_box_addr,
    input                    s_box_reissue,
    output                   m_box_valid,
    output [`JRT_SLOT_W-1:0] m_box_slot,
    output [            1:0] m_box_outcome,
    output [`JRT_LINE_W-1:0] m_box_data,

    // Leaf lookup port
    input                    s_leaf_valid,
    input  [`JRT_SLOT_W-1:0] s_leaf_slot,
    input  [ `JRT_CTX_W-1:0] s_leaf_ctx,
    input  [`JRT_ADDR_W-1:0] s_leaf_addr,
    input                    s_leaf_reissue,
    output                   m_leaf_valid,
    output [`JRT_SLOT_W-1:0] m_leaf_slot,
    output [            1:0] m_leaf_outcome,
    output [`JRT_LINE_W-1:0] m_leaf_data,

    // Context configuration
    input [ `JRT_NUM_CTX*`JRT_WAYS-1:0] s_ctx_way_mask,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [`JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,

    // Rays released from chains and miss-wait lists
    output                   m_replay_valid,
    input                    m_replay_ready,
    output [`JRT_SLOT_W-1:0] m_replay_slot,
    output [ `JRT_CTX_W-1:0] m_replay_ctx,
    output                   m_replay_leaf,
    output                   m_replay_chained,

    // Rays of a failed read
    output                   m_fail_valid,
    input                    m_fail_ready,
    output [`JRT_SLOT_W-1:0] m_fail_slot,
    output [ `JRT_CTX_W-1:0] m_fail_ctx,

    // Replayed ray dropped by the scheduler
    input                   s_abort_valid,
    input [`JRT_SLOT_W-1:0] s_abort_slot,

    // Context sweeps
    input  [`JRT_NUM_CTX-1:0] s_sweep_req,
    output [`JRT_NUM_CTX-1:0] m_sweep_done,

    // Status for the register block
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_held,
    output [           `JRT_NUM_CTX-1:0] m_ctx_quiet,
    output [             `JRT_CAP_W-1:0] m_free_mshrs,

    // Read requests to the AXI master
    output                    m_rd_valid,
    input                     m_rd_ready,
    output [ `JRT_MSHR_W-1:0] m_rd_id,
    output [  `JRT_CTX_W-1:0] m_rd_ctx,
    output [ `JRT_ADDR_W-1:0] m_rd_addr,
    input  [`JRT_NUM_CTX-1:0] s_rd_room,

    // Fills from the AXI master, each announced a cycle ahead
    input                   s_next_fill,
    input [`JRT_MSHR_W-1:0] s_next_fill_id,
    input                   s_fill_valid,
    input [`JRT_MSHR_W-1:0] s_fill_id,
    input [`JRT_LINE_W-1:0] s_fill_data,
    input                   s_fill_error
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam WAYS = `JRT_WAYS;
  localparam SET_W = `JRT_SET_W;
  localparam MSHR_W = `JRT_MSHR_W;
  localparam CAP_W = `JRT_CAP_W;
  localparam CST_W = `JRT_CST_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam TAG_W = CTX_W + LINE_W - SET_W;
  localparam DATA_W = `JRT_LINE_W;
  localparam LIST_W = 6;

  localparam [1:0] OUT_HIT = 2'd0;
  localparam [1:0] OUT_CHAINED = 2'd1;
  localparam [1:0] OUT_WAIT = 2'd2;
  localparam [1:0] OUT_RETRY = 2'd3;

  localparam [NUM_CTX-1:0] CTX_ONE = {{(NUM_CTX - 1) {1'b0}}, 1'b1};

  integer              i;

  // Allocation of this cycle and the registered copy for the bypass compares
  wire                 alloc_valid;
  wire    [MSHR_W-1:0] alloc_mshr;
  wire    [ CTX_W-1:0] alloc_ctx;
  wire    [LINE_W-1:0] alloc_line;
  wire    [       2:0] alloc_way;
  wire    [ TAG_W-1:0] alloc_tag = {alloc_ctx, alloc_line[LINE_W-1:SET_W]};

  reg                  alloc_q_valid_reg;
  reg     [ SET_W-1:0] alloc_q_set_reg;
  reg     [       2:0] alloc_q_way_reg;
  reg     [ TAG_W-1:0] alloc_q_tag_reg;
  reg     [MSHR_W-1:0] alloc_q_mshr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_q_valid_reg <= 1'b0;
    end else begin
      alloc_q_valid_reg <= alloc_valid;
    end
    alloc_q_set_reg  <= alloc_line[SET_W-1:0];
    alloc_q_way_reg  <= alloc_way;
    alloc_q_tag_reg  <= alloc_tag;
    alloc_q_mshr_reg <= alloc_mshr;
  end

  // Lookup ports up to the decision stage
  wire [            2-1:0] p3_valid;
  wire [     2*SLOT_W-1:0] p3_slot;
  wire [      2*CTX_W-1:0] p3_ctx;
  wire [     2*LINE_W-1:0] p3_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reissue flag is only compared with the cache's own record by the checker
  wire [            2-1:0] p3_reissue;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       2*WAYS-1:0] p3_hit;
  wire [            2-1:0] p3_pending;
  wire [     2*MSHR_W-1:0] p3_pending_mshr;
  wire [            2-1:0] p3_victim1_ok;
  wire [            6-1:0] p3_victim1;
  wire [            2-1:0] p3_victim2_ok;
  wire [            6-1:0] p3_victim2;
  wire [    2*NUM_CTX-1:0] port_busy_ctx;

  wire [      2*SET_W-1:0] state_set;
  wire [       2*WAYS-1:0] state_valid;
  wire [       2*WAYS-1:0] state_pending;
  wire [       2*WAYS-1:0] state_pin;
  wire [       2*WAYS-1:0] state_used;
  wire [2*WAYS*MSHR_W-1:0] state_mshr;

  jrt_node_cache_port u_box_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_box_valid),
      .s_slot         (s_box_slot),
      .s_ctx          (s_box_ctx),
      .s_addr         (s_box_addr),
      .s_reissue      (s_box_reissue),
      .s_way_mask     (s_ctx_way_mask),
      .s_alloc_valid  (alloc_valid),
      .s_alloc_set    (alloc_line[SET_W-1:0]),
      .s_alloc_way    (alloc_way),
      .s_alloc_tag    (alloc_tag),
      .s_alloc_q_valid(alloc_q_valid_reg),
      .s_alloc_q_set  (alloc_q_set_reg),
      .s_alloc_q_way  (alloc_q_way_reg),
      .s_alloc_q_tag  (alloc_q_tag_reg),
      .m_state_set    (state_set[0+:SET_W]),
      .s_state_valid  (state_valid[0+:WAYS]),
      .s_state_pending(state_pending[0+:WAYS]),
      .s_state_pin    (state_pin[0+:WAYS]),
      .s_state_used   (state_used[0+:WAYS]),
      .s_state_mshr   (state_mshr[0+:WAYS*MSHR_W]),
      .m_valid        (p3_valid[0]),
      .m_slot         (p3_slot[0+:SLOT_W]),
      .m_ctx          (p3_ctx[0+:CTX_W]),
      .m_line         (p3_line[0+:LINE_W]),
      .m_reissue      (p3_reissue[0]),
      .m_hit          (p3_hit[0+:WAYS]),
      .m_pending      (p3_pending[0]),
      .m_pending_mshr (p3_pending_mshr[0+:MSHR_W]),
      .m_victim1_ok   (p3_victim1_ok[0]),
      .m_victim1      (p3_victim1[0+:3]),
      .m_victim2_ok   (p3_victim2_ok[0]),
      .m_victim2      (p3_victim2[0+:3]),
      .m_busy_ctx     (port_busy_ctx[0+:NUM_CTX])
  );

  jrt_node_cache_port u_leaf_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_leaf_valid),
      .s_slot         (s_leaf_slot),
      .s_ctx          (s_leaf_ctx),
      .s_addr         (s_leaf_addr),
      .s_reissue      (s_leaf_reissue),
      .s_way_mask     (s_ctx_way_mask),
      .s_alloc_valid  (alloc_valid),
      .s_alloc_set    (alloc_line[SET_W-1:0]),
      .s_alloc_way    (alloc_way),
      .s_alloc_tag    (alloc_tag),
      .s_alloc_q_valid(alloc_q_valid_reg),
      .s_alloc_q_set  (alloc_q_set_reg),
      .s_alloc_q_way  (alloc_q_way_reg),
      .s_alloc_q_tag  (alloc_q_tag_reg),
      .m_state_set    (state_set[SET_W+:SET_W]),
      .s_state_valid  (state_valid[WAYS+:WAYS]),
      .s_state_pending(state_pending[WAYS+:WAYS]),
      .s_state_pin    (state_pin[WAYS+:WAYS]),
      .s_state_used   (state_used[WAYS+:WAYS]),
      .s_state_mshr   (state_mshr[WAYS*MSHR_W+:WAYS*MSHR_W]),
      .m_valid        (p3_valid[1]),
      .m_slot         (p3_slot[SLOT_W+:SLOT_W]),
      .m_ctx          (p3_ctx[CTX_W+:CTX_W]),
      .m_line         (p3_line[LINE_W+:LINE_W]),
      .m_reissue      (p3_reissue[1]),
      .m_hit          (p3_hit[WAYS+:WAYS]),
      .m_pending      (p3_pending[1]),
      .m_pending_mshr (p3_pending_mshr[MSHR_W+:MSHR_W]),
      .m_victim1_ok   (p3_victim1_ok[1]),
      .m_victim1      (p3_victim1[3+:3]),
      .m_victim2_ok   (p3_victim2_ok[1]),
      .m_victim2      (p3_victim2[3+:3]),
      .m_busy_ctx     (port_busy_ctx[NUM_CTX+:NUM_CTX])
  );

  // MSHRs
  wire                           free_valid;
  wire [             MSHR_W-1:0] free_id;
  wire [              CAP_W-1:0] free_now;
  wire [                    2:0] inc_valid;
  wire [           3*MSHR_W-1:0] inc_id;
  wire [              CTX_W-1:0] probe_ctx;
  wire [             LINE_W-1:0] probe_line;
  wire                           probe_hit;
  wire [             MSHR_W-1:0] probe_id;
  wire                           move_valid;
  wire [             MSHR_W-1:0] move_id;
  wire [                    2:0] dec_valid;
  wire [           3*MSHR_W-1:0] dec_id;
  wire [             MSHR_W-1:0] fill_mshr;
  wire [              SET_W-1:0] fill_set;
  wire [                    2:0] fill_way;
  wire [              CTX_W-1:0] fill_ctx;
  wire [          `JRT_SETS-1:0] fill_set_hot;
  wire [               WAYS-1:0] fill_way_hot;
  wire                           walk_done_valid;
  wire [             MSHR_W-1:0] walk_done_id;
  wire                           walk_done_error;
  wire                           release_valid;
  wire [              SET_W-1:0] release_set;
  wire [                    2:0] release_way;
  wire [      `JRT_NUM_MSHR-1:0] mshr_closed;
  wire [`JRT_NUM_MSHR*CTX_W-1:0] mshr_ctx;
  wire [      NUM_CTX*CAP_W-1:0] held;

  // Closes: a fill, or an unsent read of a resetting context
  reg  [            NUM_CTX-1:0] resetting;
  wire                           drop_valid;
  wire [             MSHR_W-1:0] drop_id;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      resetting[i] = s_ctx_state[i*CST_W+:CST_W] == `JRT_CST_RESETTING;
    end
  end

  wire              close_valid = s_fill_valid || drop_valid;
  wire [MSHR_W-1:0] close_id = s_fill_valid ? s_fill_id : drop_id;

  jrt_mshr u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_free_valid     (free_valid),
      .m_free_id        (free_id),
      .m_free_count     (m_free_mshrs),
      .m_free_now       (free_now),
      .s_alloc_valid    (alloc_valid),
      .s_alloc_id       (alloc_mshr),
      .s_alloc_ctx      (alloc_ctx),
      .s_alloc_line     (alloc_line),
      .s_alloc_way      (alloc_way),
      .s_inc_valid      (inc_valid),
      .s_inc_id         (inc_id),
      .s_probe_ctx      (probe_ctx),
      .s_probe_line     (probe_line),
      .m_probe_hit      (probe_hit),
      .m_probe_id       (probe_id),
      .s_dec_valid      (dec_valid),
      .s_dec_id         (dec_id),
      .s_next_fill      (s_next_fill),
      .s_next_fill_id   (s_next_fill_id),
      .s_fill_valid     (close_valid),
      .s_fill_id        (close_id),
      .m_fill_mshr      (fill_mshr),
      .m_fill_set       (fill_set),
      .m_fill_way       (fill_way),
      .m_fill_ctx       (fill_ctx),
      .m_fill_set_hot   (fill_set_hot),
      .m_fill_way_hot   (fill_way_hot),
      .s_walk_done_valid(walk_done_valid),
      .s_walk_done_id   (walk_done_id),
      .s_walk_done_error(walk_done_error),
      .m_release_valid  (release_valid),
      .m_release_set    (release_set),
      .m_release_way    (release_way),
      .m_closed         (mshr_closed),
      .m_ctx            (mshr_ctx),
      .m_held           (held),
      .m_rd_valid       (m_rd_valid),
      .m_rd_ready       (m_rd_ready),
      .m_rd_id          (m_rd_id),
      .m_rd_ctx         (m_rd_ctx),
      .m_rd_addr        (m_rd_addr),
      .s_rd_room        (s_rd_room),
      .s_drop_ctx       (resetting),
      .s_drop_ok        (!s_fill_valid),
      .m_drop_valid     (drop_valid),
      .m_drop_id        (drop_id)
  );

  assign m_ctx_held = held;

  // Replayed rays of the two ports
  wire [         2:0] owed;
  wire [3*MSHR_W-1:0] owed_mshr;

  // P3 decision per port
  reg  [         1:0] want_alloc;
  reg  [         1:0] wait_miss;
  reg  [         1:0] wait_way;
  reg  [         1:0] chain_hit;
  reg  [         1:0] chain_closed;
  reg  [2*MSHR_W-1:0] chain_mshr;
  reg  [         1:0] is_hit;
  reg  [         5:0] victim;
  reg  [         5:0] hit_way;
  reg  [         1:0] room;

  reg  [   SET_W-1:0] set_p;
  reg  [   TAG_W-1:0] tag_p;
  reg  [   CTX_W-1:0] ctx_p;
  reg                 late_set;
  reg                 late_match;
  reg  [    WAYS-1:0] late_way;
  reg                 victim_taken;
  reg                 victim_ok;
  reg  [   CAP_W-1:0] held_p;
  reg  [   CAP_W-1:0] cap_p;
  reg  [   CST_W-1:0] state_p;
  reg                 live;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      ctx_p = p3_ctx[i*CTX_W+:CTX_W];
      set_p = p3_line[i*LINE_W+:SET_W];
      tag_p = {ctx_p, p3_line[i*LINE_W+SET_W+:LINE_W-SET_W]};

      // Allocation made after this lookup read its line state
      late_set = alloc_q_valid_reg && alloc_q_set_reg == set_p;
      late_match = late_set && alloc_q_tag_reg == tag_p;
      late_way = late_set ? (8'd1 << alloc_q_way_reg) : {WAYS{1'b0}};
      victim_taken = late_set && alloc_q_way_reg == p3_victim1[i*3+:3];
      victim[i*3+:3] = victim_taken ? p3_victim2[i*3+:3] : p3_victim1[i*3+:3];
      victim_ok = victim_taken ? p3_victim2_ok[i] : p3_victim1_ok[i];

      // That allocation gave its way to another line, so a hit there is
      // dropped and the lookup goes on as a miss on its own line
      is_hit[i] = |(p3_hit[i*WAYS+:WAYS] & ~late_way);
      hit_way[i*3+:3] = way_index(p3_hit[i*WAYS+:WAYS]);
      chain_hit[i] = !is_hit[i] && (p3_pending[i] || late_match);
      chain_mshr[i*MSHR_W+:MSHR_W] = late_match ? alloc_q_mshr_reg :
                                                  p3_pending_mshr[i*MSHR_W+:MSHR_W];
      chain_closed[i] = mshr_closed[chain_mshr[i*MSHR_W+:MSHR_W]];

      held_p = held[ctx_p*CAP_W+:CAP_W];
      cap_p = s_ctx_cap[ctx_p*CAP_W+:CAP_W];
      room[i] = held_p < cap_p;

      // A context that is neither running nor draining starts no read
      state_p = s_ctx_state[ctx_p*CST_W+:CST_W];
      live = state_p == `JRT_CST_RUNNING || state_p == `JRT_CST_DRAINING;
      want_alloc[i] = p3_valid[i] && live && !is_hit[i] && !chain_hit[i] && room[i] &&
                      free_valid && victim_ok;
      wait_miss[i] = p3_valid[i] && live && !is_hit[i] && !chain_hit[i] &&
                     !(room[i] && free_valid && victim_ok);
      wait_way[i] = !victim_ok;
    end
  end

  // One allocation per cycle. A loser that missed the same line chains on the
  // winner's new MSHR, and a loser with another line retries from its ready list.
  reg favor_leaf_reg;
  wire grant_leaf = want_alloc[1] && (!want_alloc[0] || favor_leaf_reg);
  wire grant_box = want_alloc[0] && !grant_leaf;
  wire [1:0] grant = {grant_leaf, grant_box};
  wire same_line = p3_ctx[0+:CTX_W] == p3_ctx[CTX_W+:CTX_W] &&
                   p3_line[0+:LINE_W] == p3_line[LINE_W+:LINE_W];
  wire [1:0] join_winner = want_alloc & ~grant & {grant_box, grant_leaf} & {2{same_line}};

  always @(posedge clk) begin
    if (!rst_n) begin
      favor_leaf_reg <= 1'b0;
    end else if (&want_alloc) begin
      favor_leaf_reg <= !favor_leaf_reg;
    end
  end

  assign alloc_valid = |grant;
  assign alloc_mshr  = free_id;
  assign alloc_ctx   = grant_leaf ? p3_ctx[CTX_W+:CTX_W] : p3_ctx[0+:CTX_W];
  assign alloc_line  = grant_leaf ? p3_line[LINE_W+:LINE_W] : p3_line[0+:LINE_W];
  assign alloc_way   = grant_leaf ? victim[3+:3] : victim[0+:3];

  // Outcomes
  reg [1:0] outcome[0:1];
  reg [1:0] append;
  reg [2*LIST_W-1:0] append_list;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      append[i] = 1'b0;
      append_list[i*LIST_W+:LIST_W] = {1'b0, chain_mshr[i*MSHR_W+:MSHR_W]};
      if (is_hit[i]) begin
        outcome[i] = OUT_HIT;
      end else if (chain_hit[i]) begin
        outcome[i] = chain_closed[i] ? OUT_RETRY : OUT_CHAINED;
        append[i]  = p3_valid[i] && !chain_closed[i];
      end else if (grant[i] || join_winner[i]) begin
        outcome[i] = OUT_CHAINED;
        append[i] = 1'b1;
        append_list[i*LIST_W+:LIST_W] = {1'b0, free_id};
      end else if (wait_miss[i]) begin
        outcome[i] = OUT_WAIT;
        append[i] = 1'b1;
        append_list[i*LIST_W+:LIST_W] = {2'b10, p3_ctx[i*CTX_W+:CTX_W]};
      end else begin
        outcome[i] = OUT_RETRY;
      end
    end
  end

  // Replayed rays settle their MSHR count at their reissue
  wire [1:0] settle = p3_valid & owed[1:0];

  // P4 list appends and data reads
  reg [1:0] p4_valid_reg;
  reg [2*SLOT_W-1:0] p4_slot_reg;
  reg [3:0] p4_outcome_reg;
  reg [2*(SET_W+3)-1:0] p4_line_reg;
  reg [1:0] p4_append_reg;
  reg [2*LIST_W-1:0] p4_list_reg;
  reg [1:0] p4_way_reg;
  reg [2*LINE_W-1:0] p4_wait_line_reg;
  reg [2*CTX_W-1:0] p4_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg  <= 2'b00;
      p4_append_reg <= 2'b00;
    end else begin
      p4_valid_reg  <= p3_valid;
      p4_append_reg <= append & p3_valid;
    end
    p4_slot_reg      <= p3_slot;
    p4_outcome_reg   <= {outcome[1], outcome[0]};
    p4_line_reg      <= {p3_line[LINE_W+:SET_W], hit_way[3+:3], p3_line[0+:SET_W], hit_way[0+:3]};
    p4_list_reg      <= append_list;
    p4_way_reg       <= wait_way;
    p4_wait_line_reg <= p3_line;
    p4_ctx_reg       <= p3_ctx;
  end

  assign inc_valid = {
    move_valid,
    p4_append_reg[1] && !p4_list_reg[LIST_W+LIST_W-1],
    p4_append_reg[0] && !p4_list_reg[LIST_W-1]
  };
  assign inc_id = {move_id, p4_list_reg[LIST_W+:MSHR_W], p4_list_reg[0+:MSHR_W]};

  // A fill for a context that is being reset installs nothing, and its rays
  // go back to the scheduler owing nothing, which aborts them
  wire fill_discard = close_valid && resetting[fill_ctx];

  // Only a fill writes data, so the drop's context lookup stays off the write enables
  wire fill_good = s_fill_valid && !s_fill_error && !resetting[fill_ctx];

  // Data copies
  wire fill_install;
  wire [DATA_W-1:0] rdata_box;
  wire [DATA_W-1:0] rdata_leaf;

  jrt_ram_1r1w #(
      .DEPTH (`JRT_SETS * WAYS),
      .WIDTH (DATA_W),
      .ADDR_W(SET_W + 3)
  ) u_box_data (
      .clk    (clk),
      .s_we   (fill_install),
      .s_waddr({fill_set, fill_way}),
      .s_wdata(s_fill_data),
      .s_re   (p4_valid_reg[0] && p4_outcome_reg[1:0] == OUT_HIT),
      .s_raddr(p4_line_reg[0+:SET_W+3]),
      .m_rdata(rdata_box)
  );

  jrt_ram_1r1w #(
      .DEPTH (`JRT_SETS * WAYS),
      .WIDTH (DATA_W),
      .ADDR_W(SET_W + 3)
  ) u_leaf_data (
      .clk    (clk),
      .s_we   (fill_install),
      .s_waddr({fill_set, fill_way}),
      .s_wdata(s_fill_data),
      .s_re   (p4_valid_reg[1] && p4_outcome_reg[3:2] == OUT_HIT),
      .s_raddr(p4_line_reg[SET_W+3+:SET_W+3]),
      .m_rdata(rdata_leaf)
  );

  // P5 results
  reg [1:0] p5_valid_reg;
  reg [2*SLOT_W-1:0] p5_slot_reg;
  reg [3:0] p5_outcome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p5_valid_reg <= 2'b00;
    end else begin
      p5_valid_reg <= p4_valid_reg;
    end
    p5_slot_reg    <= p4_slot_reg;
    p5_outcome_reg <= p4_outcome_reg;
  end

  assign m_box_valid    = p5_valid_reg[0];
  assign m_box_slot     = p5_slot_reg[0+:SLOT_W];
  assign m_box_outcome  = p5_outcome_reg[1:0];
  assign m_box_data     = rdata_box;
  assign m_leaf_valid   = p5_valid_reg[1];
  assign m_leaf_slot    = p5_slot_reg[SLOT_W+:SLOT_W];
  assign m_leaf_outcome = p5_outcome_reg[3:2];
  assign m_leaf_data    = rdata_leaf;

  // Line state
  jrt_node_cache_lines u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_read_set     (state_set),
      .m_read_valid   (state_valid),
      .m_read_pending (state_pending),
      .m_read_pin     (state_pin),
      .m_read_used    (state_used),
      .m_read_mshr    (state_mshr),
      .s_alloc_valid  (alloc_valid),
      .s_alloc_set    (alloc_line[SET_W-1:0]),
      .s_alloc_way    (alloc_way),
      .s_alloc_mshr   (alloc_mshr),
      .s_alloc_ctx    (alloc_ctx),
      .s_fill_valid   (close_valid),
      .s_fill_set_hot (fill_set_hot),
      .s_fill_way_hot (fill_way_hot),
      .s_fill_mshr    (fill_mshr),
      .s_fill_good    (fill_good),
      .m_fill_install (fill_install),
      .s_release_valid(release_valid),
      .s_release_set  (release_set),
      .s_release_way  (release_way),
      .s_touch_valid  (p3_valid & is_hit),
      .s_touch_set    ({p3_line[LINE_W+:SET_W], p3_line[0+:SET_W]}),
      .s_touch_way    (hit_way),
      .s_sweep_req    (s_sweep_req),
      .m_sweep_done   (m_sweep_done)
  );

  // Resources the miss waiters watch. Only a released pin or a new mask can
  // give a context a way, and only contexts that had a ray find no way since
  // their list was last emptied care.
  // A released way goes to one such context, in turn, so that one release
  // never wakes several contexts for one way.
  reg [NUM_CTX-1:0] wait_global_reg;
  reg [NUM_CTX*WAYS-1:0] mask_reg;
  reg [NUM_CTX-1:0] way_turn_reg;
  reg [NUM_CTX-1:0] way_waiter;
  reg [NUM_CTX-1:0] way_cand;
  reg [NUM_CTX-1:0] mask_changed;
  reg [NUM_CTX-1:0] stopped;
  reg [WAYS-1:0] mask_c;
  reg [CST_W-1:0] state_c;
  reg release_q_valid_reg;
  reg [2:0] release_q_way_reg;
  wire [NUM_CTX-1:0] wait_busy;
  wire [NUM_CTX-1:0] wait_emptied;

  // The release is taken one cycle late, because a ray deciding in the
  // release cycle read its line state before the release was visible
  always @(*) begin
    way_waiter = wait_global_reg;
    for (i = 0; i < 2; i = i + 1) begin
      if (p4_append_reg[i] && p4_list_reg[i*LIST_W+LIST_W-1] && p4_way_reg[i]) begin
        way_waiter = way_waiter | (CTX_ONE << p4_ctx_reg[i*CTX_W+:CTX_W]);
      end
      if (wait_miss[i] && wait_way[i]) begin
        way_waiter = way_waiter | (CTX_ONE << p3_ctx[i*CTX_W+:CTX_W]);
      end
    end
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      state_c = s_ctx_state[i*CST_W+:CST_W];
      stopped[i] = state_c != `JRT_CST_RUNNING && state_c != `JRT_CST_DRAINING;
      mask_c = s_ctx_way_mask[i*WAYS+:WAYS];
      way_cand[i] = release_q_valid_reg && way_waiter[i] && mask_c[release_q_way_reg];
      mask_changed[i] = way_waiter[i] && mask_reg[i*WAYS+:WAYS] != mask_c;
    end
  end

  wire [NUM_CTX-1:0] way_after = way_cand & ~ctx_at_or_below(way_turn_reg);
  wire [NUM_CTX-1:0] way_pick = ctx_lowest_bit((|way_after) ? way_after : way_cand);
  wire [NUM_CTX-1:0] way_freed = way_pick | mask_changed;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_global_reg <= {NUM_CTX{1'b0}};
    end else begin
      wait_global_reg <= wait_global_reg & ~wait_emptied;
      for (i = 0; i < 2; i = i + 1) begin
        if (p4_append_reg[i] && p4_list_reg[i*LIST_W+LIST_W-1] && p4_way_reg[i]) begin
          wait_global_reg[p4_ctx_reg[i*CTX_W+:CTX_W]] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      way_turn_reg        <= CTX_ONE;
      release_q_valid_reg <= 1'b0;
    end else begin
      release_q_valid_reg <= release_valid;
      if (|way_cand) begin
        way_turn_reg <= way_pick;
      end
    end
    mask_reg          <= s_ctx_way_mask;
    release_q_way_reg <= release_way;
  end

  // Ray lists and the chain walker
  jrt_node_cache_lists u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_append_valid   (p4_append_reg),
      .s_append_list    (p4_list_reg),
      .s_append_slot    (p4_slot_reg),
      .s_append_leaf    (2'b10),
      .s_append_way     (p4_way_reg),
      .s_append_line    (p4_wait_line_reg),
      .s_close_valid    (close_valid),
      .s_close_id       (close_id),
      .s_close_error    (s_fill_error),
      .s_close_discard  (fill_discard),
      .s_ctx_held       (held),
      .s_ctx_cap        (s_ctx_cap),
      .s_free_now       (free_now),
      .s_stopped        (stopped),
      .s_way_freed      (way_freed),
      .s_alloc_valid    (alloc_valid),
      .s_alloc_ctx      (alloc_ctx),
      .s_mshr_ctx       (mshr_ctx),
      .s_mshr_closed    (mshr_closed),
      .m_probe_ctx      (probe_ctx),
      .m_probe_line     (probe_line),
      .s_probe_hit      (probe_hit),
      .s_probe_id       (probe_id),
      .m_inc_valid      (move_valid),
      .m_inc_id         (move_id),
      .s_owed_valid     ({s_abort_valid, p3_valid}),
      .s_owed_slot      ({s_abort_slot, p3_slot}),
      .m_owed           (owed),
      .m_owed_mshr      (owed_mshr),
      .s_settle_valid   (dec_valid),
      .s_settle_slot    ({s_abort_slot, p3_slot}),
      .m_walk_done_valid(walk_done_valid),
      .m_walk_done_id   (walk_done_id),
      .m_walk_done_error(walk_done_error),
      .m_replay_valid   (m_replay_valid),
      .m_replay_ready   (m_replay_ready),
      .m_replay_slot    (m_replay_slot),
      .m_replay_ctx     (m_replay_ctx),
      .m_replay_leaf    (m_replay_leaf),
      .m_replay_chained (m_replay_chained),
      .m_fail_valid     (m_fail_valid),
      .m_fail_ready     (m_fail_ready),
      .m_fail_slot      (m_fail_slot),
      .m_fail_ctx       (m_fail_ctx),
      .m_wait_emptied   (wait_emptied),
      .m_wait_busy      (wait_busy)
  );

  // Aborted replayed rays settle their MSHR count as well
  assign dec_valid = {s_abort_valid && owed[2], settle};
  assign dec_id    = owed_mshr;

  // Quiescence per context
  reg [NUM_CTX-1:0] late_busy;

  always @(*) begin
    late_busy = {NUM_CTX{1'b0}};
    for (i = 0; i < 2; i = i + 1) begin
      if (p3_valid[i]) begin
        late_busy = late_busy | (CTX_ONE << p3_ctx[i*CTX_W+:CTX_W]);
      end
      if (p4_append_reg[i]) begin
        late_busy = late_busy | (CTX_ONE << p4_ctx_reg[i*CTX_W+:CTX_W]);
      end
    end
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      late_busy[i] = late_busy[i] || held[i*CAP_W+:CAP_W] != {CAP_W{1'b0}};
    end
  end

  assign m_ctx_quiet = ~(late_busy | wait_busy | port_busy_ctx[0+:NUM_CTX] |
                         port_busy_ctx[NUM_CTX+:NUM_CTX]);

  // Lowest set bit of a context vector
  function automatic [NUM_CTX-1:0] ctx_lowest_bit;
    input [NUM_CTX-1:0] vector;
    reg [NUM_CTX-1:0] below;
    integer step;
    begin
      below = vector;
      for (step = 1; step < NUM_CTX; step = step * 2) begin
        below = below | (below << step);
      end
      ctx_lowest_bit = vector & ~(below << 1);
    end
  endfunction

  // Contexts at and below a one-hot position
  function automatic [NUM_CTX-1:0] ctx_at_or_below;
    input [NUM_CTX-1:0] onehot;
    reg [NUM_CTX-1:0] spread;
    integer step;
    begin
      spread = onehot;
      for (step = 1; step < NUM_CTX; step = step * 2) begin
        spread = spread | (spread >> step);
      end
      ctx_at_or_below = spread;
    end
  endfunction

  function [2:0] way_index;
    input [WAYS-1:0] onehot;
    integer k;
    begin
      way_index = 3'd0;
      for (k = 0; k < WAYS; k = k + 1) begin
        if (onehot[k]) begin
          way_index = way_index | k[2:0];
        end
      end
    end
  endfunction

endmodule
