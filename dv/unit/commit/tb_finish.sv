// Turn taking of commit's results and the end queue into the result unit
`timescale 1ns / 1ps
`include "jrt_defs.vh"

module tb_finish;
  localparam NUM_END = 6;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam STATUS_W = `JRT_STATUS_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg [NUM_END-1:0] end_valid = {NUM_END{1'b0}};
  reg [NUM_END*SLOT_W-1:0] end_slot = {NUM_END * SLOT_W{1'b0}};
  reg [NUM_END*STATUS_W-1:0] end_status = {NUM_END * STATUS_W{1'b0}};
  reg res_valid = 1'b0;
  reg [SLOT_W-1:0] res_slot = {SLOT_W{1'b0}};
  reg com_ready = 1'b0;

  wire res_ready;
  wire com_valid;
  wire [SLOT_W-1:0] com_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_finish_ctrl #(
      .NUM_END(NUM_END)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_end_valid   (end_valid),
      .s_end_slot    (end_slot),
      .s_end_status  (end_status),
      .s_res_valid   (res_valid),
      .s_res_ready   (res_ready),
      .s_res_slot    (res_slot),
      .s_res_status  ({STATUS_W{1'b0}}),
      .s_res_t       (32'd0),
      .s_res_u       (32'd0),
      .s_res_v       (32'd0),
      .s_res_prim    (32'd0),
      .s_res_inst    (32'd0),
      .s_res_front   (1'b0),
      .m_com_valid   (com_valid),
      .m_com_ready   (com_ready),
      .m_com_slot    (com_slot),
      .m_com_port    (),
      .m_com_status  (),
      .m_com_tag     (),
      .m_com_ctx     (),
      .m_com_seq     (),
      .m_com_front   (),
      .m_com_t       (),
      .m_com_prim    (),
      .m_com_u       (),
      .m_com_v       (),
      .m_com_inst    (),
      .m_ctl_rd_slot (),
      .s_ctl_rd_data ({`JRT_CTL_W{1'b0}}),
      .m_end_pending ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always #5 clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer round;
  integer lane;
  integer cycle;
  integer ends_left;
  integer end_run;
  integer res_run;
  integer worst_end_run;
  integer worst_res_run;
  reg seen_end;

  // Runs of each source are counted from the first end queue slot taken, when both wait
  task automatic run_round(input integer ends, input integer start_gap);
    begin
      ends_left = ends;
      end_run = 0;
      res_run = 0;
      worst_end_run = 0;
      worst_res_run = 0;
      seen_end = 1'b0;
      res_valid = 1'b1;
      res_slot = 8'd200;
      com_ready = 1'b1;
      repeat (start_gap) @(posedge clk);

      // Every lane of the end queue gets a slot in the same cycle
      @(negedge clk);
      for (lane = 0; lane < ends; lane = lane + 1) begin
        end_valid[lane] = 1'b1;
        end_slot[lane*SLOT_W+:SLOT_W] = 8'd10 + round * 8 + lane;
        end_status[lane*STATUS_W+:STATUS_W] = `JRT_ST_MEM_ERROR;
      end
      @(negedge clk);
      end_valid = {NUM_END{1'b0}};

      for (cycle = 0; cycle < 64 && ends_left > 0; cycle = cycle + 1) begin
        @(negedge clk);
        if (com_valid && com_ready) begin
          if (com_slot != res_slot) begin
            ends_left = ends_left - 1;
            end_run = end_run + 1;
            res_run = 0;
            seen_end = 1'b1;
          end else if (seen_end) begin
            res_run = res_run + 1;
            end_run = 0;
          end
          if (end_run > worst_end_run) worst_end_run = end_run;
          if (res_run > worst_res_run) worst_res_run = res_run;
        end
      end

      if (ends_left != 0) begin
        $display("finish: FAIL round %0d, %0d of %0d end queue slots not taken in 64 cycles beside steady results",
                 round, ends_left, ends);
        failed = failed + 1;
      end else if (worst_end_run > 1 || worst_res_run > 1) begin
        $display("finish: FAIL round %0d, one source took %0d turns in a row while both waited", round,
                 worst_end_run > worst_res_run ? worst_end_run : worst_res_run);
        failed = failed + 1;
      end else begin
        passed = passed + 1;
      end
      res_valid = 1'b0;
      repeat (4) @(posedge clk);
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (round = 0; round < 8; round = round + 1) begin
      run_round(1 + round % NUM_END, round * 3);
    end

    $display("finish: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "finish: turn taking failed");
    $finish;
  end
endmodule
