// Leaf lists with the oldest skid head linked first: a burst of resumed rays
// against a leaf queue that offers a fresh ray in every cycle
`timescale 1ns / 1ps
`include "jrt_defs.vh"

module tb_leaf_lists;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam AGE_W = 11;
  localparam RESUMES = 200;
  localparam FRESH = 56;
  localparam START = 20;
  // From a match to the resume queue's head register, as in jrt_resume_ctrl
  localparam QUEUE_LATENCY = 2;
  // Link cycle after a match with nothing ahead, and the leaf queue rays
  // that can sit in their skid buffer from before it
  localparam LINK_LATENCY = 3;
  localparam SKID_AHEAD = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg [1:0] enq_valid = 2'b00;
  wire [1:0] enq_ready;
  reg [SLOT_W-1:0] fresh_slot = {SLOT_W{1'b0}};
  reg [SLOT_W-1:0] resume_slot = {SLOT_W{1'b0}};
  reg [AGE_W-1:0] resume_age = {AGE_W{1'b0}};
  reg deq_valid = 1'b0;
  reg [CTX_W-1:0] deq_ctx = {CTX_W{1'b0}};
  wire [SLOT_W-1:0] deq_slot;
  wire [NUM_CTX-1:0] list_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_ready_lists #(
      .NUM_SRC     (2),
      .OLDEST_FIRST(1),
      .AGE_W       (AGE_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (1'b0),
      .s_prio_slot  ({SLOT_W{1'b0}}),
      .s_prio_ctx   ({CTX_W{1'b0}}),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({SLOT_W{1'b0}}),
      .s_front_ctx  ({CTX_W{1'b0}}),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid  (enq_valid),
      .s_enq_ready  (enq_ready),
      .s_enq_slot   ({resume_slot, fresh_slot}),
      .s_enq_ctx    ({{(CTX_W - 1) {1'b0}}, resume_slot[0], {(CTX_W - 1) {1'b0}}, fresh_slot[0]}),
      .s_enq_age    ({resume_age, {AGE_W{1'b0}}}),
      .s_deq_valid  (deq_valid),
      .s_deq_ctx    (deq_ctx),
      .m_deq_slot   (deq_slot),
      .m_ready      (list_ready),
      .m_head_age   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always #5 clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;
  integer index;
  integer ctx;
  integer fresh_sent = 0;
  integer resume_sent = 0;
  integer linked = 0;
  integer resumes_linked = 0;
  integer worst = 0;
  integer late = 0;
  integer last_ready;
  integer out_of_order = 0;
  integer ready_cycle[0:255];
  integer linked_cycle[0:255];
  integer ahead[0:RESUMES-1];

  initial begin
    for (index = 0; index < 256; index = index + 1) begin
      ready_cycle[index]  = -1;
      linked_cycle[index] = -1;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Resume i is matched in cycle START + i; the leaf queue offers a fresh ray in
    // every cycle from a few cycles before the burst
    while (linked < RESUMES + FRESH && cycle < 4000) begin
      for (index = 0; index < RESUMES; index = index + 1) begin
        if (cycle == START + index) begin
          ahead[index] = index - resumes_linked;
        end
      end
      enq_valid[0] = fresh_sent < FRESH && cycle >= START - 4;
      fresh_slot   = RESUMES + fresh_sent;
      enq_valid[1] = resume_sent < RESUMES && cycle >= START + resume_sent + QUEUE_LATENCY;
      resume_slot  = resume_sent;
      resume_age   = cycle - (START + resume_sent);
      #1;
      if (dut.arb_valid) begin
        linked_cycle[dut.arb_slot] = cycle;
        linked = linked + 1;
        if (dut.arb_slot < RESUMES) resumes_linked = resumes_linked + 1;
      end
      if (enq_valid[0] && enq_ready[0]) begin
        ready_cycle[fresh_slot] = cycle;
        fresh_sent = fresh_sent + 1;
      end
      if (enq_valid[1] && enq_ready[1]) begin
        ready_cycle[resume_slot] = START + resume_sent;
        resume_sent = resume_sent + 1;
      end
      @(negedge clk);
      cycle = cycle + 1;
    end
    enq_valid = 2'b00;

    // Each resumed ray is linked within the latency, one cycle per older resume
    // still waiting at its match, and the leaf queue rays already in their skid
    for (index = 0; index < RESUMES; index = index + 1) begin
      if (linked_cycle[index] - (START + index) > worst)
        worst = linked_cycle[index] - (START + index);
      if (linked_cycle[index] < 0 ||
          linked_cycle[index] - (START + index) > LINK_LATENCY + ahead[index] + SKID_AHEAD) begin
        if (late < 5) begin
          $display(
              "leaf-lists: resume %0d matched in cycle %0d linked in cycle %0d with %0d older resumes waiting",
              index, START + index, linked_cycle[index], ahead[index]);
        end
        late = late + 1;
      end
    end
    if (late != 0 || linked != RESUMES + FRESH) begin
      $display(
          "leaf-lists: FAIL %0d of %0d resumes linked late, %0d of %0d rays linked, longest %0d cycles",
          late, RESUMES, linked, RESUMES + FRESH, worst);
      failed = failed + 1;
    end else begin
      $display(
          "leaf-lists: pass %0d resumes matched one per cycle against a fresh ray in every cycle, longest %0d cycles from match to link",
          RESUMES, worst);
      passed = passed + 1;
    end

    // Each list comes out in the order its rays became ready
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      last_ready = -1;
      deq_ctx = ctx;
      while (list_ready[ctx]) begin
        deq_valid = 1'b1;
        #1;
        if (ready_cycle[deq_slot] < last_ready) out_of_order = out_of_order + 1;
        last_ready = ready_cycle[deq_slot];
        @(negedge clk);
      end
      deq_valid = 1'b0;
      @(negedge clk);
    end
    if (out_of_order != 0) begin
      $display("leaf-lists: FAIL %0d rays left their list ahead of an older one", out_of_order);
      failed = failed + 1;
    end else begin
      $display("leaf-lists: pass both lists in ready order");
      passed = passed + 1;
    end

    $display("leaf-lists: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "leaf-lists: resumes not linked in ready order");
    $finish;
  end
endmodule
