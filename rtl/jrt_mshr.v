// The 32 miss-status holding registers of the node cache. An MSHR is taken
// by a primary miss, sends its read, and is closed by the fill. It counts the
// rays on its chain that have not been issued again, and it is released, with
// its line's pin, once its chain has been walked and the count is zero. Each
// context's held MSHRs are counted here against its cap.
`include "jrt_defs.vh"

module jrt_mshr #(
    parameter NUM  = `JRT_NUM_MSHR,
    parameter ID_W = `JRT_MSHR_W
) (
    input clk,
    input rst_n,

    // Free MSHR for the next allocation
    output                  m_free_valid,
    output [      ID_W-1:0] m_free_id,
    output [`JRT_CAP_W-1:0] m_free_count,
    output [`JRT_CAP_W-1:0] m_free_now,

    // Allocation
    input                   s_alloc_valid,
    input [       ID_W-1:0] s_alloc_id,
    input [ `JRT_CTX_W-1:0] s_alloc_ctx,
    input [`JRT_ADDR_W-7:0] s_alloc_line,
    input [            2:0] s_alloc_way,

    // Rays joining a chain
    input [       2:0] s_inc_valid,
    input [3*ID_W-1:0] s_inc_id,

    // Open MSHR of a line, for miss waiters, registered: the answer comes a cycle later
    input  [ `JRT_CTX_W-1:0] s_probe_ctx,
    input  [`JRT_ADDR_W-7:0] s_probe_line,
    output                   m_probe_hit,
    output [       ID_W-1:0] m_probe_id,

    // Chained rays issued again or aborted
    input [       2:0] s_dec_valid,
    input [3*ID_W-1:0] s_dec_id,

    // Fill of the next cycle
    input            s_next_fill,
    input [ID_W-1:0] s_next_fill_id,

    // Fill, or a drop, closing an MSHR
    input                   s_fill_valid,
    input  [      ID_W-1:0] s_fill_id,
    output [      ID_W-1:0] m_fill_mshr,
    output [`JRT_SET_W-1:0] m_fill_set,
    output [           2:0] m_fill_way,
    output [`JRT_CTX_W-1:0] m_fill_ctx,
    output [ `JRT_SETS-1:0] m_fill_set_hot,
    output [ `JRT_WAYS-1:0] m_fill_way_hot,

    // Chain walk finished
    input            s_walk_done_valid,
    input [ID_W-1:0] s_walk_done_id,
    input            s_walk_done_error,

    // Release of an MSHR and its pin
    output                  m_release_valid,
    output [`JRT_SET_W-1:0] m_release_set,
    output [           2:0] m_release_way,

    // MSHR state for the lookups and the chain walker
    output [   NUM-1:0] m_closed,
    output [NUM*`JRT_CTX_W-1:0] m_ctx,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_held,

    // Read requests to the AXI master
    output reg                    m_rd_valid,
    input                         m_rd_ready,
    output reg [        ID_W-1:0] m_rd_id,
    output reg [  `JRT_CTX_W-1:0] m_rd_ctx,
    output reg [ `JRT_ADDR_W-1:0] m_rd_addr,
    input      [`JRT_NUM_CTX-1:0] s_rd_room,

    // Unsent reads of resetting contexts, closed without a read
    input  [`JRT_NUM_CTX-1:0] s_drop_ctx,
    input                     s_drop_ok,
    output                    m_drop_valid,
    output [        ID_W-1:0] m_drop_id
);

  localparam CTX_W = `JRT_CTX_W;
  localparam [NUM-1:0] ONE = {{(NUM - 1) {1'b0}}, 1'b1};
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CAP_W = `JRT_CAP_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam SET_W = `JRT_SET_W;
  localparam COUNT_W = `JRT_SLOT_CNT_W;
  localparam SETS = `JRT_SETS;
  localparam WAYS = `JRT_WAYS;
  localparam [SETS-1:0] SET_ONE = {{(SETS - 1) {1'b0}}, 1'b1};
  localparam [WAYS-1:0] WAY_ONE = {{(WAYS - 1) {1'b0}}, 1'b1};

  integer               i;
  integer               k;

  reg     [    NUM-1:0] busy_reg;
  reg     [    NUM-1:0] closed_reg;
  reg     [    NUM-1:0] walked_reg;
  reg     [    NUM-1:0] request_reg;
  reg     [COUNT_W-1:0] count_reg                            [    0:NUM-1];
  reg     [  CTX_W-1:0] ctx_reg                              [    0:NUM-1];
  reg     [ LINE_W-1:0] line_reg                             [    0:NUM-1];
  reg     [        2:0] way_reg                              [    0:NUM-1];
  reg     [  CAP_W-1:0] held_reg                             [0:NUM_CTX-1];
  reg     [    NUM-1:0] rotate_reg;

  // Lowest free MSHR
  wire    [    NUM-1:0] free_vector = ~busy_reg;
  wire    [    NUM-1:0] free_first = lowest_bit(free_vector);
  reg     [   ID_W-1:0] free_id;

  always @(*) begin
    free_id = {ID_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (free_first[i]) begin
        free_id = free_id | i[ID_W-1:0];
      end
    end
  end

  assign m_free_valid = |free_vector;
  assign m_free_id    = free_id;

  reg [CAP_W-1:0] free_count_reg;
  reg [CAP_W-1:0] free_count;

  always @(*) begin
    free_count = {CAP_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      free_count = free_count + {{(CAP_W - 1) {1'b0}}, free_vector[i]};
    end
  end

  assign m_free_count = free_count_reg;
  assign m_free_now   = free_count;

  // Probe of a waiting ray's line. At most one open MSHR holds a line of a context.
  // The result is registered here, so the compare has the whole cycle from the
  // walker's register, and the walker reads it in the next cycle.
  reg [ NUM-1:0] probe_match;
  reg [ID_W-1:0] probe_id;
  reg            probe_hit_reg;
  reg [ID_W-1:0] probe_id_reg;

  always @(*) begin
    probe_id = {ID_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      probe_match[i] = busy_reg[i] && !closed_reg[i] && ctx_reg[i] == s_probe_ctx &&
                       line_reg[i] == s_probe_line;
      if (probe_match[i]) begin
        probe_id = probe_id | i[ID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    probe_hit_reg <= |probe_match;
    probe_id_reg  <= probe_id;
  end

  assign m_probe_hit = probe_hit_reg;
  assign m_probe_id  = probe_id_reg;

  // Release: the lowest walked MSHR whose count is zero
  reg [ NUM-1:0] releasable;
  reg [ NUM-1:0] release_first;
  reg [ID_W-1:0] release_id;

  always @(*) begin
    for (i = 0; i < NUM; i = i + 1) begin
      releasable[i] = busy_reg[i] && walked_reg[i] && count_reg[i] == {COUNT_W{1'b0}};
    end
    release_first = lowest_bit(releasable);
    release_id = {ID_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (release_first[i]) begin
        release_id = release_id | i[ID_W-1:0];
      end
    end
  end

  wire release_valid = |releasable;

  assign m_release_valid = release_valid;
  assign m_release_set   = line_reg[release_id][SET_W-1:0];
  assign m_release_way   = way_reg[release_id];

  genvar g;
  generate
    for (g = 0; g < NUM; g = g + 1) begin : g_out
      assign m_ctx[g*CTX_W+:CTX_W] = ctx_reg[g];
    end
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_held
      assign m_held[g*CAP_W+:CAP_W] = held_reg[g];
    end
  endgenerate

  assign m_closed = closed_reg;

  // Chain count changes per MSHR
  reg [COUNT_W-1:0] delta_up  [0:NUM-1];
  reg [COUNT_W-1:0] delta_down[0:NUM-1];

  always @(*) begin
    for (i = 0; i < NUM; i = i + 1) begin
      delta_up[i]   = {COUNT_W{1'b0}};
      delta_down[i] = {COUNT_W{1'b0}};
      for (k = 0; k < 3; k = k + 1) begin
        if (s_inc_valid[k] && s_inc_id[k*ID_W+:ID_W] == i[ID_W-1:0]) begin
          delta_up[i] = delta_up[i] + 1'b1;
        end
      end
      for (k = 0; k < 3; k = k + 1) begin
        if (s_dec_valid[k] && s_dec_id[k*ID_W+:ID_W] == i[ID_W-1:0]) begin
          delta_down[i] = delta_down[i] + 1'b1;
        end
      end
    end
  end

  // Per-MSHR state

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= {NUM{1'b0}};
      closed_reg <= {NUM{1'b0}};
      walked_reg <= {NUM{1'b0}};
      for (i = 0; i < NUM; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM; i = i + 1) begin
        if (s_alloc_valid && s_alloc_id == i[ID_W-1:0]) begin
          busy_reg[i]   <= 1'b1;
          closed_reg[i] <= 1'b0;
          walked_reg[i] <= 1'b0;
          count_reg[i]  <= {COUNT_W{1'b0}};
        end else begin
          count_reg[i] <= count_reg[i] + delta_up[i] - delta_down[i];
          if (release_valid && release_id == i[ID_W-1:0]) begin
            busy_reg[i] <= 1'b0;
          end
          if (s_fill_valid && s_fill_id == i[ID_W-1:0]) begin
            closed_reg[i] <= 1'b1;
          end
          // Every ray of a failed chain has completed with MEM_ERROR
          if (s_walk_done_valid && s_walk_done_id == i[ID_W-1:0]) begin
            walked_reg[i] <= 1'b1;
            if (s_walk_done_error) begin
              count_reg[i] <= {COUNT_W{1'b0}};
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_alloc_valid) begin
      ctx_reg[s_alloc_id]  <= s_alloc_ctx;
      line_reg[s_alloc_id] <= s_alloc_line;
      way_reg[s_alloc_id]  <= s_alloc_way;
    end
  end

  // Held MSHRs per context
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        held_reg[i] <= {CAP_W{1'b0}};
      end
      free_count_reg <= {CAP_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        case ({
          s_alloc_valid && s_alloc_ctx == i[CTX_W-1:0],
          release_valid && ctx_reg[release_id] == i[CTX_W-1:0]
        })
          2'b10:   held_reg[i] <= held_reg[i] + 1'b1;
          2'b01:   held_reg[i] <= held_reg[i] - 1'b1;
          default: held_reg[i] <= held_reg[i];
        endcase
      end
      free_count_reg <= free_count;
    end
  end

  // Read requests: one offer per cycle, round robin among MSHRs whose
  // context has room. An offer that is not taken returns to the pending set,
  // so a context at its cap never blocks the others.
  reg [NUM-1:0] eligible;
  reg [NUM-1:0] doomed;
  reg [NUM-1:0] pick;
  reg [NUM-1:0] after;

  always @(*) begin
    for (i = 0; i < NUM; i = i + 1) begin
      doomed[i]   = request_reg[i] && s_drop_ctx[ctx_reg[i]];
      eligible[i] = request_reg[i] && s_rd_room[ctx_reg[i]] && !s_drop_ctx[ctx_reg[i]];
    end
    after = eligible & ~at_or_below(rotate_reg);
    pick  = lowest_bit((|after) ? after : eligible);
  end

  // A resetting context may have had its cap lowered to zero, so a read it
  // has not sent would wait forever and hold its MSHR and chained rays. Such
  // a read is dropped instead, one per cycle in a cycle without a fill, and
  // the MSHR is closed as a discarded fill.
  wire [ NUM-1:0] drop_first = lowest_bit(doomed);
  reg  [ID_W-1:0] drop_id;

  always @(*) begin
    drop_id = {ID_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (drop_first[i]) begin
        drop_id = drop_id | i[ID_W-1:0];
      end
    end
  end

  // The drop is picked a cycle before it closes, to keep the context state
  // out of the fill address path. The staged MSHR leaves the pending set and
  // goes back to it if its context has left RESETTING in between.
  reg             drop_staged_reg;
  reg  [ID_W-1:0] drop_staged_id_reg;

  wire            drop_still = s_drop_ctx[ctx_reg[drop_staged_id_reg]];
  wire            drop = drop_staged_reg && drop_still && s_drop_ok;
  wire            drop_hold = drop_staged_reg && drop_still && !s_drop_ok;
  wire            drop_return = drop_staged_reg && !drop_still;
  wire            stage = (|doomed) && !drop_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_staged_reg <= 1'b0;
    end else if (!drop_hold) begin
      drop_staged_reg <= stage;
    end
    if (stage) begin
      drop_staged_id_reg <= drop_id;
    end
  end

  assign m_drop_valid = drop;
  assign m_drop_id    = drop_staged_id_reg;

  // The line, way and context of the next close are read a cycle early, so
  // that the fill cycle starts the line state update and the data write
  // from flops. The candidate is the announced fill, else the drop that will
  // be staged. A drop newly staged is read through its one-hot pick, which
  // keeps the ID encoder off this path.
  reg  [SET_W-1:0] stage_set;
  reg  [      2:0] stage_way;
  reg  [CTX_W-1:0] stage_ctx;
  reg  [SET_W-1:0] next_set;
  reg  [      2:0] next_way;
  reg  [CTX_W-1:0] next_ctx;
  wire [ ID_W-1:0] next_id = s_next_fill ? s_next_fill_id : stage ? drop_id : drop_staged_id_reg;

  always @(*) begin
    stage_set = {SET_W{1'b0}};
    stage_way = 3'd0;
    stage_ctx = {CTX_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      stage_set = stage_set | ({SET_W{drop_first[i]}} & line_reg[i][SET_W-1:0]);
      stage_way = stage_way | ({3{drop_first[i]}} & way_reg[i]);
      stage_ctx = stage_ctx | ({CTX_W{drop_first[i]}} & ctx_reg[i]);
    end
  end

  always @(*) begin
    if (s_next_fill) begin
      next_set = line_reg[s_next_fill_id][SET_W-1:0];
      next_way = way_reg[s_next_fill_id];
      next_ctx = ctx_reg[s_next_fill_id];
    end else if (stage) begin
      next_set = stage_set;
      next_way = stage_way;
      next_ctx = stage_ctx;
    end else begin
      next_set = line_reg[drop_staged_id_reg][SET_W-1:0];
      next_way = way_reg[drop_staged_id_reg];
      next_ctx = ctx_reg[drop_staged_id_reg];
    end
  end

  reg [ ID_W-1:0] fill_mshr_reg;
  reg [SET_W-1:0] fill_set_reg;
  reg [      2:0] fill_way_reg;
  reg [CTX_W-1:0] fill_ctx_reg;
  reg [ SETS-1:0] fill_set_hot_reg;
  reg [ WAYS-1:0] fill_way_hot_reg;

  always @(posedge clk) begin
    fill_mshr_reg    <= next_id;
    fill_set_reg     <= next_set;
    fill_way_reg     <= next_way;
    fill_ctx_reg     <= next_ctx;
    fill_set_hot_reg <= SET_ONE << next_set;
    fill_way_hot_reg <= WAY_ONE << next_way;
  end

  assign m_fill_mshr    = fill_mshr_reg;
  assign m_fill_set     = fill_set_reg;
  assign m_fill_way     = fill_way_reg;
  assign m_fill_ctx     = fill_ctx_reg;
  assign m_fill_set_hot = fill_set_hot_reg;
  assign m_fill_way_hot = fill_way_hot_reg;

  reg [ID_W-1:0] pick_id;

  always @(*) begin
    pick_id = {ID_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (pick[i]) begin
        pick_id = pick_id | i[ID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= {NUM{1'b0}};
      rotate_reg  <= {{(NUM - 1) {1'b0}}, 1'b1};
      m_rd_valid  <= 1'b0;
    end else begin
      request_reg <= (request_reg & ~pick & ~(stage ? drop_first : {NUM{1'b0}})) |
                     ((m_rd_valid && !m_rd_ready) ? (ONE << m_rd_id) : {NUM{1'b0}}) |
                     (drop_return ? (ONE << drop_staged_id_reg) : {NUM{1'b0}}) |
                     (s_alloc_valid ? (ONE << s_alloc_id) : {NUM{1'b0}});
      m_rd_valid <= |pick;
      if (|pick) begin
        rotate_reg <= pick;
      end
    end
    m_rd_id   <= pick_id;
    m_rd_ctx  <= ctx_reg[pick_id];
    m_rd_addr <= {line_reg[pick_id], 6'd0};
  end



  // Lowest set bit, with a log-depth prefix OR
  function automatic [NUM-1:0] lowest_bit;
    input [NUM-1:0] vector;
    reg [NUM-1:0] below;
    integer step;
    begin
      below = vector;
      for (step = 1; step < NUM; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_bit = vector & ~(below << 1);
    end
  endfunction

  // Bits at and below a one-hot position
  function automatic [NUM-1:0] at_or_below;
    input [NUM-1:0] onehot;
    reg [NUM-1:0] spread;
    integer step;
    begin
      spread = onehot;
      for (step = 1; step < NUM; step = step * 2) begin
        spread = spread | (spread >> step);
      end
      at_or_below = spread;
    end
  endfunction

endmodule
