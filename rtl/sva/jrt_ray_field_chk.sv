// Write lanes of one control field group
`include "jrt_defs.vh"

module jrt_ray_field_chk #(
    parameter WIDTH  = 1,
    parameter NUM_WR = 1
) (
    input                          clk,
    input                          rst_n,
    input [            NUM_WR-1:0] s_wr_valid,
    input [NUM_WR*`JRT_SLOT_W-1:0] s_wr_slot,
    input [      NUM_WR*WIDTH-1:0] s_wr_data,
    input [             WIDTH-1:0] field_reg [0:`JRT_NUM_SLOTS-1]
);

  localparam SLOT_W = `JRT_SLOT_W;

  // For every lane: whether a valid lane writes its slot, and whether one above it does
  reg [NUM_WR-1:0] slot_written;
  reg [NUM_WR-1:0] slot_taken_above;
  integer p;
  integer q;

  always @(*) begin
    slot_written = {NUM_WR{1'b0}};
    slot_taken_above = {NUM_WR{1'b0}};
    for (p = 0; p < NUM_WR; p = p + 1) begin
      for (q = 0; q < NUM_WR; q = q + 1) begin
        if (s_wr_valid[q] && s_wr_slot[q*SLOT_W+:SLOT_W] == s_wr_slot[p*SLOT_W+:SLOT_W]) begin
          slot_written[p] = 1'b1;
          if (q > p) slot_taken_above[p] = 1'b1;
        end
      end
    end
  end

  // A lane whose valid is low must leave its slot as it was, whatever its
  // data. The stack's pop entry is undefined when nothing was found, and the
  // pop lane relies on this to drop it.
  genvar g;
  generate
    for (g = 0; g < NUM_WR; g = g + 1) begin : g_lane
      reg              idle_reg;
      reg              win_reg;
      reg [SLOT_W-1:0] slot_reg;
      reg [ WIDTH-1:0] old_reg;
      reg [ WIDTH-1:0] data_reg;

      always @(posedge clk) begin
        idle_reg <= rst_n && !slot_written[g];
        win_reg  <= rst_n && s_wr_valid[g] && !slot_taken_above[g];
        slot_reg <= s_wr_slot[g*SLOT_W+:SLOT_W];
        old_reg  <= field_reg[s_wr_slot[g*SLOT_W+:SLOT_W]];
        data_reg <= s_wr_data[g*WIDTH+:WIDTH];
      end

      idle_lane_writes_nothing :
      assert property (@(posedge clk) disable iff (!rst_n)
        idle_reg |-> field_reg[slot_reg] == old_reg);

      // The highest valid lane on a slot wins
      top_lane_wins :
      assert property (@(posedge clk) disable iff (!rst_n)
        win_reg |-> field_reg[slot_reg] == data_reg);
    end
  endgenerate

endmodule

bind jrt_ray_field jrt_ray_field_chk #(
    .WIDTH (WIDTH),
    .NUM_WR(NUM_WR)
) u_ray_field_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_wr_valid(s_wr_valid),
    .s_wr_slot (s_wr_slot),
    .s_wr_data (s_wr_data),
    .field_reg (field_reg)
);
