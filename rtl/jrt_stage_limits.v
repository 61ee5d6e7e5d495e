// Staging block limits of every context. Each context's share is
// floor(24 * e / W) + 1 blocks, and the blocks that the shares leave idle are
// lent by an exact weighted partition, floor(idle * e / W) each and the rest
// one block each to the largest remainders. The weights are admission's
// effective weights, so a lowered weight comes down here only as fast as the
// context's slots are released. The figures are worked out in a round of 21
// cycles by bit-serial dividers from a snapshot of the weights, and the whole
// set is published at once at the end of the round.
`include "jrt_defs.vh"

module jrt_stage_limits (
    input clk,
    input rst_n,

    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_effective,
    input [              `JRT_NUM_CTX-1:0] s_running,
    input [ `JRT_NUM_CTX*`JRT_STAGE_W-1:0] s_held,

    // Own limit and part of the pool per context
    output [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] m_limit,
    output [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] m_part,
    output                                 m_settled
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam WEIGHT_W = `JRT_WEIGHT_W;
  localparam BLK_W = `JRT_STAGE_W;
  localparam SUM_W = 8;
  localparam NUM_W = 10;
  localparam SHIFT_W = SUM_W + 6;
  localparam QUOT_W = 6;
  localparam [BLK_W:0] POOL = `JRT_STAGE_BLOCKS;
  localparam [4:0] SHARE = `JRT_STAGE_SHARE;

  localparam [4:0] STEP_SNAP = 5'd0;
  localparam [4:0] STEP_SUM = 5'd1;
  localparam [4:0] STEP_SHARE_LOAD = 5'd2;
  localparam [4:0] STEP_SHARE_DONE = 5'd9;
  localparam [4:0] STEP_IDLE = 5'd10;
  localparam [4:0] STEP_LOAN_LOAD = 5'd11;
  localparam [4:0] STEP_LOAN_DONE = 5'd18;
  localparam [4:0] STEP_PART = 5'd19;
  localparam [4:0] STEP_PUBLISH = 5'd20;
  localparam [2:0] HOLD_CYCLES = 3'd4;

  integer i;
  integer j;

  reg [WEIGHT_W-1:0] weight[0:NUM_CTX-1];
  reg [BLK_W-1:0] held[0:NUM_CTX-1];

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      weight[i] = s_effective[i*WEIGHT_W+:WEIGHT_W];
      held[i]   = s_held[i*BLK_W+:BLK_W];
    end
  end

  // Published figures
  reg [BLK_W-1:0] limit_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] part_reg[0:NUM_CTX-1];
  reg [WEIGHT_W-1:0] limit_weight_reg[0:NUM_CTX-1];

  // Effective weights. A context stays in W while it runs or holds a block.
  // A raised weight, or any weight of a context that holds no block, counts
  // at once. A lowered one counts only once the context's blocks fit under
  // the limit published for the new weight, so the other contexts' parts
  // grow no faster than its blocks leave.
  reg [WEIGHT_W-1:0] effective_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] counted;
  reg [WEIGHT_W-1:0] entry_weight[0:NUM_CTX-1];
  reg [WEIGHT_W-1:0] own_weight[0:NUM_CTX-1];

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      counted[i] = s_running[i] || held[i] != {BLK_W{1'b0}};
      entry_weight[i] = counted[i] ? effective_reg[i] : {WEIGHT_W{1'b0}};
      own_weight[i] = !s_running[i] ? {WEIGHT_W{1'b0}} :
          (weight[i] < effective_reg[i]) ? weight[i] : effective_reg[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        effective_reg[i] <= {WEIGHT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if (held[i] == {BLK_W{1'b0}} || weight[i] >= effective_reg[i]) begin
          effective_reg[i] <= weight[i];
        end else if (limit_weight_reg[i] == weight[i] && held[i] <= limit_reg[i]) begin
          effective_reg[i] <= weight[i];
        end
      end
    end
  end

  // Round sequence
  reg [4:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_SNAP;
    end else if (step_reg == STEP_PUBLISH) begin
      step_reg <= STEP_SNAP;
    end else begin
      step_reg <= step_reg + 5'd1;
    end
  end

  // Snapshot and weight sum
  reg [WEIGHT_W-1:0] entry_snap_reg[0:NUM_CTX-1];
  reg [WEIGHT_W-1:0] own_snap_reg[0:NUM_CTX-1];
  reg [SUM_W-1:0] weight_sum_reg;
  reg [SUM_W-1:0] weight_sum;

  always @(*) begin
    weight_sum = {SUM_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      weight_sum = weight_sum + {{(SUM_W - WEIGHT_W) {1'b0}}, entry_snap_reg[i]};
    end
  end

  // Dividers, two per context (entry and own weight), one quotient bit per
  // cycle from bit 5 down. Every quotient here is at most 39.
  reg [NUM_W-1:0] entry_rem_reg[0:NUM_CTX-1];
  reg [NUM_W-1:0] own_rem_reg[0:NUM_CTX-1];
  reg [QUOT_W-1:0] entry_quot_reg[0:NUM_CTX-1];
  reg [QUOT_W-1:0] own_quot_reg[0:NUM_CTX-1];
  reg [2:0] bit_reg;
  reg [SHIFT_W-1:0] divisor;
  reg [BLK_W-1:0] idle_reg;

  always @(*) begin
    divisor = {{(SHIFT_W - SUM_W) {1'b0}}, weight_sum_reg} << bit_reg;
  end

  // Shares, then loans
  reg [BLK_W-1:0] entry_share_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] own_share_reg  [0:NUM_CTX-1];
  reg [BLK_W+3:0] share_sum;
  reg [BLK_W+3:0] floor_sum;

  always @(*) begin
    share_sum = {(BLK_W + 4) {1'b0}};
    floor_sum = {(BLK_W + 4) {1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      share_sum = share_sum + {4'd0, entry_share_reg[i]};
      floor_sum = floor_sum + {4'd0, entry_quot_reg[i]};
    end
  end

  always @(posedge clk) begin
    case (step_reg)
      STEP_SNAP: begin
        for (i = 0; i < NUM_CTX; i = i + 1) begin
          entry_snap_reg[i] <= entry_weight[i];
          own_snap_reg[i]   <= own_weight[i];
        end
      end
      STEP_SUM:  weight_sum_reg <= weight_sum;
      STEP_SHARE_LOAD, STEP_LOAN_LOAD: begin
        bit_reg <= 3'd5;
        for (i = 0; i < NUM_CTX; i = i + 1) begin
          entry_rem_reg[i]  <= (step_reg == STEP_SHARE_LOAD ? {5'd0, SHARE} : {4'd0, idle_reg}) *
              {{(NUM_W - WEIGHT_W) {1'b0}}, entry_snap_reg[i]};
          own_rem_reg[i]    <= (step_reg == STEP_SHARE_LOAD ? {5'd0, SHARE} : {4'd0, idle_reg}) *
              {{(NUM_W - WEIGHT_W) {1'b0}}, own_snap_reg[i]};
          entry_quot_reg[i] <= {QUOT_W{1'b0}};
          own_quot_reg[i] <= {QUOT_W{1'b0}};
        end
      end
      STEP_SHARE_DONE: begin
        for (i = 0; i < NUM_CTX; i = i + 1) begin
          entry_share_reg[i] <= entry_snap_reg[i] == {WEIGHT_W{1'b0}} ? {BLK_W{1'b0}} :
              entry_quot_reg[i] + 1'b1;
          own_share_reg[i] <= own_snap_reg[i] == {WEIGHT_W{1'b0}} ? {BLK_W{1'b0}} :
              own_quot_reg[i] + 1'b1;
        end
      end
      STEP_IDLE: idle_reg <= POOL[BLK_W-1:0] - share_sum[BLK_W-1:0];
      STEP_LOAN_DONE, STEP_PART, STEP_PUBLISH: begin
      end
      default: begin
        bit_reg <= bit_reg - 3'd1;
        for (i = 0; i < NUM_CTX; i = i + 1) begin
          if ({{(SHIFT_W - NUM_W) {1'b0}}, entry_rem_reg[i]} >= divisor) begin
            entry_rem_reg[i] <= entry_rem_reg[i] - divisor[NUM_W-1:0];
            entry_quot_reg[i][bit_reg] <= 1'b1;
          end
          if ({{(SHIFT_W - NUM_W) {1'b0}}, own_rem_reg[i]} >= divisor) begin
            own_rem_reg[i] <= own_rem_reg[i] - divisor[NUM_W-1:0];
            own_quot_reg[i][bit_reg] <= 1'b1;
          end
        end
      end
    endcase
  end

  // Largest remainders. Context c ranks behind every counted context with a
  // larger remainder, or an equal one and a lower number, and the first
  // idle - sum(floors) contexts in rank get one more block. The remainders
  // sum to that count times W, so only nonzero remainders ever get one.
  reg [NUM_CTX-1:0] ahead_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] extra_reg;
  reg [4:0] rank;
  reg [BLK_W-1:0] loan;
  reg [BLK_W-1:0] part;
  reg [BLK_W-1:0] limit;
  reg [BLK_W-1:0] part_next_reg[0:NUM_CTX-1];
  reg [BLK_W-1:0] limit_next_reg[0:NUM_CTX-1];
  reg changed;

  always @(posedge clk) begin
    if (step_reg == STEP_LOAN_DONE) begin
      extra_reg <= idle_reg - floor_sum[BLK_W-1:0];
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        for (j = 0; j < NUM_CTX; j = j + 1) begin
          ahead_reg[i][j] <= entry_snap_reg[j] != {WEIGHT_W{1'b0}} && j != i &&
              (entry_rem_reg[j] > entry_rem_reg[i] ||
               (entry_rem_reg[j] == entry_rem_reg[i] && j < i));
        end
      end
    end
  end

  reg [BLK_W-1:0] part_next [0:NUM_CTX-1];
  reg [BLK_W-1:0] limit_next[0:NUM_CTX-1];

  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      rank = 5'd0;
      for (j = 0; j < NUM_CTX; j = j + 1) begin
        rank = rank + {4'd0, ahead_reg[i][j]};
      end
      loan = entry_quot_reg[i] + {{(BLK_W - 1) {1'b0}},
          entry_snap_reg[i] != {WEIGHT_W{1'b0}} && {1'b0, rank} < extra_reg};
      part = entry_snap_reg[i] == {WEIGHT_W{1'b0}} ? {BLK_W{1'b0}} : entry_share_reg[i] + loan;
      limit = own_snap_reg[i] == entry_snap_reg[i] ? part :
          own_snap_reg[i] == {WEIGHT_W{1'b0}} ? {BLK_W{1'b0}} : own_share_reg[i] + own_quot_reg[i];
      part_next[i] = part;
      limit_next[i] = limit;
    end
  end

  always @(posedge clk) begin
    if (step_reg == STEP_PART) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        part_next_reg[i]  <= part_next[i];
        limit_next_reg[i] <= limit_next[i];
      end
    end
  end

  always @(*) begin
    changed = 1'b0;
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      changed = changed || part_next_reg[i] != part_reg[i] || limit_next_reg[i] != limit_reg[i];
    end
  end

  // A new set is published whole. Reservations picked on the old limits
  // reach the counts up to three cycles later, so the parts are trusted only
  // after that.
  reg [2:0] hold_reg;
  reg settled_reg;
  reg over;

  always @(*) begin
    over = 1'b0;
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      over = over || held[i] > part_reg[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        limit_reg[i]        <= {BLK_W{1'b0}};
        part_reg[i]         <= {BLK_W{1'b0}};
        limit_weight_reg[i] <= {WEIGHT_W{1'b0}};
      end
      hold_reg    <= HOLD_CYCLES;
      settled_reg <= 1'b0;
    end else begin
      if (step_reg == STEP_PUBLISH) begin
        for (i = 0; i < NUM_CTX; i = i + 1) begin
          limit_reg[i]        <= limit_next_reg[i];
          part_reg[i]         <= part_next_reg[i];
          limit_weight_reg[i] <= own_snap_reg[i];
        end
      end
      if (step_reg == STEP_PUBLISH && changed) begin
        hold_reg <= HOLD_CYCLES;
      end else if (hold_reg != 3'd0) begin
        hold_reg <= hold_reg - 3'd1;
      end
      settled_reg <= hold_reg == 3'd0 && !over && !(step_reg == STEP_PUBLISH && changed);
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_out
      assign m_limit[g*BLK_W+:BLK_W] = limit_reg[g];
      assign m_part[g*BLK_W+:BLK_W]  = part_reg[g];
    end
  endgenerate

  assign m_settled = settled_reg;

endmodule
