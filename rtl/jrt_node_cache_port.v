// One lookup port of the node cache, from the request register to the
// decision stage. The port reads its own copy of the tags in P0, compares the
// eight ways in P1 and meets the line state and the victim choice in P2. The
// tag copy lags the line state, so every allocation made after the tag read is
// compared with the lookup in P1 and P2 and overrides the stale way.
`include "jrt_defs.vh"

module jrt_node_cache_port (
    input clk,
    input rst_n,

    // Lookup request
    input                   s_valid,
    input [`JRT_SLOT_W-1:0] s_slot,
    input [ `JRT_CTX_W-1:0] s_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses are 64-byte aligned, the offset bits are ignored
    input [`JRT_ADDR_W-1:0] s_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   s_reissue,

    // Way masks of every context
    input [`JRT_NUM_CTX*`JRT_WAYS-1:0] s_way_mask,

    // Allocation of this cycle, written to the tag copy
    input                     s_alloc_valid,
    input [   `JRT_SET_W-1:0] s_alloc_set,
    input [              2:0] s_alloc_way,
    input [`JRT_CTX_W+36-1:0] s_alloc_tag,

    // Allocation of the previous cycle, for the bypass compares
    input                     s_alloc_q_valid,
    input [   `JRT_SET_W-1:0] s_alloc_q_set,
    input [              2:0] s_alloc_q_way,
    input [`JRT_CTX_W+36-1:0] s_alloc_q_tag,

    // Line state of the set in P2
    output [           `JRT_SET_W-1:0] m_state_set,
    input  [            `JRT_WAYS-1:0] s_state_valid,
    input  [            `JRT_WAYS-1:0] s_state_pending,
    input  [            `JRT_WAYS-1:0] s_state_pin,
    input  [            `JRT_WAYS-1:0] s_state_used,
    input  [`JRT_WAYS*`JRT_MSHR_W-1:0] s_state_mshr,

    // Decision stage registers
    output reg                   m_valid,
    output reg [`JRT_SLOT_W-1:0] m_slot,
    output reg [ `JRT_CTX_W-1:0] m_ctx,
    output reg [`JRT_ADDR_W-7:0] m_line,
    output reg                   m_reissue,
    output reg [  `JRT_WAYS-1:0] m_hit,
    output reg                   m_pending,
    output reg [`JRT_MSHR_W-1:0] m_pending_mshr,
    output reg                   m_victim1_ok,
    output reg [            2:0] m_victim1,
    output reg                   m_victim2_ok,
    output reg [            2:0] m_victim2,

    // Contexts with a lookup in P0 to P2
    output [`JRT_NUM_CTX-1:0] m_busy_ctx
);

  localparam WAYS = `JRT_WAYS;
  localparam SET_W = `JRT_SET_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam MSHR_W = `JRT_MSHR_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam TAG_W = CTX_W + LINE_W - SET_W;

  integer                   w;

  // P0 request
  reg                       p0_valid_reg;
  reg     [`JRT_SLOT_W-1:0] p0_slot_reg;
  reg     [      CTX_W-1:0] p0_ctx_reg;
  reg     [     LINE_W-1:0] p0_line_reg;
  reg                       p0_reissue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg <= 1'b0;
    end else begin
      p0_valid_reg <= s_valid;
    end
    p0_slot_reg    <= s_slot;
    p0_ctx_reg     <= s_ctx;
    p0_line_reg    <= s_addr[`JRT_ADDR_W-1:6];
    p0_reissue_reg <= s_reissue;
  end

  // Tag copy, one macro per way
  wire [WAYS*TAG_W-1:0] tag_rdata;

  // A way is written alone and the macros have no write mask, so every way
  // gets its own macro. The 64x64 shape keeps a whole way in one macro, so no
  // row select sits between the macro output and the P1 compare.
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_tag
      jrt_ram_1r1w #(
          .DEPTH      (`JRT_SETS),
          .WIDTH      (TAG_W),
          .ADDR_W     (SET_W),
          .MACRO_SHAPE(2)
      ) u_tag (
          .clk    (clk),
          .s_we   (s_alloc_valid && s_alloc_way == g),
          .s_waddr(s_alloc_set),
          .s_wdata(s_alloc_tag),
          .s_re   (p0_valid_reg),
          .s_raddr(p0_line_reg[SET_W-1:0]),
          .m_rdata(tag_rdata[g*TAG_W+:TAG_W])
      );
    end
  endgenerate

  // P1 compare
  reg                   p1_valid_reg;
  reg [`JRT_SLOT_W-1:0] p1_slot_reg;
  reg [      CTX_W-1:0] p1_ctx_reg;
  reg [     LINE_W-1:0] p1_line_reg;
  reg                   p1_reissue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= p0_valid_reg;
    end
    p1_slot_reg    <= p0_slot_reg;
    p1_ctx_reg     <= p0_ctx_reg;
    p1_line_reg    <= p0_line_reg;
    p1_reissue_reg <= p0_reissue_reg;
  end

  wire [TAG_W-1:0] p1_tag = {p1_ctx_reg, p1_line_reg[LINE_W-1:SET_W]};
  reg  [ WAYS-1:0] p1_match;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      p1_match[w] = (tag_rdata[w*TAG_W+:TAG_W] == p1_tag);
    end
  end

  // Allocation made while the tag copy was read
  wire                   p1_bypass_set = s_alloc_q_valid && s_alloc_q_set == p1_line_reg[SET_W-1:0];
  wire                   p1_bypass_tag = s_alloc_q_tag == p1_tag;
  wire [       WAYS-1:0] p1_bypass_way = p1_bypass_set ? (8'd1 << s_alloc_q_way) : {WAYS{1'b0}};

  // P2 line state and victim choice
  reg                    p2_valid_reg;
  reg  [`JRT_SLOT_W-1:0] p2_slot_reg;
  reg  [      CTX_W-1:0] p2_ctx_reg;
  reg  [     LINE_W-1:0] p2_line_reg;
  reg                    p2_reissue_reg;
  reg  [       WAYS-1:0] p2_match_reg;
  reg  [       WAYS-1:0] p2_over_way_reg;
  reg  [       WAYS-1:0] p2_over_match_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
    p2_slot_reg       <= p1_slot_reg;
    p2_ctx_reg        <= p1_ctx_reg;
    p2_line_reg       <= p1_line_reg;
    p2_reissue_reg    <= p1_reissue_reg;
    p2_match_reg      <= p1_match;
    p2_over_way_reg   <= p1_bypass_way;
    p2_over_match_reg <= p1_bypass_tag ? p1_bypass_way : {WAYS{1'b0}};
  end

  assign m_state_set = p2_line_reg[SET_W-1:0];

  wire [TAG_W-1:0] p2_tag = {p2_ctx_reg, p2_line_reg[LINE_W-1:SET_W]};
  wire p2_bypass_set = s_alloc_q_valid && s_alloc_q_set == p2_line_reg[SET_W-1:0];
  wire p2_bypass_tag = s_alloc_q_tag == p2_tag;
  wire [WAYS-1:0] p2_bypass_way = p2_bypass_set ? (8'd1 << s_alloc_q_way) : {WAYS{1'b0}};
  wire [WAYS-1:0] p2_over_way = p2_over_way_reg | p2_bypass_way;
  wire [WAYS-1:0] p2_over_match = (p2_over_match_reg & ~p2_bypass_way) |
                                  (p2_bypass_tag ? p2_bypass_way : {WAYS{1'b0}});
  wire [WAYS-1:0] p2_match = (p2_match_reg & ~p2_over_way) | p2_over_match;
  wire [WAYS-1:0] p2_hit = p2_match & s_state_valid;
  wire [WAYS-1:0] p2_pending = p2_match & s_state_pending;

  reg [MSHR_W-1:0] p2_pending_mshr;

  always @(*) begin
    p2_pending_mshr = {MSHR_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (p2_pending[w]) begin
        p2_pending_mshr = p2_pending_mshr | s_state_mshr[w*MSHR_W+:MSHR_W];
      end
    end
  end

  // Victims: unpinned ways of the mask, not recently used first
  wire [WAYS-1:0] p2_mask = s_way_mask[p2_ctx_reg*WAYS+:WAYS];
  wire [WAYS-1:0] p2_candidate = p2_mask & ~s_state_pin;
  wire [WAYS-1:0] p2_first = first_way(
      p2_candidate & ~s_state_used
  ) | ((|(p2_candidate & ~s_state_used)) ? {WAYS{1'b0}} : first_way(
      p2_candidate
  ));
  wire [WAYS-1:0] p2_rest = p2_candidate & ~p2_first;
  wire [WAYS-1:0] p2_second = first_way(
      p2_rest & ~s_state_used
  ) | ((|(p2_rest & ~s_state_used)) ? {WAYS{1'b0}} : first_way(
      p2_rest
  ));

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= p2_valid_reg;
    end
    m_slot         <= p2_slot_reg;
    m_ctx          <= p2_ctx_reg;
    m_line         <= p2_line_reg;
    m_reissue      <= p2_reissue_reg;
    m_hit          <= p2_hit;
    m_pending      <= |p2_pending;
    m_pending_mshr <= p2_pending_mshr;
    m_victim1_ok   <= |p2_first;
    m_victim1      <= way_index(p2_first);
    m_victim2_ok   <= |p2_second;
    m_victim2      <= way_index(p2_second);
  end

  // Occupancy for the quiescence report
  assign m_busy_ctx = (p0_valid_reg ? (16'd1 << p0_ctx_reg) : 16'd0) |
                      (p1_valid_reg ? (16'd1 << p1_ctx_reg) : 16'd0) |
                      (p2_valid_reg ? (16'd1 << p2_ctx_reg) : 16'd0);

  function [WAYS-1:0] first_way;
    input [WAYS-1:0] vector;
    integer k;
    begin
      first_way = {WAYS{1'b0}};
      for (k = WAYS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) begin
          first_way = {WAYS{1'b0}};
          first_way[k] = 1'b1;
        end
      end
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
