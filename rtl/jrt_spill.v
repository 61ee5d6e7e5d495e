// Spill and fill traffic of the traversal stack. Each context has one staging
// block, which a spilling push fills and which is freed once the AXI master
// has taken the write. Each slot counts its writes awaiting a response, and a
// ray waiting for a fill is picked only when its count is zero, so a fill never
// overtakes its own spill. Eight trackers issue the fills, keep the returned
// blocks and hand them one at a time to the stack to be written into the ring.
`include "jrt_defs.vh"

module jrt_spill (
    input clk,
    input rst_n,

    // Context configuration and AXI room
    input [ `JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,
    input [`JRT_NUM_CTX*`JRT_ADDR_W-1:0] s_ctx_spill,
    input [            `JRT_NUM_CTX-1:0] s_ctx_room,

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

    // Returned block toward the ring, held until written
    output                   m_land_valid,
    output [`JRT_SLOT_W-1:0] m_land_slot,
    output [`JRT_LINE_W-1:0] m_land_data,
    input                    s_land_done,

    // Ray ended by a fill
    output reg                     m_end_valid,
    output reg [  `JRT_SLOT_W-1:0] m_end_slot,
    output reg [`JRT_STATUS_W-1:0] m_end_status,

    // Staging rule of box issue
    output [`JRT_NUM_CTX-1:0] m_deep_ok,
    input                     s_reserve_valid,
    input  [ `JRT_SLOT_W-1:0] s_reserve_slot,
    input                     s_release_valid,
    input  [ `JRT_SLOT_W-1:0] s_release_slot,

    // Outstanding spill writes
    output [`JRT_NUM_SLOTS-1:0] m_spill_busy,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_spills,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_fills,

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
  localparam COUNT_W = 6;
  localparam NUM_TRK = `JRT_NUM_FILL_TRK;
  localparam TRK_W = 3;
  localparam BASE_W = ADDR_W - 11;
  localparam ROW_W = ADDR_W - 6;

  localparam [1:0] TRK_FREE = 2'd0;
  localparam [1:0] TRK_ISSUE = 2'd1;
  localparam [1:0] TRK_READ = 2'd2;
  localparam [1:0] TRK_DATA = 2'd3;

  integer i;

  // Per-slot state
  reg [CTX_W-1:0] ctx_reg[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] failed_reg;
  reg [NUM_SLOTS-1:0] wait_reg;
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

  // Staging blocks
  reg [NUM_CTX-1:0] stage_full_reg;
  reg [SLOT_W-1:0] stage_slot_reg[0:NUM_CTX-1];
  reg [ROW_W-1:0] stage_row_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] reserved_reg;
  reg [SLOT_W-1:0] reserve_slot_reg[0:NUM_CTX-1];

  wire [CTX_W-1:0] spill_ctx = ctx_reg[s_spill_slot];
  wire [NUM_CTX-1:0] spill_ctx_bit = {{(NUM_CTX - 1) {1'b0}}, s_spill_valid} << spill_ctx;

  // A block still being assembled counts as staged
  assign m_deep_ok = ~stage_full_reg & ~reserved_reg & ~spill_ctx_bit;

  wire [CTX_W-1:0] reserve_ctx = ctx_reg[s_reserve_slot];
  wire [CTX_W-1:0] release_ctx = ctx_reg[s_release_slot];
  wire release_hit = s_release_valid && reserved_reg[release_ctx] &&
      reserve_slot_reg[release_ctx] == s_release_slot;

  // Write offer toward the AXI master
  reg offer_valid_reg;
  reg [CTX_W-1:0] offer_ctx_reg;
  reg [NUM_CTX-1:0] rotate_reg;

  wire offer_take = offer_valid_reg && m_wr_ready;
  wire offer_drop = offer_valid_reg && !m_wr_ready && !s_ctx_room[offer_ctx_reg];
  wire offer_free = !offer_valid_reg || offer_take || offer_drop;
  wire [NUM_CTX-1:0] offer_bit = {{(NUM_CTX - 1) {1'b0}}, offer_valid_reg} << offer_ctx_reg;

  // Contexts after the last pick go first
  wire [NUM_CTX-1:0] candidates = stage_full_reg & s_ctx_room & ~offer_bit;
  wire [NUM_CTX-1:0] after = candidates & ~(rotate_reg | (rotate_reg - 1'b1));
  wire [NUM_CTX-1:0] choose = (|after) ? after : candidates;
  wire [NUM_CTX-1:0] pick_bit = choose & (~choose + 1'b1);
  wire pick = offer_free && (|candidates);
  reg [CTX_W-1:0] pick_ctx;

  always @(*) begin
    pick_ctx = {CTX_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (pick_bit[i]) begin
        pick_ctx = pick_ctx | i[CTX_W-1:0];
      end
    end
  end

  jrt_ram_1r1w #(
      .DEPTH (NUM_CTX),
      .WIDTH (LINE_W),
      .ADDR_W(CTX_W)
  ) u_stage (
      .clk    (clk),
      .s_we   (s_spill_valid),
      .s_waddr(spill_ctx),
      .s_wdata(s_spill_data),
      .s_re   (pick),
      .s_raddr(pick_ctx),
      .m_rdata(m_wr_data)
  );

  assign m_wr_valid = offer_valid_reg;
  assign m_wr_ctx   = offer_ctx_reg;
  assign m_wr_slot  = stage_slot_reg[offer_ctx_reg];
  assign m_wr_addr  = {stage_row_reg[offer_ctx_reg], 6'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      rotate_reg      <= {{(NUM_CTX - 1) {1'b0}}, 1'b1};
    end else if (pick) begin
      offer_valid_reg <= 1'b1;
      rotate_reg      <= pick_bit;
    end else if (offer_take || offer_drop) begin
      offer_valid_reg <= 1'b0;
    end
    if (pick) begin
      offer_ctx_reg <= pick_ctx;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_full_reg <= {NUM_CTX{1'b0}};
      reserved_reg   <= {NUM_CTX{1'b0}};
    end else begin
      if (offer_take) begin
        stage_full_reg[offer_ctx_reg] <= 1'b0;
      end
      if (s_spill_valid) begin
        stage_full_reg[spill_ctx] <= 1'b1;
      end
      if (release_hit) begin
        reserved_reg[release_ctx] <= 1'b0;
      end
      if (s_reserve_valid) begin
        reserved_reg[reserve_ctx] <= 1'b1;
      end
    end
    if (s_spill_valid) begin
      stage_slot_reg[spill_ctx] <= s_spill_slot;
      stage_row_reg[spill_ctx] <= block_row(
          s_ctx_spill[spill_ctx*ADDR_W+11+:BASE_W], s_spill_slot, s_spill_block
      );
    end
    if (s_reserve_valid) begin
      reserve_slot_reg[reserve_ctx] <= s_reserve_slot;
    end
  end

  // Outstanding spill writes per context, from staging to response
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
                             {{(CAP_W - 1) {1'b0}}, s_wresp_valid && wresp_ctx == i[CTX_W-1:0]};
      end
    end
  end

  // Fill pick, stage P0: a waiting ray with no spill outstanding
  reg p1_valid_reg;
  reg [SLOT_W-1:0] p1_slot_reg;
  reg [NUM_SLOTS-1:0] above_reg;

  wire [NUM_SLOTS-1:0] p1_bit = {{(NUM_SLOTS - 1) {1'b0}}, p1_valid_reg} << p1_slot_reg;
  wire [NUM_SLOTS-1:0] eligible = wait_reg & ~busy & ~p1_bit;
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

  // Fill pick, stage P1: end the ray, take a tracker, or leave it waiting
  reg [1:0] trk_state_reg[0:NUM_TRK-1];
  reg [SLOT_W-1:0] trk_slot_reg[0:NUM_TRK-1];
  reg [CTX_W-1:0] trk_ctx_reg[0:NUM_TRK-1];
  reg [ROW_W-1:0] trk_row_reg[0:NUM_TRK-1];

  wire [CTX_W-1:0] p1_ctx = ctx_reg[p1_slot_reg];
  wire [CST_W-1:0] p1_state = s_ctx_state[p1_ctx*CST_W+:CST_W];
  wire p1_running = p1_state == `JRT_CST_RUNNING || p1_state == `JRT_CST_DRAINING;
  wire [4:0] p1_block = s_look_blocks - 5'd1;

  assign m_look_slot = p1_slot_reg;

  reg trk_free_any;
  reg [TRK_W-1:0] trk_free_index;
  reg ctx_issuing;

  always @(*) begin
    trk_free_any   = 1'b0;
    trk_free_index = {TRK_W{1'b0}};
    ctx_issuing    = 1'b0;
    for (i = NUM_TRK - 1; i >= 0; i = i - 1) begin
      if (trk_state_reg[i] == TRK_FREE) begin
        trk_free_any   = 1'b1;
        trk_free_index = i[TRK_W-1:0];
      end
      if (trk_state_reg[i] == TRK_ISSUE && trk_ctx_reg[i] == p1_ctx) begin
        ctx_issuing = 1'b1;
      end
    end
  end

  // Fill responses
  wire [TRK_W-1:0] ret_trk = s_sfill_id;
  wire [CTX_W-1:0] ret_ctx = trk_ctx_reg[ret_trk];
  wire [CST_W-1:0] ret_state = s_ctx_state[ret_ctx*CST_W+:CST_W];
  wire ret_running = ret_state == `JRT_CST_RUNNING || ret_state == `JRT_CST_DRAINING;
  wire ret_end = s_sfill_valid && (s_sfill_error || !ret_running);
  wire ret_keep = s_sfill_valid && !ret_end;

  // A tracker still waiting for the AXI master when its context stops is
  // never issued, because a fill goes out only for a running context
  reg stop_any;
  reg [TRK_W-1:0] stop_trk;
  reg [CST_W-1:0] trk_cst;
  reg [NUM_TRK-1:0] trk_running;

  always @(*) begin
    stop_any = 1'b0;
    stop_trk = {TRK_W{1'b0}};
    trk_cst  = {CST_W{1'b0}};
    for (i = NUM_TRK - 1; i >= 0; i = i - 1) begin
      trk_cst = s_ctx_state[trk_ctx_reg[i]*CST_W+:CST_W];
      trk_running[i] = trk_cst == `JRT_CST_RUNNING || trk_cst == `JRT_CST_DRAINING;
      if (trk_state_reg[i] == TRK_ISSUE && !trk_running[i]) begin
        stop_any = 1'b1;
        stop_trk = i[TRK_W-1:0];
      end
    end
  end

  // Ends in order: a returning fill, a stopped tracker, then a waiting ray,
  // which is simply picked again later
  wire stop_end = stop_any && !ret_end;
  wire p1_end = p1_valid_reg && (!p1_running || failed_reg[p1_slot_reg]) && !ret_end && !stop_any;
  wire p1_alloc = p1_valid_reg && p1_running && !failed_reg[p1_slot_reg] && s_ctx_room[p1_ctx] &&
      trk_free_any && !ctx_issuing;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_end_valid <= 1'b0;
    end else begin
      m_end_valid <= ret_end || stop_end || p1_end;
    end
    if (ret_end) begin
      m_end_slot   <= trk_slot_reg[ret_trk];
      m_end_status <= s_sfill_error ? `JRT_ST_MEM_ERROR : `JRT_ST_ABORTED;
    end else if (stop_any) begin
      m_end_slot   <= trk_slot_reg[stop_trk];
      m_end_status <= `JRT_ST_ABORTED;
    end else begin
      m_end_slot   <= p1_slot_reg;
      m_end_status <= p1_running ? `JRT_ST_MEM_ERROR : `JRT_ST_ABORTED;
    end
  end

  // Fill offer, any issuing tracker whose context has room
  reg offer_any;
  reg [TRK_W-1:0] offer_trk;

  always @(*) begin
    offer_any = 1'b0;
    offer_trk = {TRK_W{1'b0}};
    for (i = NUM_TRK - 1; i >= 0; i = i - 1) begin
      if (trk_state_reg[i] == TRK_ISSUE && s_ctx_room[trk_ctx_reg[i]] && trk_running[i]) begin
        offer_any = 1'b1;
        offer_trk = i[TRK_W-1:0];
      end
    end
  end

  assign m_frd_valid = offer_any;
  assign m_frd_id    = offer_trk;
  assign m_frd_ctx   = trk_ctx_reg[offer_trk];
  assign m_frd_addr  = {trk_row_reg[offer_trk], 6'd0};

  // Landing, one returned block at a time
  reg land_valid_reg;
  reg [TRK_W-1:0] land_trk_reg;
  reg land_any;
  reg [TRK_W-1:0] land_pick;

  always @(*) begin
    land_any  = 1'b0;
    land_pick = {TRK_W{1'b0}};
    for (i = NUM_TRK - 1; i >= 0; i = i - 1) begin
      if (trk_state_reg[i] == TRK_DATA) begin
        land_any  = 1'b1;
        land_pick = i[TRK_W-1:0];
      end
    end
  end

  wire land_start = !land_valid_reg && land_any;

  jrt_ram_1r1w #(
      .DEPTH (NUM_TRK),
      .WIDTH (LINE_W),
      .ADDR_W(TRK_W)
  ) u_fill_data (
      .clk    (clk),
      .s_we   (ret_keep),
      .s_waddr(ret_trk),
      .s_wdata(s_sfill_data),
      .s_re   (land_start),
      .s_raddr(land_pick),
      .m_rdata(m_land_data)
  );

  assign m_land_valid = land_valid_reg;
  assign m_land_slot  = trk_slot_reg[land_trk_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg <= 1'b0;
    end else if (land_start) begin
      land_valid_reg <= 1'b1;
    end else if (s_land_done) begin
      land_valid_reg <= 1'b0;
    end
    if (land_start) begin
      land_trk_reg <= land_pick;
    end
  end

  // Trackers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TRK; i = i + 1) begin
        trk_state_reg[i] <= TRK_FREE;
      end
    end else begin
      if (offer_any && m_frd_ready) begin
        trk_state_reg[offer_trk] <= TRK_READ;
      end
      if (s_sfill_valid) begin
        trk_state_reg[ret_trk] <= ret_end ? TRK_FREE : TRK_DATA;
      end
      if (land_valid_reg && s_land_done) begin
        trk_state_reg[land_trk_reg] <= TRK_FREE;
      end
      if (stop_end) begin
        trk_state_reg[stop_trk] <= TRK_FREE;
      end
      if (p1_alloc) begin
        trk_state_reg[trk_free_index] <= TRK_ISSUE;
      end
    end
    if (p1_alloc) begin
      trk_slot_reg[trk_free_index] <= p1_slot_reg;
      trk_ctx_reg[trk_free_index] <= p1_ctx;
      trk_row_reg[trk_free_index] <= block_row(
          s_ctx_spill[p1_ctx*ADDR_W+11+:BASE_W], p1_slot_reg, p1_block
      );
    end
  end

  // Fills held per context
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
      assign m_ctx_fills[g*CAP_W+:CAP_W]  = fills;
      assign m_ctx_spills[g*CAP_W+:CAP_W] = ctx_spills_reg[g];
    end
  endgenerate

  // Per-slot updates
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
        ctx_reg[i]   <= {CTX_W{1'b0}};
      end
      failed_reg <= {NUM_SLOTS{1'b0}};
      wait_reg   <= {NUM_SLOTS{1'b0}};
    end else begin
      if (s_spill_valid && !(s_wresp_valid && s_wresp_slot == s_spill_slot)) begin
        count_reg[s_spill_slot] <= count_reg[s_spill_slot] + 1'b1;
      end
      if (s_wresp_valid && !(s_spill_valid && s_wresp_slot == s_spill_slot)) begin
        count_reg[s_wresp_slot] <= count_reg[s_wresp_slot] - 1'b1;
      end
      if (s_wresp_valid && s_wresp_error) begin
        failed_reg[s_wresp_slot] <= 1'b1;
      end
      if (p1_end || p1_alloc) begin
        wait_reg[p1_slot_reg] <= 1'b0;
      end
      if (s_fill_valid) begin
        wait_reg[s_fill_slot] <= 1'b1;
      end
      if (s_init_valid) begin
        ctx_reg[s_init_slot]    <= s_init_ctx;
        failed_reg[s_init_slot] <= 1'b0;
        wait_reg[s_init_slot]   <= 1'b0;
      end
    end
  end

endmodule
