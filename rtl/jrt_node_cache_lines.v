// Line state of the node cache in flops: valid, pending on an MSHR, pinned,
// the owning context and a not-recently-used bit per line. Both lookup ports
// read one set each per cycle. An allocation, a fill, an MSHR release, the
// hits of both ports and one set of a context sweep can all land in one cycle.
`include "jrt_defs.vh"

module jrt_node_cache_lines (
    input clk,
    input rst_n,

    // Set reads for the two lookup ports
    input  [           2*`JRT_SET_W-1:0] s_read_set,
    output [            2*`JRT_WAYS-1:0] m_read_valid,
    output [            2*`JRT_WAYS-1:0] m_read_pending,
    output [            2*`JRT_WAYS-1:0] m_read_pin,
    output [            2*`JRT_WAYS-1:0] m_read_used,
    output [2*`JRT_WAYS*`JRT_MSHR_W-1:0] m_read_mshr,

    // Allocation
    input                   s_alloc_valid,
    input [ `JRT_SET_W-1:0] s_alloc_set,
    input [            2:0] s_alloc_way,
    input [`JRT_MSHR_W-1:0] s_alloc_mshr,
    input [ `JRT_CTX_W-1:0] s_alloc_ctx,

    // Close of an MSHR, by a fill or a drop
    input                    s_fill_valid,
    input  [  `JRT_SETS-1:0] s_fill_set_hot,
    input  [  `JRT_WAYS-1:0] s_fill_way_hot,
    input  [`JRT_MSHR_W-1:0] s_fill_mshr,
    input                    s_fill_good,
    output                   m_fill_install,

    // MSHR release
    input                  s_release_valid,
    input [`JRT_SET_W-1:0] s_release_set,
    input [           2:0] s_release_way,

    // Hits of both ports
    input [             1:0] s_touch_valid,
    input [2*`JRT_SET_W-1:0] s_touch_set,
    input [             5:0] s_touch_way,

    // Context sweeps, one context at a time
    input  [`JRT_NUM_CTX-1:0] s_sweep_req,
    output [`JRT_NUM_CTX-1:0] m_sweep_done
);

  localparam WAYS = `JRT_WAYS;
  localparam SETS = `JRT_SETS;
  localparam SET_W = `JRT_SET_W;
  localparam LINES = WAYS * SETS;
  localparam MSHR_W = `JRT_MSHR_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam [LINES-1:0] LINE_ONE = {{(LINES - 1) {1'b0}}, 1'b1};
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam [NUM_CTX-1:0] CTX_ONE = {{(NUM_CTX - 1) {1'b0}}, 1'b1};

  integer              i;
  integer              s;

  reg     [ LINES-1:0] valid_reg;
  reg     [ LINES-1:0] pending_reg;
  reg     [ LINES-1:0] pin_reg;
  reg     [ LINES-1:0] used_reg;
  reg     [MSHR_W-1:0] mshr_reg                                      [0:LINES-1];
  reg     [ CTX_W-1:0] ctx_reg                                       [0:LINES-1];

  reg     [ LINES-1:0] valid_next;
  reg     [ LINES-1:0] pending_next;
  reg     [ LINES-1:0] pin_next;
  reg     [ LINES-1:0] used_next;

  // Sweep counter
  reg                  sweep_busy_reg;
  reg     [ SET_W-1:0] sweep_set_reg;
  reg     [ CTX_W-1:0] sweep_ctx_reg;

  wire    [ SET_W+2:0] alloc_line = {s_alloc_set, s_alloc_way};
  wire    [ SET_W+2:0] release_line = {s_release_set, s_release_way};

  // Set reads
  genvar g;
  genvar h;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_read
      wire [SET_W-1:0] set = s_read_set[g*SET_W+:SET_W];
      assign m_read_valid[g*WAYS+:WAYS]   = valid_reg[set*WAYS+:WAYS];
      assign m_read_pending[g*WAYS+:WAYS] = pending_reg[set*WAYS+:WAYS];
      assign m_read_pin[g*WAYS+:WAYS]     = pin_reg[set*WAYS+:WAYS];
      assign m_read_used[g*WAYS+:WAYS]    = used_reg[set*WAYS+:WAYS];
      for (h = 0; h < WAYS; h = h + 1) begin : g_way
        assign m_read_mshr[(g*WAYS+h)*MSHR_W+:MSHR_W] = mshr_reg[{set, h[2:0]}];
      end
    end
  endgenerate

  // A fill installs only while its line is still pending on that MSHR. The
  // line is picked by AND-OR over the one-hot set, then the one-hot way, which
  // all come from flops, rather than by a 512-way binary mux. A close that is
  // not a good fill (an error, a discard or a drop) only clears the line.
  wire [ LINES-1:0] fill_hot;
  reg  [  WAYS-1:0] way_pending;
  reg  [MSHR_W-1:0] way_mshr    [0:WAYS-1];
  reg  [  WAYS-1:0] way_match;

  generate
    for (g = 0; g < SETS; g = g + 1) begin : g_fill_set
      for (h = 0; h < WAYS; h = h + 1) begin : g_fill_way
        assign fill_hot[g*WAYS+h] = s_fill_set_hot[g] && s_fill_way_hot[h];
      end
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      way_pending[i] = 1'b0;
      way_mshr[i]    = {MSHR_W{1'b0}};
      for (s = 0; s < SETS; s = s + 1) begin
        way_pending[i] = way_pending[i] | (s_fill_set_hot[s] & pending_reg[s*WAYS+i]);
        way_mshr[i]    = way_mshr[i] | ({MSHR_W{s_fill_set_hot[s]}} & mshr_reg[s*WAYS+i]);
      end
      way_match[i] = way_pending[i] && way_mshr[i] == s_fill_mshr;
    end
  end

  wire fill_pending = |(s_fill_way_hot & way_match);
  assign m_fill_install = s_fill_good && fill_pending;

  // Ways hit or allocated in this cycle
  wire [LINES-1:0] touched = (s_touch_valid[0] ? (LINE_ONE << {s_touch_set[0+:SET_W], s_touch_way[0+:3]}) :
                                                  {LINES{1'b0}}) |
                             (s_touch_valid[1] ? (LINE_ONE << {s_touch_set[SET_W+:SET_W], s_touch_way[3+:3]}) :
                                                  {LINES{1'b0}}) |
                             (s_alloc_valid ? (LINE_ONE << alloc_line) : {LINES{1'b0}});

  // Next state, later steps win

  always @(*) begin
    valid_next   = valid_reg;
    pending_next = pending_reg;
    pin_next     = pin_reg;
    used_next    = used_reg;

    for (i = 0; i < WAYS; i = i + 1) begin
      if (sweep_busy_reg && ctx_reg[{sweep_set_reg, i[2:0]}] == sweep_ctx_reg) begin
        valid_next[{sweep_set_reg, i[2:0]}] = 1'b0;
      end
    end

    if (s_fill_valid && fill_pending) begin
      pending_next = pending_next & ~fill_hot;
      valid_next   = s_fill_good ? (valid_next | fill_hot) : (valid_next & ~fill_hot);
    end

    if (s_release_valid) begin
      pin_next[release_line] = 1'b0;
    end

    if (s_alloc_valid) begin
      valid_next[alloc_line]   = 1'b0;
      pending_next[alloc_line] = 1'b1;
      pin_next[alloc_line]     = 1'b1;
    end

    // Not recently used: a set whose bits would all be set keeps only the new ones
    for (s = 0; s < SETS; s = s + 1) begin
      if (&(used_reg[s*WAYS+:WAYS] | touched[s*WAYS+:WAYS])) begin
        used_next[s*WAYS+:WAYS] = touched[s*WAYS+:WAYS];
      end else begin
        used_next[s*WAYS+:WAYS] = used_reg[s*WAYS+:WAYS] | touched[s*WAYS+:WAYS];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {LINES{1'b0}};
      pending_reg <= {LINES{1'b0}};
      pin_reg     <= {LINES{1'b0}};
      used_reg    <= {LINES{1'b0}};
    end else begin
      valid_reg   <= valid_next;
      pending_reg <= pending_next;
      pin_reg     <= pin_next;
      used_reg    <= used_next;
    end
  end

  // Owner and MSHR of a line are data, qualified by the state bits
  always @(posedge clk) begin
    if (s_alloc_valid) begin
      mshr_reg[alloc_line] <= s_alloc_mshr;
      ctx_reg[alloc_line]  <= s_alloc_ctx;
    end
  end

  // Sweep, one set per cycle, lowest requesting context first
  reg [CTX_W-1:0] sweep_pick;

  always @(*) begin
    sweep_pick = {CTX_W{1'b0}};
    for (i = NUM_CTX - 1; i >= 0; i = i - 1) begin
      if (s_sweep_req[i]) begin
        sweep_pick = i[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_reg <= 1'b0;
      sweep_set_reg  <= {SET_W{1'b0}};
      sweep_ctx_reg  <= {CTX_W{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_set_reg <= sweep_set_reg + 1'b1;
      if (&sweep_set_reg) begin
        sweep_busy_reg <= 1'b0;
      end
    end else if (|s_sweep_req) begin
      sweep_busy_reg <= 1'b1;
      sweep_set_reg  <= {SET_W{1'b0}};
      sweep_ctx_reg  <= sweep_pick;
    end
  end

  assign m_sweep_done = (sweep_busy_reg && (&sweep_set_reg)) ? (CTX_ONE << sweep_ctx_reg) :
                                                               {NUM_CTX{1'b0}};

endmodule
