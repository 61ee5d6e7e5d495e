// Park sequence advances
`include "jrt_defs.vh"

module jrt_ray_seq_chk #(
    parameter NUM_WR = 1
) (
    input                          clk,
    input                          rst_n,
    input [            NUM_WR-1:0] s_wr_valid,
    input [NUM_WR*`JRT_SLOT_W-1:0] s_wr_slot,
    input [        `JRT_SEQ_W-1:0] seq_reg   [0:`JRT_NUM_SLOTS-1]
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam SEQ_W = `JRT_SEQ_W;

  reg [NUM_WR-1:0] slot_written;
  integer p;
  integer q;

  always @(*) begin
    slot_written = {NUM_WR{1'b0}};
    for (p = 0; p < NUM_WR; p = p + 1) begin
      for (q = 0; q < NUM_WR; q = q + 1) begin
        if (s_wr_valid[q] && s_wr_slot[q*SLOT_W+:SLOT_W] == s_wr_slot[p*SLOT_W+:SLOT_W]) begin
          slot_written[p] = 1'b1;
        end
      end
    end
  end

  // An idle lane leaves its slot alone, and lanes on one slot add one in all
  genvar g;
  generate
    for (g = 0; g < NUM_WR; g = g + 1) begin : g_lane
      reg              idle_reg;
      reg              step_reg;
      reg [SLOT_W-1:0] slot_reg;
      reg [ SEQ_W-1:0] old_reg;

      always @(posedge clk) begin
        idle_reg <= rst_n && !slot_written[g];
        step_reg <= rst_n && s_wr_valid[g];
        slot_reg <= s_wr_slot[g*SLOT_W+:SLOT_W];
        old_reg  <= seq_reg[s_wr_slot[g*SLOT_W+:SLOT_W]];
      end

      idle_lane_writes_nothing :
      assert property (@(posedge clk) disable iff (!rst_n)
        idle_reg |-> seq_reg[slot_reg] == old_reg);

      seq_steps_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        step_reg |-> seq_reg[slot_reg] == old_reg + 1'b1);
    end
  endgenerate

endmodule

bind jrt_ray_seq jrt_ray_seq_chk #(
    .NUM_WR(NUM_WR)
) u_ray_seq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_wr_valid(s_wr_valid),
    .s_wr_slot (s_wr_slot),
    .seq_reg   (seq_reg)
);
