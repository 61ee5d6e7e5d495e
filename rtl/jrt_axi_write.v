// Spill write path of the AXI master. A write is staged whole, its address
// and both data beats go out as the slave takes them, and the staging is free
// again once the last beat is sent. A tracker holds every write until its
// response; trackers of one ID are kept in issue order, because responses of
// one ID return in that order and the response must name the slot.
`include "jrt_defs.vh"

module jrt_axi_write (
    input clk,
    input rst_n,

    // Accepted write
    output                   m_free,
    input                    s_valid,
    input  [`JRT_SLOT_W-1:0] s_slot,
    input  [ `JRT_CTX_W-1:0] s_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses are 64-byte aligned, the offset bits are ignored
    input  [`JRT_ADDR_W-1:0] s_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [`JRT_LINE_W-1:0] s_data,

    // Write response to the stack
    output reg                   m_resp_valid,
    output reg [`JRT_SLOT_W-1:0] m_resp_slot,
    output reg                   m_resp_error,

    // Completion for the outstanding counts and the error report
    output reg [ `JRT_CTX_W-1:0] m_resp_ctx,
    output reg [            1:0] m_resp_kind,
    output reg [`JRT_ADDR_W-1:0] m_resp_addr,

    // Context of the write whose response is on the bus
    output [`JRT_CTX_W-1:0] m_bus_ctx,

    // AXI write channels
    output [  `JRT_AXI_ID_W-1:0] m_axi_awid,
    output [    `JRT_ADDR_W-1:0] m_axi_awaddr,
    output [`JRT_AXI_USER_W-1:0] m_axi_awuser,
    output                       m_axi_awvalid,
    input                        m_axi_awready,
    output [`JRT_AXI_DATA_W-1:0] m_axi_wdata,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Write IDs are below 32, so the top ID bit is always zero
    input  [  `JRT_AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [                1:0] m_axi_bresp,
    input                        m_axi_bvalid,
    input                        bready
);

  localparam NUM = 32;
  localparam TRK_W = 5;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam DATA_W = `JRT_AXI_DATA_W;

  integer                i;

  // Staging
  reg                    stage_valid_reg;
  reg                    stage_aw_reg;
  reg                    stage_beat_reg;
  reg     [   TRK_W-1:0] stage_id_reg;
  reg     [  LINE_W-1:0] stage_line_reg;
  reg     [   CTX_W-1:0] stage_ctx_reg;
  reg     [2*DATA_W-1:0] stage_data_reg;

  // Trackers
  reg     [     NUM-1:0] busy_reg;
  reg     [  SLOT_W-1:0] slot_reg                           [0:NUM-1];
  reg     [   CTX_W-1:0] ctx_reg                            [0:NUM-1];
  reg     [  LINE_W-1:0] line_reg                           [0:NUM-1];
  reg     [   TRK_W-1:0] next_reg                           [0:NUM-1];
  reg     [   TRK_W-1:0] head_reg                           [0:NUM-1];
  reg     [   TRK_W-1:0] tail_reg                           [0:NUM-1];
  reg     [     NUM-1:0] filled_reg;

  wire    [     NUM-1:0] free_first = lowest_bit(~busy_reg);
  reg     [   TRK_W-1:0] free_id;

  always @(*) begin
    free_id = {TRK_W{1'b0}};
    for (i = 0; i < NUM; i = i + 1) begin
      if (free_first[i]) begin
        free_id = free_id | i[TRK_W-1:0];
      end
    end
  end

  assign m_free = !stage_valid_reg && !(&busy_reg);

  wire accept = s_valid && m_free;
  wire [TRK_W-1:0] accept_id = s_slot[TRK_W-1:0];

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire w_last_fire = w_fire && stage_beat_reg;

  // Staging is free once the address and the last beat have both gone
  reg w_sent_reg;
  wire stage_done = (stage_aw_reg || aw_fire) && (w_sent_reg || w_last_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_aw_reg    <= 1'b0;
      stage_beat_reg  <= 1'b0;
      w_sent_reg      <= 1'b0;
    end else if (accept) begin
      stage_valid_reg <= 1'b1;
      stage_aw_reg    <= 1'b0;
      stage_beat_reg  <= 1'b0;
      w_sent_reg      <= 1'b0;
    end else if (stage_valid_reg) begin
      if (aw_fire) begin
        stage_aw_reg <= 1'b1;
      end
      if (w_fire) begin
        stage_beat_reg <= 1'b1;
      end
      if (w_last_fire) begin
        w_sent_reg <= 1'b1;
      end
      if (stage_done) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_id_reg   <= {TRK_W{1'b0}};
      stage_line_reg <= {LINE_W{1'b0}};
      stage_ctx_reg  <= {CTX_W{1'b0}};
      stage_data_reg <= {2 * DATA_W{1'b0}};
    end else if (accept) begin
      stage_id_reg   <= accept_id;
      stage_line_reg <= s_addr[`JRT_ADDR_W-1:6];
      stage_ctx_reg  <= s_ctx;
      stage_data_reg <= s_data;
    end
  end

  assign m_axi_awid = {1'b0, stage_id_reg};
  assign m_axi_awaddr = {stage_line_reg, 6'd0};
  assign m_axi_awuser = stage_ctx_reg;
  assign m_axi_awvalid = stage_valid_reg && !stage_aw_reg;
  assign m_axi_wdata = stage_beat_reg ? stage_data_reg[DATA_W+:DATA_W] : stage_data_reg[0+:DATA_W];
  assign m_axi_wlast = stage_beat_reg;
  assign m_axi_wvalid = stage_valid_reg && !w_sent_reg;

  // Responses are registered, then matched to the oldest tracker of the ID
  reg             b_valid_reg;
  reg [TRK_W-1:0] b_id_reg;
  reg [      1:0] b_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid && bready;
    end
    b_id_reg   <= m_axi_bid[TRK_W-1:0];
    b_resp_reg <= m_axi_bresp;
  end

  wire [TRK_W-1:0] done_trk = head_reg[b_id_reg];
  wire b_error = b_resp_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_resp_valid <= 1'b0;
    end else begin
      m_resp_valid <= b_valid_reg;
    end
    m_resp_slot  <= slot_reg[done_trk];
    m_resp_error <= b_error;
    m_resp_ctx   <= ctx_reg[done_trk];
    m_resp_kind  <= b_error ? (b_resp_reg[0] ? `JRT_ERR_DECERR : `JRT_ERR_SLVERR) : `JRT_ERR_NONE;
    m_resp_addr  <= {line_reg[done_trk], 6'd0};
  end

  // Owner of the response on the bus. The head of its ID moves only a cycle
  // after a response, so a second response of the same ID in the next cycle
  // belongs to the tracker behind that head.
  wire [TRK_W-1:0] bus_id = m_axi_bid[TRK_W-1:0];
  wire [TRK_W-1:0] bus_head = head_reg[bus_id];
  wire [TRK_W-1:0] bus_trk = (b_valid_reg && b_id_reg == bus_id) ? next_reg[bus_head] : bus_head;

  assign m_bus_ctx = ctx_reg[bus_trk];

  // Tracker lists per ID
  reg [NUM-1:0] filled_next;

  always @(*) begin
    filled_next = filled_reg;
    if (b_valid_reg && head_reg[b_id_reg] == tail_reg[b_id_reg]) begin
      filled_next[b_id_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= {NUM{1'b0}};
      filled_reg <= {NUM{1'b0}};
    end else begin
      filled_reg <= filled_next | (accept ? (32'd1 << accept_id) : {NUM{1'b0}});
      for (i = 0; i < NUM; i = i + 1) begin
        if (accept && free_id == i[TRK_W-1:0]) begin
          busy_reg[i] <= 1'b1;
        end else if (b_valid_reg && done_trk == i[TRK_W-1:0]) begin
          busy_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg && head_reg[b_id_reg] != tail_reg[b_id_reg]) begin
      head_reg[b_id_reg] <= next_reg[done_trk];
    end
    if (accept) begin
      slot_reg[free_id] <= s_slot;
      ctx_reg[free_id] <= s_ctx;
      line_reg[free_id] <= s_addr[`JRT_ADDR_W-1:6];
      tail_reg[accept_id] <= free_id;
      if (!filled_next[accept_id]) begin
        head_reg[accept_id] <= free_id;
      end else begin
        next_reg[tail_reg[accept_id]] <= free_id;
      end
    end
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


endmodule
