// Bounded wait of the DWRR scheduler with age escalation over several paths
`include "jrt_defs.vh"

module jrt_sched_prove (
    input                                   clk,
    input                                   rst_n,
    input  [               `JRT_NUM_CTX-1:0] s_ready,
    input  [ `JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [                 `JRT_NUM_CTX*11-1:0] s_next_age,
    input  [                            1:0] s_path_ready,
    input  [                            21:0] s_next_path_age,
    input  [                 `JRT_CTX_W-1:0] s_charge_ctx,
    input                                   s_stall
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam WEIGHT_W = `JRT_WEIGHT_W;
  localparam AGE_W = 11;
  localparam NUM_PATH = 2;

  // Small configuration: four contexts, a reissue path and a held-record
  // path, escalation after four cycles
  localparam USED = 4;
  localparam [`JRT_ESC_AGE_W-1:0] ESC_AGE = 4;
  localparam BOUND = 14;

  reg  [        AGE_W-1:0] age_reg      [0:NUM_CTX-1];
  reg  [              4:0] wait_reg     [0:NUM_CTX-1];
  reg  [        AGE_W-1:0] path_age_reg [0:NUM_PATH-1];
  reg  [              4:0] path_wait_reg[0:NUM_PATH-1];
  wire [NUM_CTX*AGE_W-1:0] head_age;
  wire [ NUM_PATH*AGE_W-1:0] path_age;
  wire                     pick_valid;
  wire                     pick_ready;
  wire [        CTX_W-1:0] pick_ctx;
  wire                     pick_escalated;
  wire                     oldest_valid;
  wire [        AGE_W-1:0] oldest_age;
  wire [     NUM_PATH-1:0] path_take;
  wire                     path_escalated;

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_age
      assign head_age[g*AGE_W+:AGE_W] = age_reg[g];
    end
    for (g = 0; g < NUM_PATH; g = g + 1) begin : g_path_age
      assign path_age[g*AGE_W+:AGE_W] = path_age_reg[g];
    end
  endgenerate

  wire take = pick_valid && pick_ready;

  // Every path issue is charged to some context, as the pipeline does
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
      .s_charge_valid  (|path_take),
      .s_charge_ctx    (s_charge_ctx),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_ctx      (pick_ctx),
      .m_pick_escalated(pick_escalated),
      .m_oldest_valid  (oldest_valid),
      .m_oldest_age    (oldest_age)
  );

  jrt_sched_paths #(
      .NUM_PATH(NUM_PATH),
      .AGE_W   (AGE_W)
  ) u_paths (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_stall         (s_stall),
      .s_esc_age       (ESC_AGE),
      .s_pick_valid    (pick_valid),
      .s_pick_escalated(pick_escalated),
      .s_oldest_valid  (oldest_valid),
      .s_oldest_age    (oldest_age),
      .m_pick_ready    (pick_ready),
      .s_path_valid    (s_path_ready),
      .s_path_age      (path_age),
      .m_path_take     (path_take),
      .m_path_escalated(path_escalated)
  );

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) assume (rst_n == !first_reg);

  // List and path behaviour: weights hold, and a list or path empties only by
  // an issue. A new head has not yet reached the escalation age, because an
  // older one would have its wait counted against the list that held it.
  reg [NUM_CTX*WEIGHT_W-1:0] weight_reg;
  reg [NUM_CTX-1:0] ready_reg;
  reg [NUM_CTX-1:0] picked_reg;
  reg [NUM_PATH-1:0] path_ready_reg;
  reg [NUM_PATH-1:0] path_taken_reg;
  integer c;

  always @(posedge clk) begin
    weight_reg     <= s_weight;
    ready_reg      <= s_ready;
    path_ready_reg <= s_path_ready;
    path_taken_reg <= path_take;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      picked_reg[c] <= take && pick_ctx == c[CTX_W-1:0];
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (c >= USED) assume (!s_ready[c]);
    end
    assume (s_charge_ctx < USED);
    if (!first_reg) begin
      assume (s_weight == weight_reg);
      assume ((ready_reg & ~picked_reg & ~s_ready) == {NUM_CTX{1'b0}});
      assume ((path_ready_reg & ~path_taken_reg & ~s_path_ready) == {NUM_PATH{1'b0}});
    end
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      assume (s_weight[c*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end
  end

  // Head ages count every cycle, waits count the cycles that could issue
  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (!rst_n || !s_ready[c]) begin
        age_reg[c]  <= {AGE_W{1'b0}};
        wait_reg[c] <= 5'd0;
      end else if (take && pick_ctx == c[CTX_W-1:0]) begin
        age_reg[c]  <= s_next_age[c*AGE_W+:AGE_W];
        wait_reg[c] <= 5'd0;
      end else begin
        age_reg[c] <= (age_reg[c] == {AGE_W{1'b1}}) ? age_reg[c] : age_reg[c] + 1'b1;
        if (!s_stall) wait_reg[c] <= (wait_reg[c] == 5'd31) ? wait_reg[c] : wait_reg[c] + 5'd1;
      end
    end
    for (c = 0; c < NUM_PATH; c = c + 1) begin
      if (!rst_n || !s_path_ready[c]) begin
        path_age_reg[c]  <= {AGE_W{1'b0}};
        path_wait_reg[c] <= 5'd0;
      end else if (path_take[c]) begin
        path_age_reg[c]  <= s_next_path_age[c*AGE_W+:AGE_W];
        path_wait_reg[c] <= 5'd0;
      end else begin
        path_age_reg[c] <= (path_age_reg[c] == {AGE_W{1'b1}}) ? path_age_reg[c] :
            path_age_reg[c] + 1'b1;
        if (!s_stall) begin
          path_wait_reg[c] <= (path_wait_reg[c] == 5'd31) ? path_wait_reg[c] :
              path_wait_reg[c] + 5'd1;
        end
      end
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (s_ready[c] && take && pick_ctx == c[CTX_W-1:0]) begin
        assume (s_next_age[c*AGE_W+:AGE_W] < ESC_AGE);
      end
    end
    for (c = 0; c < NUM_PATH; c = c + 1) begin
      if (s_path_ready[c] && path_take[c]) begin
        assume (s_next_path_age[c*AGE_W+:AGE_W] < ESC_AGE);
      end
    end
  end

  // A ready head of every list and path issues within the bound
  reg late;

  always @(*) begin
    late = 1'b0;
    for (c = 0; c < USED; c = c + 1) begin
      if (wait_reg[c] >= BOUND) late = 1'b1;
    end
    for (c = 0; c < NUM_PATH; c = c + 1) begin
      if (path_wait_reg[c] >= BOUND) late = 1'b1;
    end
    if (rst_n) begin
      wait_bounded : assert (!late);
      one_issue : assert (!(take && (|path_take)));
    end
  end

endmodule
