// Weighted slot limit ceil(S * w(c) / W) of every context, with S = 225 - N
// the slots that the share rule divides among the N weighted contexts. One
// restoring divider refreshes the limits in turn at two quotient bits per
// cycle. A context's value is rewritten every 112 cycles, so a weight or state
// change reaches the reservations within about 120 cycles.
`include "jrt_defs.vh"

module jrt_intake_limit (
    input clk,
    input rst_n,

    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] weight,
    input [                           7:0] weight_sum,
    input [                           7:0] share_slots,

    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] limit
);

  localparam CTXS = `JRT_NUM_CTX;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  localparam LAST_STEP = 3'd6;

  integer c;

  reg [`JRT_CTX_W-1:0] ctx_reg;
  reg [2:0] step_reg;
  reg [11:0] numerator_reg;
  reg [7:0] divisor_reg;
  reg [7:0] remainder_reg;
  reg [9:0] quotient_reg;
  reg [CNT_W-1:0] limit_reg[0:CTXS-1];

  // S * w, at most 225 * 15
  wire [`JRT_WEIGHT_W-1:0] weight_now = weight[ctx_reg*`JRT_WEIGHT_W+:`JRT_WEIGHT_W];
  wire [11:0] numerator_load = {4'd0, share_slots} * {8'd0, weight_now};

  // Two restoring steps
  wire [8:0] partial_a = {remainder_reg, numerator_reg[11]};
  wire fits_a = partial_a >= {1'b0, divisor_reg};
  wire [7:0] remainder_a = fits_a ? (partial_a[7:0] - divisor_reg) : partial_a[7:0];
  wire [8:0] partial_b = {remainder_a, numerator_reg[10]};
  wire fits_b = partial_b >= {1'b0, divisor_reg};
  wire [7:0] remainder_b = fits_b ? (partial_b[7:0] - divisor_reg) : partial_b[7:0];
  wire [11:0] quotient_b = {quotient_reg, fits_a, fits_b};

  // Round up and saturate at 511
  wire [12:0] rounded = {1'b0, quotient_b} + {12'd0, remainder_b != 8'd0};
  wire [CNT_W-1:0] limit_done = (divisor_reg == 8'd0) ? {CNT_W{1'b0}} :
                                (|rounded[12:CNT_W]) ? {CNT_W{1'b1}} : rounded[CNT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg  <= {`JRT_CTX_W{1'b0}};
      step_reg <= 3'd0;
      for (c = 0; c < CTXS; c = c + 1) begin
        limit_reg[c] <= {CNT_W{1'b0}};
      end
    end else if (step_reg == 3'd0) begin
      step_reg <= 3'd1;
    end else if (step_reg == LAST_STEP) begin
      step_reg <= 3'd0;
      ctx_reg <= ctx_reg + 1'b1;
      limit_reg[ctx_reg] <= limit_done;
    end else begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // The datapath needs no reset, as step 0 loads it
  always @(posedge clk) begin
    if (step_reg == 3'd0) begin
      numerator_reg <= numerator_load;
      divisor_reg   <= weight_sum;
      remainder_reg <= 8'd0;
      quotient_reg  <= 10'd0;
    end else begin
      numerator_reg <= {numerator_reg[9:0], 2'b00};
      remainder_reg <= remainder_b;
      quotient_reg  <= quotient_b[9:0];
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < CTXS; gc = gc + 1) begin : g_limit
      assign limit[gc*CNT_W+:CNT_W] = limit_reg[gc];
    end
  endgenerate

endmodule
