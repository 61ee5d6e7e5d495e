// Spill and fill traffic of the traversal stack. Spilled blocks wait in a
// shared pool of staging blocks until the AXI master takes them, by weighted
// rotation over contexts and in staging order within a context. A context may
// reserve a block below its limit, its weighted share of the pool and its part
// of the blocks the shares leave idle, which jrt_stage_limits works out. Each
// slot counts its writes awaiting a response and a fill is issued only when
// that count is zero, so a fill never overtakes its own spill. A fill tracker
// is taken in the cycle the AXI master accepts the read, and the trackers keep
// the returned blocks until the stack has written them into the ring.
`include "jrt_defs.vh"

module jrt_spill (
    input clk,
    input rst_n,

    // Context configuration and AXI room
    input [   `JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,
    input [  `JRT_NUM_CTX*`JRT_ADDR_W-1:0] s_ctx_spill,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_ctx_weight,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_ctx_effective,
    input [              `JRT_NUM_CTX-1:0] s_ctx_room,
    input [              `JRT_NUM_CTX-1:0] s_ctx_wroom,

    // Slot allocation
    input                   s_init_valid,
    input [`JRT_SLOT_W-1:0] s_init_slot,
    input [ `JRT_CTX_W-1:0] s_init_ctx,

    // Assembled block of a spilling push
    input                   s_spill_valid,
    input [`JRT_SLOT_W-1:0] s_spill_slot,
    input [            4:0] s_spill_block,
    input [`JRT_LINE_W-1:0] s_spill_data,

    // Ray whose pop found the ring empty with blocks left
    input                   s_fill_valid,
    input [`JRT_SLOT_W-1:0] s_fill_slot,

    // Spilled block count of the slot being decided
    output [`JRT_SLOT_W-1:0] m_look_slot,
    input  [            4:0] s_look_blocks,

    // Returned blocks toward the ring, each held by its tracker until written
    output                                     m_land_new,
    output [                              2:0] m_land_trk,
    output [`JRT_NUM_FILL_TRK*`JRT_SLOT_W-1:0] m_land_slots,
    output [`JRT_NUM_FILL_TRK*`JRT_LINE_W-1:0] m_land_data,
    input                                      s_land_done,
    input  [                              2:0] s_land_trk,

    // Ray ended by a fill
    output reg                     m_end_valid,
    output reg [  `JRT_SLOT_W-1:0] m_end_slot,
    output reg [`JRT_STATUS_W-1:0] m_end_status,

    // Staging rule of box issue
    output [`JRT_NUM_CTX-1:0] m_deep_ok,
    output [`JRT_NUM_CTX-1:0] m_deep_ok2,
    input                     s_reserve_valid,
    input  [ `JRT_SLOT_W-1:0] s_reserve_slot,
    input                     s_release_valid,
    input  [ `JRT_SLOT_W-1:0] s_release_slot,

    // Outstanding spill writes
    output [           `JRT_NUM_SLOTS-1:0] m_spill_busy,
    output [             `JRT_NUM_CTX-1:0] m_ctx_staged,
    output [             `JRT_NUM_CTX-1:0] m_ctx_capped,
    output [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] m_ctx_blocks,
    output [  `JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_spills,
    output [  `JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_fills,

    // AXI master: stack fills
    output                   m_frd_valid,
    input                    m_frd_ready,
    output [            2:0] m_frd_id,
    output [ `JRT_CTX_W-1:0] m_frd_ctx,
    output [`JRT_ADDR_W-1:0] m_frd_addr,
    input                    s_sfill_valid,
    input  [            2:0] s_sfill_id,
    input  [`JRT_LINE_W-1:0] s_sfill_data,
    input                    s_sfill_error,

    // AXI master: spill writes
    output                   m_wr_valid,
    input                    m_wr_ready,
    output [`JRT_SLOT_W-1:0] m_wr_slot,
    output [ `JRT_CTX_W-1:0] m_wr_ctx,
    output [`JRT_ADDR_W-1:0] m_wr_addr,
    output [`JRT_LINE_W-1:0] m_wr_data,
    input                    s_wresp_valid,
    input  [`JRT_SLOT_W-1:0] s_wresp_slot,
    input                    s_wresp_error
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam CAP_W = `JRT_CAP_W;
  localparam CST_W = `JRT_CST_W;
  localparam ADDR_W = `JRT_ADDR_W;
  localparam LINE_W = `JRT_LINE_W;
  localparam WEIGHT_W = `JRT_WEIGHT_W;
  localparam COUNT_W = 6;
  localparam NUM_TRK = `JRT_NUM_FILL_TRK;
  localparam TRK_W = 3;
  localparam NUM_BLK = `JRT_STAGE_BLOCKS;
  localparam BLK_W = `JRT_STAGE_W;
  localparam BASE_W = ADDR_W - 11;
  localparam ROW_W = ADDR_W - 6;

  localparam [1:0] TRK_FREE = 2'd0;
  localparam [1:0] TRK_READ = 2'd2;
  localparam [1:0] TRK_DATA = 2'd3;

  localparam [BLK_W:0] POOL_LIMIT = NUM_BLK + 1;

  integer i;
  integer j;

  // Contexts that may still traverse
  reg [NUM_CTX-1:0] running;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      running[i] = s_ctx_state[i*CST_W+:CST_W] == `JRT_CST_RUNNING ||
                   s_ctx_state[i*CST_W+:CST_W] == `JRT_CST_DRAINING;
    end
  end

  // Per-slot state
  reg [CTX_W-1:0] ctx_reg[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] failed_reg;
  reg [NUM_SLOTS-1:0] wait_reg;
  reg [NUM_SLOTS-1:0] reserved_reg;
  reg [NUM_SLOTS-1:0] busy;

  always @(*) begin
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      busy[i] = count_reg[i] != {COUNT_W{1'b0}};
    end
  end

  assign m_spill_busy = busy;

  // Block address: the spill base is 2 KiB aligned, so the slot adds above bit 11
  function automatic [ROW_W-1:0] block_row;
    input [BASE_W-1:0] base;
    input [SLOT_W-1:0] slot;
    input [4:0] block;
    begin
      block_row = {base + {{(BASE_W - SLOT_W) {1'b0}}, slot}, block};
    end
  endfunction

  // Staging pool, and the blocks held per context, reserved or staged
  reg [BLK_W-1:0] reserved_count_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] staged_count_reg[0:NUM_CTX-1];
  reg [NUM_BLK-1:0] blk_full_reg;
  reg [SLOT_W-1:0] blk_slot_reg[0:NUM_BLK-1];
  reg [CTX_W-1:0] blk_ctx_reg[0:NUM_BLK-1];
  reg [BASE_W-1:0] blk_base_reg[0:NUM_BLK-1];
  reg [4:0] blk_block_reg[0:NUM_BLK-1];

  wire [CTX_W-1:0] spill_ctx = ctx_reg[s_spill_slot];
  reg [BLK_W-1:0] spill_blk;

  always @(*) begin
    spill_blk = {BLK_W{1'b0}};
    for (i = NUM_BLK - 1; i >= 0; i = i - 1) begin
      if (!blk_full_reg[i]) begin
        spill_blk = i[BLK_W-1:0];
      end
    end
  end

  // Write offer toward the AXI master
  reg offer_valid_reg;
  reg [BLK_W-1:0] offer_blk_reg;

  wire [CTX_W-1:0] offer_ctx = blk_ctx_reg[offer_blk_reg];
  wire offer_take = offer_valid_reg && m_wr_ready;
  wire offer_drop = offer_valid_reg && !m_wr_ready &&
      (!s_ctx_wroom[offer_ctx] || !running[offer_ctx]);
  wire offer_free = !offer_valid_reg || offer_take || offer_drop;

  // Contexts with a block to offer. The offered block is still counted as
  // staged, so it is taken off its context's count here.
  reg [NUM_CTX-1:0] ctx_offers;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ctx_offers[i] = running[i] && s_ctx_wroom[i] &&
          staged_count_reg[i] > {{(BLK_W - 1) {1'b0}}, offer_valid_reg && offer_ctx == i[CTX_W-1:0]};
    end
  end

  // Weighted rotation over contexts. A context keeps the write channel for up
  // to its weight in writes while it has blocks to offer, and gives its turn
  // away as soon as it has none.
  reg [CTX_W-1:0] turn_ctx_reg;
  reg [WEIGHT_W-1:0] turn_left_reg;
  wire next_valid;
  wire [CTX_W-1:0] next_ctx;

  jrt_sched_rotate u_turn (
      .s_request(ctx_offers),
      .s_pointer(turn_ctx_reg + 1'b1),
      .m_valid  (next_valid),
      .m_index  (next_ctx)
  );

  wire stay = ctx_offers[turn_ctx_reg] && turn_left_reg != {WEIGHT_W{1'b0}};
  wire [CTX_W-1:0] pick_ctx = stay ? turn_ctx_reg : next_ctx;

  // Staging order of every context, a list through the pool from its head to
  // its tail. The offered block is always its context's head and stays on
  // the list until its write is taken, so a withdrawn offer is picked again
  // before any later block of its context.
  reg [BLK_W-1:0] ctx_head_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] ctx_tail_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] blk_link_reg[0:NUM_BLK-1];

  wire [BLK_W-1:0] offer_link = blk_link_reg[offer_blk_reg];

  // Next block of every context. A context is picked again in the cycle its
  // offer is taken, so its next block is then the one behind the offer. These
  // come from registers alone, so the context state and room inputs only
  // choose among them.
  reg [BLK_W-1:0] ctx_next_blk[0:NUM_CTX-1];

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ctx_next_blk[i] = offer_valid_reg && offer_ctx == i[CTX_W-1:0] ? offer_link : ctx_head_reg[i];
    end
  end

  wire pick = offer_free && (stay || next_valid);
  wire [BLK_W-1:0] pick_blk = ctx_next_blk[pick_ctx];

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_ctx_reg  <= {CTX_W{1'b0}};
      turn_left_reg <= {WEIGHT_W{1'b0}};
    end else if (pick && stay) begin
      turn_left_reg <= turn_left_reg - 1'b1;
    end else if (pick) begin
      turn_ctx_reg  <= next_ctx;
      turn_left_reg <= s_ctx_weight[next_ctx*WEIGHT_W+:WEIGHT_W] - 1'b1;
    end
  end

  // A context that stops drops its staged blocks one per cycle from the head
  // of its list, so a reset never waits on a write that its cap may hold back.
  // The head of a context with an offer up waits one cycle, until the offer
  // is taken or withdrawn.
  reg drop_any;
  reg [CTX_W-1:0] drop_ctx;

  always @(*) begin
    drop_any = 1'b0;
    drop_ctx = {CTX_W{1'b0}};
    for (i = NUM_CTX - 1; i >= 0; i = i - 1) begin
      if (!running[i] && staged_count_reg[i] != {BLK_W{1'b0}} &&
          !(offer_valid_reg && offer_ctx == i[CTX_W-1:0])) begin
        drop_any = 1'b1;
        drop_ctx = i[CTX_W-1:0];
      end
    end
  end

  wire [ BLK_W-1:0] drop_blk = ctx_head_reg[drop_ctx];
  wire [SLOT_W-1:0] drop_slot = blk_slot_reg[drop_blk];
  wire [ BLK_W-1:0] drop_link = blk_link_reg[drop_blk];

  wire [LINE_W-1:0] stage_rdata;

  jrt_ram_1r1w #(
      .DEPTH (NUM_BLK),
      .WIDTH (LINE_W),
      .ADDR_W(BLK_W)
  ) u_stage (
      .clk    (clk),
      .s_we   (s_spill_valid),
      .s_waddr(spill_blk),
      .s_wdata(s_spill_data),
      .s_re   (pick),
      .s_raddr(pick_blk),
      .m_rdata(stage_rdata)
  );

  // The macros drive their read data only in the cycle after the read, and an
  // offer can wait many cycles for the master, so we keep the block in a
  // register from its second cycle on
  reg offer_first_reg;
  reg [LINE_W-1:0] offer_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_first_reg <= 1'b0;
    end else begin
      offer_first_reg <= pick;
    end
    if (offer_first_reg) begin
      offer_data_reg <= stage_rdata;
    end
  end

  assign m_wr_data = offer_first_reg ? stage_rdata : offer_data_reg;

  assign m_wr_valid = offer_valid_reg;
  assign m_wr_ctx = offer_ctx;
  assign m_wr_slot = blk_slot_reg[offer_blk_reg];
  assign m_wr_addr = {
    block_row(
        blk_base_reg[offer_blk_reg], blk_slot_reg[offer_blk_reg], blk_block_reg[offer_blk_reg]
    ),
    6'd0
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
    end else if (pick) begin
      offer_valid_reg <= 1'b1;
    end else if (offer_take || offer_drop) begin
      offer_valid_reg <= 1'b0;
    end
    if (pick) begin
      offer_blk_reg <= pick_blk;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_full_reg <= {NUM_BLK{1'b0}};
    end else begin
      if (offer_take) begin
        blk_full_reg[offer_blk_reg] <= 1'b0;
      end
      if (drop_any) begin
        blk_full_reg[drop_blk] <= 1'b0;
      end
      if (s_spill_valid) begin
        blk_full_reg[spill_blk] <= 1'b1;
      end
    end
    if (s_spill_valid) begin
      blk_slot_reg[spill_blk]  <= s_spill_slot;
      blk_ctx_reg[spill_blk]   <= spill_ctx;
      blk_base_reg[spill_blk]  <= s_ctx_spill[spill_ctx*ADDR_W+11+:BASE_W];
      blk_block_reg[spill_blk] <= s_spill_block;
    end
  end

  // List updates. A context loses at most its head in a cycle, by a taken
  // write or a drop, and gains at most one block at its tail.
  reg [NUM_CTX-1:0] ctx_pop;
  reg [NUM_CTX-1:0] ctx_push;
  reg [NUM_CTX-1:0] ctx_left_empty;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      ctx_pop[i] = offer_take && offer_ctx == i[CTX_W-1:0] || drop_any && drop_ctx == i[CTX_W-1:0];
      ctx_push[i] = s_spill_valid && spill_ctx == i[CTX_W-1:0];
      ctx_left_empty[i] = staged_count_reg[i] == {{(BLK_W - 1) {1'b0}}, ctx_pop[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        ctx_head_reg[i] <= {BLK_W{1'b0}};
        ctx_tail_reg[i] <= {BLK_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if (ctx_push[i] && ctx_left_empty[i]) begin
          ctx_head_reg[i] <= spill_blk;
        end else if (offer_take && offer_ctx == i[CTX_W-1:0]) begin
          ctx_head_reg[i] <= offer_link;
        end else if (drop_any && drop_ctx == i[CTX_W-1:0]) begin
          ctx_head_reg[i] <= drop_link;
        end
        if (ctx_push[i]) begin
          ctx_tail_reg[i] <= spill_blk;
        end
      end
    end
  end

  // The tail of an empty list is stale and may name another context's block
  always @(posedge clk) begin
    if (s_spill_valid && staged_count_reg[spill_ctx] != {BLK_W{1'b0}}) begin
      blk_link_reg[ctx_tail_reg[spill_ctx]] <= spill_blk;
    end
  end

  // Reservations. Box control releases a ray a cycle after its writeback,
  // never before its spill reaches the pool.
  wire [CTX_W-1:0] reserve_ctx = ctx_reg[s_reserve_slot];
  wire [CTX_W-1:0] release_ctx = ctx_reg[s_release_slot];
  wire release_hit = s_release_valid && reserved_reg[s_release_slot];

  // A reserved ray that spills turns its reservation into the staged block,
  // so its release frees nothing
  reg [NUM_SLOTS-1:0] spilled_reg;
  wire spill_claims = s_spill_valid && reserved_reg[s_spill_slot] && !spilled_reg[s_spill_slot];
  wire release_frees = release_hit && !spilled_reg[s_release_slot] &&
      !(s_spill_valid && s_spill_slot == s_release_slot);

  // Blocks held per context, reserved or staged, each counted once
  reg [BLK_W-1:0] reserved_next[0:NUM_CTX-1];
  reg [BLK_W-1:0] staged_next[0:NUM_CTX-1];
  reg [NUM_CTX*BLK_W-1:0] held_flat;
  reg [BLK_W-1:0] total_reg;
  reg [BLK_W-1:0] total_next;

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      reserved_next[i] = reserved_count_reg[i] +
          {{(BLK_W - 1) {1'b0}}, s_reserve_valid && reserve_ctx == i[CTX_W-1:0]} -
          {{(BLK_W - 1) {1'b0}}, release_frees && release_ctx == i[CTX_W-1:0]} -
          {{(BLK_W - 1) {1'b0}}, spill_claims && spill_ctx == i[CTX_W-1:0]};
      staged_next[i] = staged_count_reg[i] +
          {{(BLK_W - 1) {1'b0}}, s_spill_valid && spill_ctx == i[CTX_W-1:0]} -
          {{(BLK_W - 1) {1'b0}}, offer_take && offer_ctx == i[CTX_W-1:0]} -
          {{(BLK_W - 1) {1'b0}}, drop_any && drop_ctx == i[CTX_W-1:0]};
      held_flat[i*BLK_W+:BLK_W] = reserved_count_reg[i] + staged_count_reg[i];
    end
    total_next = total_reg + {{(BLK_W - 1) {1'b0}}, s_reserve_valid} -
        {{(BLK_W - 1) {1'b0}}, release_frees} + {{(BLK_W - 1) {1'b0}}, s_spill_valid} -
        {{(BLK_W - 1) {1'b0}}, spill_claims} - {{(BLK_W - 1) {1'b0}}, offer_take} -
        {{(BLK_W - 1) {1'b0}}, drop_any};
  end

  // Own limit of every context (its share and its part of the loans)
  wire [NUM_CTX*BLK_W-1:0] limit_flat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Parts are read by the checker
  wire [NUM_CTX*BLK_W-1:0] part_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire settled;

  jrt_stage_limits u_limits (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_effective(s_ctx_effective),
      .s_running  (running),
      .s_held     (held_flat),
      .m_limit    (limit_flat),
      .m_part     (part_flat),
      .m_settled  (settled)
  );

  // This cycle's changes move a count by -3 to +2. The compares are made on
  // the registered counts for every step from -3 to +3, and the changes only
  // select one. A context below its own limit may reserve. While the
  // published limits are new or some context holds more than its part, a
  // reservation also needs two free blocks, one for a pick already on its
  // way to box issue.
  reg [NUM_CTX-1:0] deep_ok_reg;
  reg [NUM_CTX-1:0] deep_ok_next;
  reg [NUM_CTX-1:0] deep_ok2_reg;
  reg [NUM_CTX-1:0] deep_ok2_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the wait checker, a wait on memory after a change of weights
  reg [NUM_CTX-1:0] pool_wait_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NUM_CTX-1:0] pool_wait_next;
  reg [NUM_CTX-1:0] refill_reg;
  reg [NUM_CTX-1:0] refill_next;
  reg [6:0] own_fits;
  reg [6:0] own_empty;
  reg [6:0] pool_fits;
  reg mostly_staged;
  reg [2:0] held_index;
  reg [2:0] total_index;
  reg pool_ok;

  always @(*) begin
    total_index = 3'd3 + {2'd0, s_reserve_valid} - {2'd0, release_frees} + {2'd0, s_spill_valid} -
        {2'd0, spill_claims} - {2'd0, offer_take} - {2'd0, drop_any};
    for (j = 0; j < 7; j = j + 1) begin
      pool_fits[j] = {1'b0, total_reg} + j[BLK_W:0] <= POOL_LIMIT;
    end
    pool_ok = settled || pool_fits[total_index];
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      for (j = 0; j < 7; j = j + 1) begin
        own_fits[j] = {1'b0, reserved_count_reg[i]} + {1'b0, staged_count_reg[i]} + j[BLK_W:0] <
            {1'b0, limit_flat[i*BLK_W+:BLK_W]} + 7'd3;
        own_empty[j] = {1'b0, reserved_count_reg[i]} + {1'b0, staged_count_reg[i]} + j[BLK_W:0] ==
            7'd3;
      end
      held_index = 3'd3 + {2'd0, s_reserve_valid && reserve_ctx == i[CTX_W-1:0]} -
          {2'd0, release_frees && release_ctx == i[CTX_W-1:0]} +
          {2'd0, s_spill_valid && spill_ctx == i[CTX_W-1:0]} -
          {2'd0, spill_claims && spill_ctx == i[CTX_W-1:0]} -
          {2'd0, offer_take && offer_ctx == i[CTX_W-1:0]} -
          {2'd0, drop_any && drop_ctx == i[CTX_W-1:0]};

      // A context at its limit with half of it or more staged refills only
      // once all of its blocks have left. Its deep rays then leave together
      // and share one reservation window instead of taking one each.
      mostly_staged = !own_fits[3] && staged_count_reg[i] != {BLK_W{1'b0}} &&
          {staged_count_reg[i], 1'b0} >= {1'b0, limit_flat[i*BLK_W+:BLK_W]} &&
          !(s_reserve_valid && reserve_ctx == i[CTX_W-1:0]);
      refill_next[i] = running[i] && !own_empty[held_index] && (refill_reg[i] || mostly_staged);

      deep_ok_next[i] = running[i] && own_fits[held_index] && pool_ok && !refill_next[i];
      deep_ok2_next[i] = running[i] && own_fits[held_index+3'd1] && pool_ok && !refill_next[i];
      pool_wait_next[i] = running[i] && own_fits[held_index] && !pool_ok && !refill_next[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        reserved_count_reg[i] <= {BLK_W{1'b0}};
        staged_count_reg[i]   <= {BLK_W{1'b0}};
      end
      total_reg     <= {BLK_W{1'b0}};
      refill_reg    <= {NUM_CTX{1'b0}};
      deep_ok_reg   <= {NUM_CTX{1'b0}};
      deep_ok2_reg  <= {NUM_CTX{1'b0}};
      pool_wait_reg <= {NUM_CTX{1'b0}};
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        reserved_count_reg[i] <= reserved_next[i];
        staged_count_reg[i]   <= staged_next[i];
      end
      total_reg     <= total_next;
      refill_reg    <= refill_next;
      deep_ok_reg   <= deep_ok_next;
      deep_ok2_reg  <= deep_ok2_next;
      pool_wait_reg <= pool_wait_next;
    end
  end

  assign m_deep_ok  = deep_ok_reg;
  assign m_deep_ok2 = deep_ok2_reg;

  // Outstanding spill writes per context, from staging to response or drop
  wire [CTX_W-1:0] wresp_ctx = ctx_reg[s_wresp_slot];
  reg [CAP_W-1:0] ctx_spills_reg[0:NUM_CTX-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        ctx_spills_reg[i] <= {CAP_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        ctx_spills_reg[i] <= ctx_spills_reg[i] +
                             {{(CAP_W - 1) {1'b0}}, s_spill_valid && spill_ctx == i[CTX_W-1:0]} -
                             {{(CAP_W - 1) {1'b0}}, s_wresp_valid && wresp_ctx == i[CTX_W-1:0]} -
                             {{(CAP_W - 1) {1'b0}}, drop_any && drop_ctx == i[CTX_W-1:0]};
      end
    end
  end

  // Fill pick, stage P0: a waiting ray with no spill outstanding
  reg p1_valid_reg;
  reg [SLOT_W-1:0] p1_slot_reg;
  reg [NUM_SLOTS-1:0] above_reg;
  reg fetch_valid_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;

  wire [NUM_SLOTS-1:0] p1_bit = {{(NUM_SLOTS - 1) {1'b0}}, p1_valid_reg} << p1_slot_reg;
  wire [NUM_SLOTS-1:0] fetch_bit = {{(NUM_SLOTS - 1) {1'b0}}, fetch_valid_reg} << fetch_slot_reg;
  wire [NUM_SLOTS-1:0] eligible = wait_reg & ~busy & ~p1_bit & ~fetch_bit;
  wire upper_any;
  wire [SLOT_W-1:0] upper_index;
  wire lower_any;
  wire [SLOT_W-1:0] lower_index;

  jrt_intake_pick u_upper (
      .s_bits (eligible & above_reg),
      .m_any  (upper_any),
      .m_index(upper_index)
  );

  jrt_intake_pick u_lower (
      .s_bits (eligible),
      .m_any  (lower_any),
      .m_index(lower_index)
  );

  wire [SLOT_W-1:0] p0_slot = upper_any ? upper_index : lower_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      above_reg    <= {NUM_SLOTS{1'b0}};
    end else begin
      p1_valid_reg <= lower_any;
      if (lower_any) begin
        above_reg <= ({NUM_SLOTS{1'b1}} << p0_slot) << 1;
      end
    end
    p1_slot_reg <= p0_slot;
  end

  // Fill pick, stage P1: end the ray, load the fetch register, or leave the
  // ray waiting to be picked again
  reg [1:0] trk_state_reg[0:NUM_TRK-1];
  reg [SLOT_W-1:0] trk_slot_reg[0:NUM_TRK-1];
  reg [CTX_W-1:0] trk_ctx_reg[0:NUM_TRK-1];

  wire [CTX_W-1:0] p1_ctx = ctx_reg[p1_slot_reg];
  wire p1_running = running[p1_ctx];
  wire [4:0] p1_block = s_look_blocks - 5'd1;

  assign m_look_slot = p1_slot_reg;

  reg trk_free_any;
  reg [TRK_W-1:0] trk_free_index;

  always @(*) begin
    trk_free_any   = 1'b0;
    trk_free_index = {TRK_W{1'b0}};
    for (i = NUM_TRK - 1; i >= 0; i = i - 1) begin
      if (trk_state_reg[i] == TRK_FREE) begin
        trk_free_any   = 1'b1;
        trk_free_index = i[TRK_W-1:0];
      end
    end
  end

  // Fill responses
  wire [TRK_W-1:0] ret_trk = s_sfill_id;
  wire [CTX_W-1:0] ret_ctx = trk_ctx_reg[ret_trk];
  wire ret_end = s_sfill_valid && (s_sfill_error || !running[ret_ctx]);
  wire ret_keep = s_sfill_valid && !ret_end;

  // The fetch register offers one fill at a time. It is offered only while a
  // tracker is free and its context is running and has room, and it gives
  // way at once when its context loses room or stops, so a context at its
  // cap holds neither a tracker nor the register.
  reg [CTX_W-1:0] fetch_ctx_reg;
  reg [ROW_W-1:0] fetch_row_reg;

  wire fetch_go = running[fetch_ctx_reg] && s_ctx_room[fetch_ctx_reg];
  wire frd_take = m_frd_valid && m_frd_ready;
  wire fetch_drop = fetch_valid_reg && !fetch_go;
  wire fetch_free = !fetch_valid_reg || frd_take || fetch_drop;

  assign m_frd_valid = fetch_valid_reg && fetch_go && trk_free_any;
  assign m_frd_id    = trk_free_index;
  assign m_frd_ctx   = fetch_ctx_reg;
  assign m_frd_addr  = {fetch_row_reg, 6'd0};

  // A returning fill ends its ray first, and a decision that would end a ray
  // in the same cycle is simply taken again later
  wire p1_stop = !p1_running || failed_reg[p1_slot_reg];
  wire p1_end = p1_valid_reg && p1_stop && !ret_end;
  wire p1_load = p1_valid_reg && !p1_stop && s_ctx_room[p1_ctx] && fetch_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else if (p1_load) begin
      fetch_valid_reg <= 1'b1;
    end else if (frd_take || fetch_drop) begin
      fetch_valid_reg <= 1'b0;
    end
    if (p1_load) begin
      fetch_slot_reg <= p1_slot_reg;
      fetch_ctx_reg  <= p1_ctx;
      fetch_row_reg  <= block_row(s_ctx_spill[p1_ctx*ADDR_W+11+:BASE_W], p1_slot_reg, p1_block);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_end_valid <= 1'b0;
    end else begin
      m_end_valid <= ret_end || p1_end;
    end
    if (ret_end) begin
      m_end_slot   <= trk_slot_reg[ret_trk];
      m_end_status <= s_sfill_error ? `JRT_ST_MEM_ERROR : `JRT_ST_ABORTED;
    end else begin
      m_end_slot   <= p1_slot_reg;
      m_end_status <= p1_running ? `JRT_ST_MEM_ERROR : `JRT_ST_ABORTED;
    end
  end

  // Returned blocks wait in their trackers while the stack writes them into
  // the ring, several at once, so the block of every tracker is kept in flops.
  // Entry k goes to bank (k + slot) mod 8 of the ring, so the block is stored
  // in that bank order.
  localparam ENTRY_W = `JRT_STK_ENTRY_W;
  localparam RING = `JRT_STACK_RING;
  localparam BANK_W = 3;

  reg [LINE_W-1:0] fill_data_reg[0:NUM_TRK-1];
  reg [LINE_W-1:0] ret_banks;
  reg [BANK_W-1:0] ret_entry;

  always @(*) begin
    for (i = 0; i < RING; i = i + 1) begin
      ret_entry = i[BANK_W-1:0] - trk_slot_reg[ret_trk][BANK_W-1:0];
      ret_banks[i*ENTRY_W+:ENTRY_W] = s_sfill_data[ret_entry*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (ret_keep) fill_data_reg[ret_trk] <= ret_banks;
  end

  assign m_land_new = ret_keep;
  assign m_land_trk = ret_trk;

  genvar n;

  generate
    for (n = 0; n < NUM_TRK; n = n + 1) begin : g_land
      assign m_land_slots[n*SLOT_W+:SLOT_W] = trk_slot_reg[n];
      assign m_land_data[n*LINE_W+:LINE_W]  = fill_data_reg[n];
    end
  endgenerate

  // Trackers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TRK; i = i + 1) begin
        trk_state_reg[i] <= TRK_FREE;
      end
    end else begin
      if (frd_take) begin
        trk_state_reg[trk_free_index] <= TRK_READ;
      end
      if (s_sfill_valid) begin
        trk_state_reg[ret_trk] <= ret_end ? TRK_FREE : TRK_DATA;
      end
      if (s_land_done) begin
        trk_state_reg[s_land_trk] <= TRK_FREE;
      end
    end
    if (frd_take) begin
      trk_slot_reg[trk_free_index] <= fetch_slot_reg;
      trk_ctx_reg[trk_free_index]  <= fetch_ctx_reg;
    end
  end

  // Blocks, staged blocks and fills held per context
  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_ctx
      reg [CAP_W-1:0] fills;
      integer k;

      always @(*) begin
        fills = {CAP_W{1'b0}};
        for (k = 0; k < NUM_TRK; k = k + 1) begin
          fills = fills + {{(CAP_W - 1) {1'b0}},
                           trk_state_reg[k] != TRK_FREE && trk_ctx_reg[k] == g[CTX_W-1:0]};
        end
      end
      assign m_ctx_fills[g*CAP_W+:CAP_W] = fills;
      assign m_ctx_spills[g*CAP_W+:CAP_W] = ctx_spills_reg[g];
      assign m_ctx_staged[g] = staged_count_reg[g] != {BLK_W{1'b0}};
      assign m_ctx_capped[g] = !deep_ok_reg[g] && reserved_count_reg[g] == {BLK_W{1'b0}} &&
          staged_count_reg[g] != {BLK_W{1'b0}} && !s_ctx_wroom[g];
      assign m_ctx_blocks[g*BLK_W+:BLK_W] = reserved_count_reg[g] + staged_count_reg[g];
    end
  endgenerate

  // Per-slot updates
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
        ctx_reg[i]   <= {CTX_W{1'b0}};
      end
      failed_reg   <= {NUM_SLOTS{1'b0}};
      wait_reg     <= {NUM_SLOTS{1'b0}};
      reserved_reg <= {NUM_SLOTS{1'b0}};
      spilled_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        count_reg[i] <= count_reg[i] +
            {{(COUNT_W - 1) {1'b0}}, s_spill_valid && s_spill_slot == i[SLOT_W-1:0]} -
            {{(COUNT_W - 1) {1'b0}}, s_wresp_valid && s_wresp_slot == i[SLOT_W-1:0]} -
            {{(COUNT_W - 1) {1'b0}}, drop_any && drop_slot == i[SLOT_W-1:0]};
      end
      if (s_wresp_valid && s_wresp_error) begin
        failed_reg[s_wresp_slot] <= 1'b1;
      end
      if (drop_any) begin
        failed_reg[drop_slot] <= 1'b1;
      end
      if (p1_end) begin
        wait_reg[p1_slot_reg] <= 1'b0;
      end
      if (frd_take) begin
        wait_reg[fetch_slot_reg] <= 1'b0;
      end
      if (s_fill_valid) begin
        wait_reg[s_fill_slot] <= 1'b1;
      end
      if (release_hit) begin
        reserved_reg[s_release_slot] <= 1'b0;
        spilled_reg[s_release_slot]  <= 1'b0;
      end
      if (s_spill_valid && reserved_reg[s_spill_slot]) begin
        spilled_reg[s_spill_slot] <= 1'b1;
      end
      if (s_reserve_valid) begin
        reserved_reg[s_reserve_slot] <= 1'b1;
        spilled_reg[s_reserve_slot]  <= 1'b0;
      end
      if (s_init_valid) begin
        ctx_reg[s_init_slot]    <= s_init_ctx;
        failed_reg[s_init_slot] <= 1'b0;
        wait_reg[s_init_slot]   <= 1'b0;
      end
    end
  end

endmodule
