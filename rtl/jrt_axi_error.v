// Error reports of the AXI master, one per cycle. A read and a write response
// can fail in the same cycle, so each context keeps one pending report and the
// pending reports leave in round-robin order. A report for a context that
// already has one pending is dropped: that context enters ERROR on the first
// one anyway, and only the first error since its reset is captured.
`include "jrt_defs.vh"

module jrt_axi_error (
    input clk,
    input rst_n,

    // Failed read, completed in this cycle
    input                   s_read_valid,
    input [ `JRT_CTX_W-1:0] s_read_ctx,
    input [            1:0] s_read_kind,
    input [`JRT_ADDR_W-1:0] s_read_addr,

    // Failed spill write, completed in this cycle
    input                   s_write_valid,
    input [ `JRT_CTX_W-1:0] s_write_ctx,
    input [            1:0] s_write_kind,
    input [`JRT_ADDR_W-1:0] s_write_addr,

    // Report for the register block
    output reg                   m_valid,
    output reg [ `JRT_CTX_W-1:0] m_ctx,
    output reg [            1:0] m_kind,
    output reg                   m_write,
    output reg [`JRT_ADDR_W-1:0] m_addr
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam [NUM_CTX-1:0] CTX_ONE = {{(NUM_CTX - 1) {1'b0}}, 1'b1};

  integer                   i;

  reg     [    NUM_CTX-1:0] pending_reg;
  reg     [            1:0] kind_reg                                       [0:NUM_CTX-1];
  reg     [    NUM_CTX-1:0] write_reg;
  reg     [`JRT_ADDR_W-1:0] addr_reg                                       [0:NUM_CTX-1];
  reg     [    NUM_CTX-1:0] rotate_reg;

  // Round-robin pick among pending reports
  wire    [    NUM_CTX-1:0] after = pending_reg & ~at_or_below(rotate_reg);
  wire    [    NUM_CTX-1:0] candidates = (|after) ? after : pending_reg;
  wire    [    NUM_CTX-1:0] pick = lowest_bit(candidates);
  reg     [      CTX_W-1:0] pick_ctx;

  always @(*) begin
    pick_ctx = {CTX_W{1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (pick[i]) begin
        pick_ctx = pick_ctx | i[CTX_W-1:0];
      end
    end
  end

  // A read wins over a write of the same context in the same cycle
  wire take_read = s_read_valid && !pending_reg[s_read_ctx];
  wire take_write = s_write_valid && !pending_reg[s_write_ctx] &&
                    !(s_read_valid && s_read_ctx == s_write_ctx);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NUM_CTX{1'b0}};
      rotate_reg  <= CTX_ONE;
      m_valid     <= 1'b0;
    end else begin
      pending_reg <= (pending_reg & ~pick) | (take_read ? (CTX_ONE << s_read_ctx) : {NUM_CTX{1'b0}}) |
                     (take_write ? (CTX_ONE << s_write_ctx) : {NUM_CTX{1'b0}});
      m_valid <= |pick;
      if (|pick) begin
        rotate_reg <= pick;
      end
    end
    m_ctx   <= pick_ctx;
    m_kind  <= kind_reg[pick_ctx];
    m_write <= write_reg[pick_ctx];
    m_addr  <= addr_reg[pick_ctx];
  end

  always @(posedge clk) begin
    if (take_read) begin
      kind_reg[s_read_ctx]  <= s_read_kind;
      write_reg[s_read_ctx] <= 1'b0;
      addr_reg[s_read_ctx]  <= s_read_addr;
    end
    if (take_write) begin
      kind_reg[s_write_ctx]  <= s_write_kind;
      write_reg[s_write_ctx] <= 1'b1;
      addr_reg[s_write_ctx]  <= s_write_addr;
    end
  end


  // Lowest set bit, with a log-depth prefix OR
  function automatic [NUM_CTX-1:0] lowest_bit;
    input [NUM_CTX-1:0] vector;
    reg [NUM_CTX-1:0] below;
    integer step;
    begin
      below = vector;
      for (step = 1; step < NUM_CTX; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_bit = vector & ~(below << 1);
    end
  endfunction

  // Bits at and below a one-hot position
  function automatic [NUM_CTX-1:0] at_or_below;
    input [NUM_CTX-1:0] onehot;
    reg [NUM_CTX-1:0] spread;
    integer step;
    begin
      spread = onehot;
      for (step = 1; step < NUM_CTX; step = step * 2) begin
        spread = spread | (spread >> step);
      end
      at_or_below = spread;
    end
  endfunction

endmodule
