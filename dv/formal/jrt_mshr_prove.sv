// MSHR merging: one read per allocation, and no release while chained rays remain.
// A resetting context's unsent read may be dropped, which closes its MSHR.
`include "jrt_defs.vh"

// Small configuration: four MSHRs
`define JRT_PROVE_MSHR_W 2

module jrt_mshr_prove (
    input                     clk,
    input                     rst_n,
    input                     s_alloc_valid,
    input [`JRT_PROVE_MSHR_W-1:0]   s_alloc_id,
    input [ `JRT_CTX_W-1:0]   s_alloc_ctx,
    input [`JRT_ADDR_W-7:0]   s_alloc_line,
    input [            2:0]   s_alloc_way,
    input [            2:0]   s_inc_valid,
    input [3*`JRT_PROVE_MSHR_W-1:0] s_inc_id,
    input [ `JRT_CTX_W-1:0]   s_probe_ctx,
    input [`JRT_ADDR_W-7:0]   s_probe_line,
    input [            2:0]   s_dec_valid,
    input [3*`JRT_PROVE_MSHR_W-1:0] s_dec_id,
    input                     s_next_fill,
    input [`JRT_PROVE_MSHR_W-1:0]   s_next_fill_id,
    input                     s_walk_done_valid,
    input [`JRT_PROVE_MSHR_W-1:0]   s_walk_done_id,
    input                     s_walk_done_error,
    input                     m_rd_ready,
    input [ `JRT_NUM_CTX-1:0] s_rd_room,
    input [ `JRT_NUM_CTX-1:0] s_drop_ctx
);

  localparam ID_W = `JRT_PROVE_MSHR_W;
  localparam NUM = 1 << ID_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CAP_W = `JRT_CAP_W;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam SET_W = `JRT_SET_W;
  localparam COUNT_W = `JRT_SLOT_CNT_W;

  wire                          free_valid;
  wire [               ID_W-1:0] free_id;
  wire [              CAP_W-1:0] free_count;
  wire [              CAP_W-1:0] free_now;
  wire                          probe_hit;
  wire [               ID_W-1:0] probe_id;
  wire [              SET_W-1:0] fill_set;
  wire [                    2:0] fill_way;
  wire [              CTX_W-1:0] fill_ctx;
  wire [          `JRT_SETS-1:0] fill_set_hot;
  wire [          `JRT_WAYS-1:0] fill_way_hot;
  wire                          release_valid;
  wire [              SET_W-1:0] release_set;
  wire [                    2:0] release_way;
  wire [                NUM-1:0] closed;
  wire [          NUM*CTX_W-1:0] mshr_ctx;
  wire [      NUM_CTX*CAP_W-1:0] held;
  wire                          rd_valid;
  wire [               ID_W-1:0] rd_id;
  wire [              CTX_W-1:0] rd_ctx;
  wire [        `JRT_ADDR_W-1:0] rd_addr;
  wire                          drop_valid;
  wire [               ID_W-1:0] drop_id;

  // Fills are announced a cycle ahead, as by the AXI master
  reg                           fill_valid_reg;
  reg [                ID_W-1:0] fill_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= s_next_fill;
    end
    fill_id_reg <= s_next_fill_id;
  end

  // A drop closes its MSHR like a fill, in a cycle without one, as in the node cache
  wire                          close_valid = fill_valid_reg || drop_valid;
  wire [               ID_W-1:0] close_id = fill_valid_reg ? fill_id_reg : drop_id;

  jrt_mshr #(
      .NUM (NUM),
      .ID_W(ID_W)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_free_valid     (free_valid),
      .m_free_id        (free_id),
      .m_free_count     (free_count),
      .m_free_now       (free_now),
      .s_alloc_valid    (s_alloc_valid),
      .s_alloc_id       (s_alloc_id),
      .s_alloc_ctx      (s_alloc_ctx),
      .s_alloc_line     (s_alloc_line),
      .s_alloc_way      (s_alloc_way),
      .s_inc_valid      (s_inc_valid),
      .s_inc_id         (s_inc_id),
      .s_probe_ctx      (s_probe_ctx),
      .s_probe_line     (s_probe_line),
      .m_probe_hit      (probe_hit),
      .m_probe_id       (probe_id),
      .s_dec_valid      (s_dec_valid),
      .s_dec_id         (s_dec_id),
      .s_next_fill      (s_next_fill),
      .s_next_fill_id   (s_next_fill_id),
      .s_fill_valid     (close_valid),
      .s_fill_id        (close_id),
      .m_fill_set       (fill_set),
      .m_fill_way       (fill_way),
      .m_fill_ctx       (fill_ctx),
      .m_fill_set_hot   (fill_set_hot),
      .m_fill_way_hot   (fill_way_hot),
      .s_walk_done_valid(s_walk_done_valid),
      .s_walk_done_id   (s_walk_done_id),
      .s_walk_done_error(s_walk_done_error),
      .m_release_valid  (release_valid),
      .m_release_set    (release_set),
      .m_release_way    (release_way),
      .m_closed         (closed),
      .m_ctx            (mshr_ctx),
      .m_held           (held),
      .m_rd_valid       (rd_valid),
      .m_rd_ready       (m_rd_ready),
      .m_rd_id          (rd_id),
      .m_rd_ctx         (rd_ctx),
      .m_rd_addr        (rd_addr),
      .s_rd_room        (s_rd_room),
      .s_drop_ctx       (s_drop_ctx),
      .s_drop_ok        (!fill_valid_reg),
      .m_drop_valid     (drop_valid),
      .m_drop_id        (drop_id)
  );

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) assume (rst_n == !first_reg);

  // Shadow of every MSHR
  reg                busy_reg  [0:NUM-1];
  reg                sent_reg  [0:NUM-1];
  reg                read_reg  [0:NUM-1];
  reg                filled_reg[0:NUM-1];
  reg                walked_reg[0:NUM-1];
  reg  [COUNT_W-1:0] chain_reg [0:NUM-1];
  reg  [  CTX_W-1:0] ctx_reg   [0:NUM-1];
  reg  [ LINE_W-1:0] line_reg  [0:NUM-1];
  reg  [        2:0] way_reg   [0:NUM-1];

  integer i;
  integer k;

  // Rays joining and leaving each chain this cycle
  reg [1:0] joins[0:NUM-1];
  reg [1:0] leaves[0:NUM-1];
  reg [NUM-1:0] released;
  reg [ID_W:0] release_matches;
  reg [CAP_W-1:0] held_count[0:NUM_CTX-1];
  reg all_busy;

  always @(*) begin
    released = {NUM{1'b0}};
    release_matches = {(ID_W + 1) {1'b0}};
    all_busy = 1'b1;
    for (i = 0; i < NUM; i = i + 1) begin
      joins[i]  = 2'd0;
      leaves[i] = 2'd0;
      for (k = 0; k < 3; k = k + 1) begin
        if (s_inc_valid[k] && s_inc_id[k*ID_W+:ID_W] == i[ID_W-1:0]) joins[i] = joins[i] + 2'd1;
      end
      for (k = 0; k < 3; k = k + 1) begin
        if (s_dec_valid[k] && s_dec_id[k*ID_W+:ID_W] == i[ID_W-1:0]) leaves[i] = leaves[i] + 2'd1;
      end
      if (busy_reg[i] && release_valid && line_reg[i][SET_W-1:0] == release_set &&
          way_reg[i] == release_way) begin
        released[i] = 1'b1;
        release_matches = release_matches + 1'b1;
      end
      all_busy = all_busy & busy_reg[i];
    end
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      held_count[k] = {CAP_W{1'b0}};
      for (i = 0; i < NUM; i = i + 1) begin
        if (busy_reg[i] && ctx_reg[i] == k[CTX_W-1:0]) held_count[k] = held_count[k] + 1'b1;
      end
    end
  end

  // Lines of two sets and a few tags, so that allocations meet often
  always @(*) begin
    if (s_alloc_valid) begin
      assume (s_alloc_line[LINE_W-1:SET_W+2] == {(LINE_W - SET_W - 2) {1'b0}});
      assume (s_alloc_line[SET_W-1:1] == {(SET_W - 1) {1'b0}});
    end
  end

  // Cache side of the contract
  always @(*) begin
    if (rst_n) begin
      if (s_alloc_valid) begin
        assume (free_valid && s_alloc_id == free_id);
        for (i = 0; i < NUM; i = i + 1) begin
          if (busy_reg[i]) begin
            assume ({line_reg[i][SET_W-1:0], way_reg[i]} != {s_alloc_line[SET_W-1:0], s_alloc_way});
            assume ({ctx_reg[i], line_reg[i]} != {s_alloc_ctx, s_alloc_line});
          end
        end
      end
      for (i = 0; i < NUM; i = i + 1) begin
        if (joins[i] != 2'd0) begin
          assume (busy_reg[i] && !walked_reg[i]);
          assume (!(s_walk_done_valid && s_walk_done_id == i[ID_W-1:0]));
          assume ({{(COUNT_W - 2) {1'b0}}, joins[i]} + chain_reg[i] <= `JRT_NUM_SLOTS);
        end
        if (leaves[i] != 2'd0) begin
          assume (busy_reg[i] && {{(COUNT_W - 2) {1'b0}}, leaves[i]} <= chain_reg[i]);
        end
      end
      if (fill_valid_reg) begin
        assume (busy_reg[fill_id_reg] && read_reg[fill_id_reg] && !filled_reg[fill_id_reg]);
      end
      if (s_walk_done_valid) begin
        assume (busy_reg[s_walk_done_id] && filled_reg[s_walk_done_id] && !walked_reg[s_walk_done_id]);
        assume (leaves[s_walk_done_id] == 2'd0);
      end
    end
  end

  // Checks over every MSHR and context
  reg unsettled_release;
  reg closed_wrong;
  reg context_wrong;
  reg held_wrong;

  always @(*) begin
    unsettled_release = 1'b0;
    closed_wrong = 1'b0;
    context_wrong = 1'b0;
    held_wrong = 1'b0;
    for (i = 0; i < NUM; i = i + 1) begin
      if (released[i] && !(walked_reg[i] && chain_reg[i] == {COUNT_W{1'b0}})) begin
        unsettled_release = 1'b1;
      end
      if (busy_reg[i] && closed[i] != filled_reg[i]) closed_wrong = 1'b1;
      if (busy_reg[i] && mshr_ctx[i*CTX_W+:CTX_W] != ctx_reg[i]) context_wrong = 1'b1;
    end
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      if (held[k*CAP_W+:CAP_W] != held_count[k]) held_wrong = 1'b1;
    end
  end

  // Properties
  always @(*) begin
    if (rst_n && !first_reg) begin
      // A read goes out once per allocation, for its own line and context
      if (rd_valid && m_rd_ready) begin
        read_once : assert (busy_reg[rd_id] && !sent_reg[rd_id]);
        read_line : assert (rd_ctx == ctx_reg[rd_id] && rd_addr == {line_reg[rd_id], 6'd0});
      end

      // Released only when the chain has been walked and every ray has left it
      if (release_valid) begin
        release_known : assert (release_matches == {{ID_W{1'b0}}, 1'b1});
      end
      release_settled : assert (!unsettled_release);
      closed_on_fill : assert (!closed_wrong);
      context_kept : assert (!context_wrong);

      // Free MSHRs and the per-context cap count
      free_known : assert (free_valid == !all_busy);
      if (free_valid) begin
        free_not_busy : assert (!busy_reg[free_id]);
      end
      held_matches : assert (!held_wrong);
      // Only an unsent read of a resetting context is dropped, and never beside a fill
      if (drop_valid) begin
        drop_unsent : assert (busy_reg[drop_id] && !sent_reg[drop_id] && !filled_reg[drop_id] &&
                              s_drop_ctx[ctx_reg[drop_id]] && !fill_valid_reg);
      end
      if (fill_valid_reg) begin
        fill_way_kept : assert (fill_set == line_reg[fill_id_reg][SET_W-1:0] && fill_way == way_reg[fill_id_reg]);
      end
      // A drop's line, way and context come from the same early read
      if (close_valid) begin
        close_kept : assert (fill_set == line_reg[close_id][SET_W-1:0] && fill_way == way_reg[close_id] &&
                             fill_ctx == ctx_reg[close_id]);
        close_hot : assert (fill_set_hot == ({{(`JRT_SETS - 1) {1'b0}}, 1'b1} << fill_set) &&
                            fill_way_hot == ({{(`JRT_WAYS - 1) {1'b0}}, 1'b1} << fill_way));
      end
    end
  end

  // Invariants for the induction: the MSHRs agree with the shadow, and an
  // unsent read is in at most one of the pending set, the offer register and
  // the drop stage
  reg shadow_wrong;
  reg request_wrong;
  reg ways_shared;

  always @(*) begin
    shadow_wrong  = 1'b0;
    request_wrong = 1'b0;
    ways_shared   = 1'b0;
    for (i = 0; i < NUM; i = i + 1) begin
      if (u_mshr.busy_reg[i] != busy_reg[i] || u_mshr.closed_reg[i] != filled_reg[i] ||
          u_mshr.walked_reg[i] != walked_reg[i] || u_mshr.count_reg[i] != chain_reg[i]) begin
        shadow_wrong = 1'b1;
      end
      if (busy_reg[i] && (u_mshr.ctx_reg[i] != ctx_reg[i] || u_mshr.line_reg[i] != line_reg[i] ||
                          u_mshr.way_reg[i] != way_reg[i])) begin
        shadow_wrong = 1'b1;
      end
      if ((walked_reg[i] && !filled_reg[i]) || (filled_reg[i] && !sent_reg[i]) ||
          (read_reg[i] && !sent_reg[i])) begin
        shadow_wrong = 1'b1;
      end
      if (u_mshr.request_reg[i] && !(busy_reg[i] && !sent_reg[i] && !filled_reg[i])) begin
        request_wrong = 1'b1;
      end
      for (k = 0; k < NUM; k = k + 1) begin
        if (i != k && busy_reg[i] && busy_reg[k] &&
            {line_reg[i][SET_W-1:0], way_reg[i]} == {line_reg[k][SET_W-1:0], way_reg[k]}) begin
          ways_shared = 1'b1;
        end
      end
    end
  end

  wire [ID_W-1:0] staged_id = u_mshr.drop_staged_id_reg;

  always @(*) begin
    if (rst_n && !first_reg) begin
      shadow_kept : assert (!shadow_wrong);
      request_kept : assert (!request_wrong);
      ways_apart : assert (!ways_shared);
      if (rd_valid) begin
        offer_unsent : assert (busy_reg[rd_id] && !sent_reg[rd_id] && !filled_reg[rd_id] &&
                               !u_mshr.request_reg[rd_id] && rd_ctx == ctx_reg[rd_id] &&
                               rd_addr == {line_reg[rd_id], 6'd0});
      end
      if (u_mshr.drop_staged_reg) begin
        staged_unsent : assert (busy_reg[staged_id] && !sent_reg[staged_id] && !filled_reg[staged_id] &&
                                !u_mshr.request_reg[staged_id] && !(rd_valid && rd_id == staged_id));
      end
    end
  end

  // Shadow update
  always @(posedge clk) begin
    for (i = 0; i < NUM; i = i + 1) begin
      if (!rst_n) begin
        busy_reg[i]   <= 1'b0;
        sent_reg[i]   <= 1'b0;
        read_reg[i]   <= 1'b0;
        filled_reg[i] <= 1'b0;
        walked_reg[i] <= 1'b0;
        chain_reg[i]  <= {COUNT_W{1'b0}};
      end else if (s_alloc_valid && s_alloc_id == i[ID_W-1:0]) begin
        busy_reg[i]   <= 1'b1;
        sent_reg[i]   <= 1'b0;
        read_reg[i]   <= 1'b0;
        filled_reg[i] <= 1'b0;
        walked_reg[i] <= 1'b0;
        chain_reg[i]  <= {COUNT_W{1'b0}};
        ctx_reg[i]    <= s_alloc_ctx;
        line_reg[i]   <= s_alloc_line;
        way_reg[i]    <= s_alloc_way;
      end else begin
        if (released[i]) busy_reg[i] <= 1'b0;
        if (rd_valid && m_rd_ready && rd_id == i[ID_W-1:0]) begin
          sent_reg[i] <= 1'b1;
          read_reg[i] <= 1'b1;
        end
        if (drop_valid && drop_id == i[ID_W-1:0]) begin
          sent_reg[i]   <= 1'b1;
          filled_reg[i] <= 1'b1;
        end
        if (fill_valid_reg && fill_id_reg == i[ID_W-1:0]) filled_reg[i] <= 1'b1;
        if (s_walk_done_valid && s_walk_done_id == i[ID_W-1:0]) begin
          walked_reg[i] <= 1'b1;
        end
        if (s_walk_done_valid && s_walk_done_id == i[ID_W-1:0] && s_walk_done_error) begin
          chain_reg[i] <= {COUNT_W{1'b0}};
        end else begin
          chain_reg[i] <= chain_reg[i] + {{(COUNT_W - 2) {1'b0}}, joins[i]} -
              {{(COUNT_W - 2) {1'b0}}, leaves[i]};
        end
      end
    end
  end

endmodule
