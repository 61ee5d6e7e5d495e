// Park sequence of every slot, in flops. A write lane advances its slot's
// sequence by one, and lanes that meet on a slot in one cycle advance it by
// one in all. Each read lane returns one slot's sequence in the cycle it
// presents the slot.
`include "jrt_defs.vh"

module jrt_ray_seq #(
    parameter NUM_WR = 1,
    parameter NUM_RD = 1
) (
    input clk,
    input rst_n,

    input [            NUM_WR-1:0] s_wr_valid,
    input [NUM_WR*`JRT_SLOT_W-1:0] s_wr_slot,

    input  [NUM_RD*`JRT_SLOT_W-1:0] s_rd_slot,
    output [ NUM_RD*`JRT_SEQ_W-1:0] m_rd_data
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam SEQ_W = `JRT_SEQ_W;

  reg [SEQ_W-1:0] seq_reg[0:NUM_SLOTS-1];

  integer i;
  integer p;

  // Advance
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        seq_reg[i] <= {SEQ_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NUM_WR; p = p + 1) begin
        if (s_wr_valid[p]) begin
          seq_reg[s_wr_slot[p*SLOT_W+:SLOT_W]] <= seq_reg[s_wr_slot[p*SLOT_W+:SLOT_W]] + 1'b1;
        end
      end
    end
  end

  // Read lanes
  genvar r;
  generate
    for (r = 0; r < NUM_RD; r = r + 1) begin : g_rd
      assign m_rd_data[r*SEQ_W+:SEQ_W] = seq_reg[s_rd_slot[r*SLOT_W+:SLOT_W]];
    end
  endgenerate

endmodule
