// One field group of the per-slot control state, in flops. Each write lane
// carries a whole group value for one slot, and when lanes meet on a slot in
// one cycle the highest lane wins. Each read lane returns one slot's value in
// the cycle it presents the slot.
`include "jrt_defs.vh"

module jrt_ray_field #(
    parameter WIDTH  = 1,
    parameter NUM_WR = 1,
    parameter NUM_RD = 1,
    parameter RESET  = 0
) (
    input clk,
    input rst_n,

    input [            NUM_WR-1:0] s_wr_valid,
    input [NUM_WR*`JRT_SLOT_W-1:0] s_wr_slot,
    input [      NUM_WR*WIDTH-1:0] s_wr_data,

    input  [NUM_RD*`JRT_SLOT_W-1:0] s_rd_slot,
    output [      NUM_RD*WIDTH-1:0] m_rd_data
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;

  reg [WIDTH-1:0] field_reg[0:NUM_SLOTS-1];

  integer p;

  // Write lanes
  generate
    if (RESET != 0) begin : g_reset
      integer i;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            field_reg[i] <= {WIDTH{1'b0}};
          end
        end else begin
          for (p = 0; p < NUM_WR; p = p + 1) begin
            if (s_wr_valid[p]) begin
              field_reg[s_wr_slot[p*SLOT_W+:SLOT_W]] <= s_wr_data[p*WIDTH+:WIDTH];
            end
          end
        end
      end
    end else begin : g_no_reset
      // Groups without reset are written before their first reader
      wire unused_rst_n = rst_n;

      always @(posedge clk) begin
        for (p = 0; p < NUM_WR; p = p + 1) begin
          if (s_wr_valid[p]) begin
            field_reg[s_wr_slot[p*SLOT_W+:SLOT_W]] <= s_wr_data[p*WIDTH+:WIDTH];
          end
        end
      end
    end
  endgenerate

  // Read lanes
  genvar r;
  generate
    for (r = 0; r < NUM_RD; r = r + 1) begin : g_rd
      assign m_rd_data[r*WIDTH+:WIDTH] = field_reg[s_rd_slot[r*SLOT_W+:SLOT_W]];
    end
  endgenerate

endmodule
