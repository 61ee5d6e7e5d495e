// Leading-one normalizer count from hierarchical priority encoders
//
// The value is cut into four-bit subwords, each with its own priority encoder
// and a nonzero flag. A high-level priority encoder over the flags picks the
// first nonzero subword, and its index selects that subword's local count, as
// in "Radix-8/4/2 integer divider with fast normalizer", section 2.2.1.
module jrt_lzc #(
    parameter WIDTH   = 24,
    parameter COUNT_W = 5
) (
    input  [  WIDTH-1:0] s_value,
    output [COUNT_W-1:0] m_count,
    output               m_zero
);

  localparam GROUP_W = 4;
  localparam GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam PAD_W = GROUPS * GROUP_W;
  localparam INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam FULL_W = INDEX_W + 2;

  // Low end padded with zeros
  wire [PAD_W-1:0] padded;
  generate
    if (PAD_W == WIDTH) begin : g_exact
      assign padded = s_value;
    end else begin : g_pad
      assign padded = {s_value, {(PAD_W - WIDTH) {1'b0}}};
    end
  endgenerate

  // Subword encoders, group 0 at the top
  wire [  GROUPS-1:0] group_nonzero;
  wire [GROUPS*2-1:0] group_count;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_W-1:0] bits = padded[PAD_W-1-group*GROUP_W-:GROUP_W];

      assign group_nonzero[group] = |bits;
      assign group_count[group*2+:2] = bits[3] ? 2'd0 : bits[2] ? 2'd1 : bits[1] ? 2'd2 : 2'd3;
    end
  endgenerate

  // High-level encoder
  reg [INDEX_W-1:0] group_index;
  integer high;
  always @(*) begin
    group_index = {INDEX_W{1'b0}};
    for (high = GROUPS - 1; high >= 0; high = high - 1) begin
      if (group_nonzero[high]) begin
        group_index = high[INDEX_W-1:0];
      end
    end
  end

  // Local count select
  reg [1:0] local_count;
  integer low;
  always @(*) begin
    local_count = 2'd0;
    for (low = 0; low < GROUPS; low = low + 1) begin
      if (group_index == low[INDEX_W-1:0]) begin
        local_count = group_count[low*2+:2];
      end
    end
  end

  wire [FULL_W-1:0] count_full = {group_index, local_count};

  generate
    if (COUNT_W > FULL_W) begin : g_extend
      assign m_count = {{(COUNT_W - FULL_W) {1'b0}}, count_full};
    end else begin : g_fit
      assign m_count = count_full[COUNT_W-1:0];
    end
  endgenerate

  assign m_zero = ~|group_nonzero;

endmodule
