// Bounded wait of the DWRR scheduler with age escalation
`include "jrt_defs.vh"

module jrt_sched_prove (
    input                                  clk,
    input                                  rst_n,
    input  [              `JRT_NUM_CTX-1:0] s_ready,
    input  [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [`JRT_NUM_CTX*`JRT_ESC_AGE_W-1:0] s_next_age
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam WEIGHT_W = `JRT_WEIGHT_W;
  localparam AGE_W = `JRT_ESC_AGE_W;

  // Small configuration: four contexts, escalation after four cycles
  localparam USED = 4;
  localparam [`JRT_ESC_AGE_W-1:0] ESC_AGE = 4;
  localparam BOUND = 12;

  reg  [ AGE_W-1:0] age_reg [0:NUM_CTX-1];
  reg  [       4:0] wait_reg[0:NUM_CTX-1];
  wire [NUM_CTX*AGE_W-1:0] head_age;
  wire              pick_valid;
  wire [ CTX_W-1:0] pick_ctx;
  wire              pick_escalated;

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_age
      assign head_age[g*AGE_W+:AGE_W] = age_reg[g];
    end
  endgenerate

  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (s_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (s_weight),
      .s_head_age      (head_age),
      .s_esc_age       (ESC_AGE),
      .s_charge_valid  (1'b0),
      .s_charge_ctx    ({`JRT_CTX_W{1'b0}}),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (1'b1),
      .m_pick_ctx      (pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (),
      .m_oldest_age    ()
  );

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) assume (rst_n == !first_reg);

  // List behaviour: weights hold and a list empties only by a pick. A new
  // head has not yet reached the escalation age, because an older one would
  // have its wait counted against the list that held it.
  reg [NUM_CTX*WEIGHT_W-1:0] weight_reg;
  reg [NUM_CTX-1:0] ready_reg;
  reg [NUM_CTX-1:0] picked_reg;
  integer c;

  always @(posedge clk) begin
    weight_reg <= s_weight;
    ready_reg  <= s_ready;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      picked_reg[c] <= pick_valid && pick_ctx == c[CTX_W-1:0];
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (c >= USED) assume (!s_ready[c]);
    end
    if (!first_reg) begin
      assume (s_weight == weight_reg);
      assume ((ready_reg & ~picked_reg & ~s_ready) == {NUM_CTX{1'b0}});
    end
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      assume (s_weight[c*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end
  end

  // Head ages and waits
  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (!rst_n || !s_ready[c]) begin
        age_reg[c]  <= {AGE_W{1'b0}};
        wait_reg[c] <= 5'd0;
      end else if (pick_valid && pick_ctx == c[CTX_W-1:0]) begin
        age_reg[c]  <= s_next_age[c*AGE_W+:AGE_W];
        wait_reg[c] <= 5'd0;
      end else begin
        age_reg[c]  <= (age_reg[c] == {AGE_W{1'b1}}) ? age_reg[c] : age_reg[c] + 1'b1;
        wait_reg[c] <= (wait_reg[c] == 5'd31) ? wait_reg[c] : wait_reg[c] + 5'd1;
      end
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (s_ready[c] && pick_valid && pick_ctx == c[CTX_W-1:0]) begin
        assume (s_next_age[c*AGE_W+:AGE_W] < {{(AGE_W - `JRT_ESC_AGE_W) {1'b0}}, ESC_AGE});
      end
    end
  end

  // A ready head is picked within the bound
  reg late;

  always @(*) begin
    late = 1'b0;
    for (c = 0; c < USED; c = c + 1) begin
      if (wait_reg[c] >= BOUND) late = 1'b1;
    end
    if (rst_n) begin
      wait_bounded : assert (!late);
    end
  end

endmodule
