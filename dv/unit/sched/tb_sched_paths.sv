// Issue turns and path escalation of jrt_sched_paths against a model of the wait order
`timescale 1ns / 1ps
`include "jrt_defs.vh"

module sched_paths_bench #(
    parameter NUM_PATH = 1,
    parameter CYCLES   = 20000
) (
    input             clk,
    input             rst_n,
    input      [31:0] seed,
    output reg        done,
    output integer    failed
);
  localparam AGE_W = 11;
  localparam NUM_SRC = NUM_PATH + 1;

  reg stall = 1'b0;
  reg [`JRT_ESC_AGE_W-1:0] esc_age = 10'd1;
  reg pick_valid = 1'b0;
  reg pick_escalated = 1'b0;
  reg oldest_valid = 1'b0;
  reg [AGE_W-1:0] oldest_age = {AGE_W{1'b0}};
  reg [NUM_PATH-1:0] path_valid = {NUM_PATH{1'b0}};
  reg [NUM_PATH*AGE_W-1:0] path_age = {NUM_PATH * AGE_W{1'b0}};

  wire pick_ready;
  wire [NUM_PATH-1:0] path_take;
  wire path_escalated;

  jrt_sched_paths #(
      .NUM_PATH(NUM_PATH),
      .AGE_W   (AGE_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_stall         (stall),
      .s_esc_age       (esc_age),
      .s_pick_valid    (pick_valid),
      .s_pick_escalated(pick_escalated),
      .s_oldest_valid  (oldest_valid),
      .s_oldest_age    (oldest_age),
      .m_pick_ready    (pick_ready),
      .s_path_valid    (path_valid),
      .s_path_age      (path_age),
      .m_path_take     (path_take),
      .m_path_escalated(path_escalated)
  );

  integer cycle;
  integer k;
  integer mode;
  integer span;
  integer turn;
  integer winner;
  integer source;
  reg path_due;
  reg [AGE_W-1:0] due_age;
  reg [NUM_PATH-1:0] want_take;
  reg want_ready;
  reg want_escalated;
  reg either;
  reg [NUM_PATH-1:0] oldest_paths;

  // Cases that must each come up, or the run checked too little
  integer path_escalations;
  integer older_picks;
  integer tied;
  integer path_turns;
  integer pick_turns;
  integer stalls;
  integer later_path_escalations;

  task automatic report(input string what);
    failed = failed + 1;
    if (failed <= 10)
      $display("sched-paths: FAIL %0d paths seed %0d cycle %0d: %s; stall %0b esc_age %0d pick %0b escalated %0b oldest %0b/%0d paths %b ages %h turn %0d; expected take %b ready %0b escalated %0b, got take %b ready %0b escalated %0b",
               NUM_PATH, seed, cycle, what, stall, esc_age, pick_valid, pick_escalated, oldest_valid, oldest_age,
               path_valid, path_age, turn, want_take, want_ready, want_escalated, path_take, pick_ready,
               path_escalated);
  endtask

  initial begin
    done = 1'b0;
    failed = 0;
    path_escalations = 0;
    older_picks = 0;
    tied = 0;
    path_turns = 0;
    pick_turns = 0;
    stalls = 0;
    later_path_escalations = 0;
    turn = 0;
    mode = 0;
    @(posedge rst_n);
    void'($urandom(seed + NUM_PATH));

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);

      // New inputs
      // Blocks of 400 cycles keep one escalation age. Mode 0 keeps every path head
      // young, so the turns run long enough to rotate. Mode 2 keeps every path full.
      if (cycle % 400 == 0) begin
        esc_age = 10'd1 + 10'($urandom % 300);
        mode = $urandom % 3;
      end
      span = 2 * esc_age + 2;
      stall = $urandom % 12 == 0;
      for (k = 0; k < NUM_PATH; k = k + 1) begin
        path_valid[k] = mode == 2 || $urandom % 4 != 0;
        path_age[k*AGE_W+:AGE_W] = mode == 0 ? AGE_W'($urandom % esc_age) : AGE_W'($urandom % span);
      end
      oldest_valid = $urandom % 2 == 0;
      oldest_age = AGE_W'($urandom % span);
      if ($urandom % 8 == 0) oldest_age = path_age[($urandom%NUM_PATH)*AGE_W+:AGE_W];
      pick_escalated = oldest_valid && oldest_age >= AGE_W'(esc_age);
      pick_valid = pick_escalated || $urandom % 4 != 0;
      #1;

      // Oldest path head
      path_due = 1'b0;
      due_age = {AGE_W{1'b0}};
      for (k = 0; k < NUM_PATH; k = k + 1)
        if (path_valid[k] && path_age[k*AGE_W+:AGE_W] >= due_age) due_age = path_age[k*AGE_W+:AGE_W];
      oldest_paths = {NUM_PATH{1'b0}};
      for (k = 0; k < NUM_PATH; k = k + 1) begin
        oldest_paths[k] = path_valid[k] && path_age[k*AGE_W+:AGE_W] == due_age;
        if (oldest_paths[k] && due_age >= AGE_W'(esc_age)) path_due = 1'b1;
      end

      // Expected issue
      // A due path head issues unless the escalated pick is older. At equal ages
      // the wait order allows either, and both leave the turn where it is.
      either = 1'b0;
      winner = -1;
      want_take = {NUM_PATH{1'b0}};
      want_escalated = 1'b0;
      want_ready = 1'b0;
      if (stall) begin
        stalls = stalls + 1;
      end else if (path_due && (!pick_escalated || due_age > oldest_age)) begin
        want_escalated = 1'b1;
        want_take = oldest_paths;
      end else if (path_due && due_age == oldest_age) begin
        either = 1'b1;
        want_ready = 1'b1;
        want_take = oldest_paths;
        want_escalated = 1'b1;
      end else if (pick_escalated) begin
        want_ready = 1'b1;
      end else begin
        for (k = NUM_SRC - 1; k >= 0; k = k - 1) begin
          source = (turn + k) % NUM_SRC;
          if (source == 0 ? pick_valid : path_valid[source-1]) winner = source;
        end
        want_ready = winner <= 0;
        if (winner > 0) want_take[winner-1] = 1'b1;
      end

      // Compare
      if (either) begin
        tied = tied + 1;
        if (pick_ready ? (path_take != 0 || path_escalated) :
            (!$onehot(path_take) || (path_take & ~want_take) != 0 || !path_escalated))
          report("tie between a path head and the escalated pick");
      end else if (want_escalated) begin
        path_escalations = path_escalations + 1;
        if (NUM_PATH > 1 && !want_take[0]) later_path_escalations = later_path_escalations + 1;
        if (!$onehot(path_take) || (path_take & ~want_take) != 0 || pick_ready || !path_escalated)
          report("a path head past the escalation age did not issue");
      end else if (path_take != want_take || pick_ready != want_ready || path_escalated) begin
        report(pick_escalated ? "the escalated pick did not issue" : "wrong issue turn");
      end
      if (!stall && pick_escalated && path_due && due_age < oldest_age) older_picks = older_picks + 1;
      if (winner > 0) path_turns = path_turns + 1;
      if (winner == 0) pick_turns = pick_turns + 1;

      if (winner >= 0) turn = (winner + 1) % NUM_SRC;
    end

    if (path_escalations == 0 || older_picks == 0 || tied == 0 || path_turns == 0 || pick_turns == 0 ||
        stalls == 0 || (NUM_PATH > 1 && later_path_escalations == 0)) begin
      $display("sched-paths: FAIL %0d paths seed %0d: a case never came up (%0d path escalations, %0d of them past path 0, %0d older picks, %0d ties, %0d path turns, %0d pick turns, %0d stalls)",
               NUM_PATH, seed, path_escalations, later_path_escalations, older_picks, tied, path_turns, pick_turns,
               stalls);
      failed = failed + 1;
    end
    $display("sched-paths: %0d paths, %0d cycles: %0d path escalations, %0d older escalated picks, %0d ties, %0d path turns, %0d pick turns, %0d stalls, %0d failed",
             NUM_PATH, CYCLES, path_escalations, older_picks, tied, path_turns, pick_turns, stalls, failed);
    done = 1'b1;
  end
endmodule

module tb_sched_paths;
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [31:0] seed = 32'd1;

  wire one_done;
  wire three_done;
  integer one_failed;
  integer three_failed;
  integer passed;

  // One path is box issue's size, three exercise the oldest-path search
  sched_paths_bench #(
      .NUM_PATH(1)
  ) one_path (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (one_done),
      .failed(one_failed)
  );

  sched_paths_bench #(
      .NUM_PATH(3)
  ) three_paths (
      .clk   (clk),
      .rst_n (rst_n),
      .seed  (seed),
      .done  (three_done),
      .failed(three_failed)
  );

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (one_done && three_done);
    passed = 0;
    if (one_failed == 0) passed = passed + 1;
    if (three_failed == 0) passed = passed + 1;
    $display("sched-paths: %0d passed, %0d failed", passed, 2 - passed);
    if (one_failed != 0 || three_failed != 0) $fatal(1, "sched-paths: seed %0d failed", seed);
    $finish;
  end
endmodule
