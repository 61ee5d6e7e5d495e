`timescale 1ns / 10ps

// Divider pool netlist against the unit test's vectors
module jrt_div_gate_tb;

  localparam ENGINES = 6;
  localparam TAG_W = 12;
  localparam TAGS = 1 << TAG_W;
  localparam LATENCY = 8;
  localparam MAX_VECTORS = 1 << 16;
  localparam SATURATION_WARMUP = 100;
  localparam SATURATION_WINDOW = 1200;
  localparam MAX_FAIL_PRINTS = 20;

  reg clk;
  reg rst_n;

  reg [31:0] vector_a[0:MAX_VECTORS-1];
  reg [31:0] vector_b[0:MAX_VECTORS-1];
  reg [31:0] vector_q[0:MAX_VECTORS-1];
  reg [3:0] vector_kind[0:MAX_VECTORS-1];
  integer vector_count;
  integer next_vector;

  // Requester 0 is setup, 1 is commit
  reg request_valid[0:1];
  reg [31:0] request_a[0:1];
  reg [31:0] request_b[0:1];
  reg [TAG_W-1:0] request_tag[0:1];
  integer request_vector[0:1];
  integer request_gap[0:1];
  integer accepted[0:1];

  // Outstanding divides by requester and tag
  reg outstanding[0:2*TAGS-1];
  integer outstanding_vector[0:2*TAGS-1];
  integer outstanding_cycle[0:2*TAGS-1];
  integer outstanding_count;

  integer seed;
  integer random_state;
  integer cycle;
  integer passed;
  integer failed;
  integer busy_cycles;
  integer setup_fire;
  integer commit_fire;
  integer feeding;
  integer saturate;

  wire s_setup_ready;
  wire s_commit_ready;
  wire m_setup_valid;
  wire m_commit_valid;
  wire [31:0] m_setup_q;
  wire [31:0] m_commit_q;
  wire [TAG_W-1:0] m_setup_tag;
  wire [TAG_W-1:0] m_commit_tag;
  wire [ENGINES-1:0] m_busy;

  jrt_div_pool dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_setup_valid (request_valid[0]),
      .s_setup_ready (s_setup_ready),
      .s_setup_a     (request_a[0]),
      .s_setup_b     (request_b[0]),
      .s_setup_tag   (request_tag[0]),
      .m_setup_valid (m_setup_valid),
      .m_setup_q     (m_setup_q),
      .m_setup_tag   (m_setup_tag),
      .s_commit_valid(request_valid[1]),
      .s_commit_ready(s_commit_ready),
      .s_commit_a    (request_a[1]),
      .s_commit_b    (request_b[1]),
      .s_commit_tag  (request_tag[1]),
      .m_commit_valid(m_commit_valid),
      .m_commit_q    (m_commit_q),
      .m_commit_tag  (m_commit_tag),
      .m_busy        (m_busy)
  );

  task fail;
    input [8*120-1:0] text;
    begin
      failed = failed + 1;
      if (failed <= MAX_FAIL_PRINTS) $display("FAIL seed=%0d cycle=%0d: %0s", seed, cycle, text);
    end
  endtask

  task check;
    input ok;
    input [8*120-1:0] text;
    begin
      if (ok) passed = passed + 1;
      else fail(text);
    end
  endtask

  task load_vectors;
    input [8*256-1:0] path;
    integer file;
    integer count;
    integer fields;
    reg [31:0] a;
    reg [31:0] b;
    reg [31:0] q;
    integer kind;
    begin
      vector_count = 0;
      file = $fopen(path, "r");
      if (file == 0) begin
        $display("div-gate: cannot open vectors '%0s'", path);
        $finish;
      end
      fields = $fscanf(file, "%d\n", count);
      fields = 4;
      while (fields == 4 && vector_count < MAX_VECTORS) begin
        fields = $fscanf(file, "%h %h %h %d\n", a, b, q, kind);
        if (fields == 4) begin
          vector_a[vector_count] = a;
          vector_b[vector_count] = b;
          vector_q[vector_count] = q;
          vector_kind[vector_count] = kind;
          vector_count = vector_count + 1;
        end
      end
      $fclose(file);
      if (vector_count != count) begin
        $display("div-gate: read %0d of %0d vectors from '%0s'", vector_count, count, path);
        $finish;
      end
    end
  endtask

  task refill;
    input integer index;
    integer tag;
    begin
      if (!request_valid[index] && feeding && next_vector < vector_count && (saturate || ($random(
              random_state
          ) & 1023) >= request_gap[index])) begin
        tag = $random(random_state) & (TAGS - 1);
        while (outstanding[index*TAGS+tag]) tag = $random(random_state) & (TAGS - 1);
        request_valid[index]  = 1'b1;
        request_a[index]      = vector_a[next_vector];
        request_b[index]      = vector_b[next_vector];
        request_tag[index]    = tag;
        request_vector[index] = next_vector;
        next_vector           = next_vector + 1;
      end
    end
  endtask

  task take_result;
    input integer index;
    input valid;
    input [31:0] q;
    input [TAG_W-1:0] tag;
    integer entry;
    integer latency;
    integer vector;
    begin
      entry = index * TAGS + tag;
      if (valid === 1'bx) begin
        fail("result valid is unknown");
      end else if (valid) begin
        if (!outstanding[entry]) begin
          fail("result with a tag that is not outstanding");
        end else begin
          vector  = outstanding_vector[entry];
          latency = cycle - outstanding_cycle[entry];
          if (q !== vector_q[vector] || latency != LATENCY) begin
            failed = failed + 1;
            if (failed <= MAX_FAIL_PRINTS)
              $display(
                  "FAIL seed=%0d cycle=%0d: requester %0d tag=%03x class=%0d a=%08x b=%08x expected=%08x got=%08x latency=%0d",
                  seed,
                  cycle,
                  index,
                  tag,
                  vector_kind[vector],
                  vector_a[vector],
                  vector_b[vector],
                  vector_q[vector],
                  q,
                  latency
              );
          end else begin
            passed = passed + 1;
          end
          outstanding[entry] = 1'b0;
          outstanding_count  = outstanding_count - 1;
        end
      end
    end
  endtask

  task accept;
    input integer index;
    integer entry;
    begin
      entry                     = index * TAGS + request_tag[index];
      outstanding[entry]        = 1'b1;
      outstanding_vector[entry] = request_vector[index];
      outstanding_cycle[entry]  = cycle;
      outstanding_count         = outstanding_count + 1;
      accepted[index]           = accepted[index] + 1;
      request_valid[index]      = 1'b0;
    end
  endtask

  // One cycle: drive after the falling edge, sample just before the rising edge
  task step;
    begin
      refill(0);
      refill(1);
      #1;
      if (m_setup_valid === 1'b1 && m_commit_valid === 1'b1) fail("two results in one cycle");
      take_result(0, m_setup_valid, m_setup_q, m_setup_tag);
      take_result(1, m_commit_valid, m_commit_q, m_commit_tag);
      if (rst_n && ((^m_busy) === 1'bx || (^{s_setup_ready, s_commit_ready}) === 1'bx))
        fail("ready or busy unknown out of reset");
      busy_cycles = (m_busy == {ENGINES{1'b1}}) ? busy_cycles + 1 : busy_cycles;
      setup_fire  = request_valid[0] && s_setup_ready === 1'b1;
      commit_fire = request_valid[1] && s_commit_ready === 1'b1;
      @(posedge clk);
      if (setup_fire) accept(0);
      if (commit_fire) accept(1);
      cycle = cycle + 1;
      @(negedge clk);
    end
  endtask

  task drain;
    integer i;
    begin
      feeding = 0;
      for (i = 0; i < 64 && (request_valid[0] || request_valid[1]); i = i + 1) step;
      for (i = 0; i < LATENCY + 2; i = i + 1) step;
      check(!request_valid[0] && !request_valid[1], "request never accepted");
      check(outstanding_count == 0, "divides never returned");
      feeding = 1;
    end
  endtask

  task reset_cycles;
    input integer cycles;
    integer i;
    begin
      rst_n = 1'b0;
      for (i = 0; i < cycles; i = i + 1) begin
        #1;
        if (i > 0) check(s_setup_ready === 1'b0 && s_commit_ready === 1'b0, "ready high in reset");
        @(posedge clk);
        @(negedge clk);
      end
      rst_n = 1'b1;
    end
  endtask

  task traffic;
    input integer cycles;
    integer i;
    begin
      for (i = 0; i < cycles && next_vector < vector_count; i = i + 1) begin
        if (i % 97 == 0) begin
          request_gap[0] = ($random(random_state) & 3) * 256;
          request_gap[1] = ($random(random_state) & 3) * 256;
        end
        step;
      end
    end
  endtask

  task saturation;
    integer i;
    integer accepted_before;
    integer setup_before;
    integer full_before;
    integer window_accepted;
    integer window_setup;
    integer window_full;
    begin
      saturate = 1;
      for (i = 0; i < SATURATION_WARMUP; i = i + 1) step;
      accepted_before = accepted[0] + accepted[1];
      setup_before    = accepted[0];
      full_before     = busy_cycles;
      for (i = 0; i < SATURATION_WINDOW; i = i + 1) step;
      window_accepted = accepted[0] + accepted[1] - accepted_before;
      window_setup    = accepted[0] - setup_before;
      window_full     = busy_cycles - full_before;
      $display(
          "div-gate: saturation over %0d cycles: %0d divides, all engines busy in %0d cycles, setup %0d",
          SATURATION_WINDOW, window_accepted, window_full, window_setup);
      check(window_accepted == SATURATION_WINDOW, "saturation below one divide per cycle");
      check(window_full == SATURATION_WINDOW, "engines not all busy under saturation");
      check(window_setup * 2 == window_accepted, "requesters not served half each");
      saturate = 0;
    end
  endtask

  task reset_under_traffic;
    begin
      request_gap[0] = 200;
      request_gap[1] = 200;
      traffic(40);
      reset_cycles(2);
      request_valid[0]  = 1'b0;
      request_valid[1]  = 1'b0;
      outstanding_count = 0;
      clear_outstanding;

      // Closed in the cycle that samples reset high, open in the next
      #1;
      check(s_setup_ready === 1'b0 && s_commit_ready === 1'b0,
            "ready high in the cycle leaving reset");
      @(posedge clk);
      cycle = cycle + 1;
      @(negedge clk);
      #1;
      check(s_setup_ready === 1'b1 && s_commit_ready === 1'b1,
            "not ready in the first cycle after reset");
      drain;
    end
  endtask

  task clear_outstanding;
    integer i;
    begin
      for (i = 0; i < 2 * TAGS; i = i + 1) outstanding[i] = 1'b0;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  initial begin : run
    reg [8*256-1:0] path;
    integer directed;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("div-gate: no +vectors= given");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = seed;
    load_vectors(path);

    cycle             = 0;
    passed            = 0;
    failed            = 0;
    busy_cycles       = 0;
    next_vector       = 0;
    outstanding_count = 0;
    feeding           = 1;
    saturate          = 0;
    accepted[0]       = 0;
    accepted[1]       = 0;
    request_valid[0]  = 1'b0;
    request_valid[1]  = 1'b0;
    request_a[0]      = 32'd0;
    request_a[1]      = 32'd0;
    request_b[0]      = 32'd0;
    request_b[1]      = 32'd0;
    request_tag[0]    = {TAG_W{1'b0}};
    request_tag[1]    = {TAG_W{1'b0}};
    clear_outstanding;

    @(negedge clk);
    reset_cycles(4);

    // Directed cases, then a third of the random ones
    directed = 0;
    while (directed < vector_count && vector_kind[directed] == 0) directed = directed + 1;
    request_gap[0] = 300;
    request_gap[1] = 300;
    while (next_vector < directed) step;
    drain;
    while (next_vector < directed + (vector_count - directed) / 3) traffic(1000);
    drain;

    saturation;
    drain;

    reset_under_traffic;

    while (next_vector < vector_count) traffic(1000);
    drain;

    $display("div-gate: %0d vectors used, %0d cycles, setup %0d and commit %0d requests",
             next_vector, cycle, accepted[0], accepted[1]);
    $display("div-gate: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || next_vector != vector_count) $fatal(1, "div-gate: failed");
    $finish;
  end

endmodule
