// Leaf issue turns between the scheduler's pick, fill reissues and held records
// while the line queue room comes and goes
`timescale 1ns / 1ps
`include "jrt_defs.vh"

module tb_leaf_pick;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam AGE_W = 11;
  localparam RAYS = 24;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg pick_valid = 1'b0;
  reg [SLOT_W-1:0] pick_slot = {SLOT_W{1'b0}};
  reg reissue_valid = 1'b0;
  reg [SLOT_W-1:0] reissue_slot = {SLOT_W{1'b0}};
  reg hold_valid = 1'b0;
  reg [SLOT_W-1:0] hold_slot = {SLOT_W{1'b0}};
  reg room = 1'b1;
  reg [`JRT_ESC_AGE_W-1:0] esc_age = {`JRT_ESC_AGE_W{1'b1}};

  wire pick_ready;
  wire issue_valid;
  wire [SLOT_W-1:0] issue_slot;
  wire issue_reissue;
  wire issue_hold;
  wire issue_escalated;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_leaf_pick #(
      .AGE_W(AGE_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_weight         ({NUM_CTX{4'd1}}),
      .s_esc_age        (esc_age),
      .s_pick_valid     (pick_valid),
      .s_pick_ready     (pick_ready),
      .s_pick_slot      (pick_slot),
      .s_pick_age       ({AGE_W{1'b0}}),
      .s_oldest_valid   (1'b0),
      .s_oldest_age     ({AGE_W{1'b0}}),
      .s_reissue_valid  (reissue_valid),
      .s_reissue_slot   (reissue_slot),
      .s_hold_valid     (hold_valid),
      .s_hold_slot      (hold_slot),
      .s_hold_ctx       ({`JRT_CTX_W{1'b0}}),
      .m_hold_any       (),
      .s_room           (room),
      .s_inst_room      (1'b1),
      .m_issue_valid    (issue_valid),
      .m_issue_slot     (issue_slot),
      .m_issue_reissue  (issue_reissue),
      .m_issue_hold     (issue_hold),
      .m_issue_escalated(issue_escalated),
      .m_issue_age      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always #5 clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer gap;
  integer index;
  integer issues;
  integer count[0:2];
  integer path;
  integer last_path;
  integer repeats;
  integer escalated;
  integer next_slot[0:2];

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill the reissue queue and the held lists, with the pick always offered
    for (index = 0; index < RAYS; index = index + 1) begin
      reissue_valid = 1'b1;
      reissue_slot = index;
      hold_valid = 1'b1;
      hold_slot = 100 + index;
      room = 1'b0;
      @(negedge clk);
    end
    reissue_valid = 1'b0;
    hold_valid = 1'b0;
    pick_valid = 1'b1;
    pick_slot = 8'd200;

    // Room comes back once every gap cycles; the paths must still take turns
    for (gap = 1; gap <= 4; gap = gap + 1) begin
      count[0] = 0;
      count[1] = 0;
      count[2] = 0;
      issues = 0;
      last_path = -1;
      repeats = 0;
      while (issues < 6) begin
        room = ($time / 10) % gap == 0;
        #1;
        if (issue_valid) begin
          path = issue_hold ? 2 : issue_reissue ? 1 : 0;
          if (issue_escalated) repeats = repeats + 100;
          if (path == last_path) repeats = repeats + 1;
          count[path] = count[path] + 1;
          last_path = path;
          issues = issues + 1;
        end
        @(negedge clk);
      end
      if (repeats != 0 || count[0] != 2 || count[1] != 2 || count[2] != 2) begin
        $display("leaf-pick: FAIL room every %0d cycles, issues by path %0d %0d %0d, %0d repeated turns", gap,
                 count[0], count[1], count[2], repeats);
        failed = failed + 1;
      end else begin
        passed = passed + 1;
      end
    end

    // Every remaining reissue and held record is past a short escalation age,
    // so each goes ahead of the pick in its own path's order
    esc_age = 10'd8;
    room = 1'b1;
    escalated = 0;
    next_slot[1] = 8;
    next_slot[2] = 108;
    repeats = 0;
    count[1] = 0;
    count[2] = 0;
    while (count[1] + count[2] < 2 * (RAYS - 8) && repeats < 200) begin
      #1;
      if (issue_valid) begin
        path = issue_hold ? 2 : issue_reissue ? 1 : 0;
        if (path == 0 || !issue_escalated || issue_slot != next_slot[path]) begin
          $display("leaf-pick: FAIL escalation issued slot %0d on path %0d, escalated %0d", issue_slot, path,
                   issue_escalated);
          failed = failed + 1;
          repeats = 200;
        end else begin
          next_slot[path] = next_slot[path] + 1;
          count[path] = count[path] + 1;
          escalated = escalated + 1;
        end
      end
      repeats = repeats + 1;
      @(negedge clk);
    end
    if (count[1] != RAYS - 8 || count[2] != RAYS - 8) begin
      $display("leaf-pick: FAIL escalation gave %0d reissues and %0d held records", count[1], count[2]);
      failed = failed + 1;
    end else begin
      passed = passed + 1;
    end

    $display("leaf-pick: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "leaf-pick: turns not taken");
    $finish;
  end
endmodule
