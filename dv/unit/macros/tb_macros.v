`timescale 1ns / 1ps

// Read timing of the macro simulation models against a shadow memory
module tb_macros;

  localparam CYCLES = 4000;
  localparam MODELS = 5;

  reg clk;
  integer seed;
  integer cycle;
  integer model;
  integer failed;

  wire [32*MODELS-1:0] reads;
  wire [32*MODELS-1:0] overlaps;
  wire [32*MODELS-1:0] idles;
  wire [32*MODELS-1:0] fails;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  tb_macros_regfile #(
      .INDEX (0),
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_regfile_32x46 (
      .clk       (clk),
      .seed      (seed),
      .cycle     (cycle),
      .m_reads   (reads[0+:32]),
      .m_overlaps(overlaps[0+:32]),
      .m_idles   (idles[0+:32]),
      .m_fails   (fails[0+:32])
  );

  tb_macros_regfile #(
      .INDEX (1),
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_regfile_64x64 (
      .clk       (clk),
      .seed      (seed),
      .cycle     (cycle),
      .m_reads   (reads[32+:32]),
      .m_overlaps(overlaps[32+:32]),
      .m_idles   (idles[32+:32]),
      .m_fails   (fails[32+:32])
  );

  tb_macros_regfile #(
      .INDEX (2),
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_regfile_128x64 (
      .clk       (clk),
      .seed      (seed),
      .cycle     (cycle),
      .m_reads   (reads[64+:32]),
      .m_overlaps(overlaps[64+:32]),
      .m_idles   (idles[64+:32]),
      .m_fails   (fails[64+:32])
  );

  tb_macros_ram #(
      .INDEX(3),
      .WIDTH(256)
  ) u_ram_256x256 (
      .clk       (clk),
      .seed      (seed),
      .cycle     (cycle),
      .m_reads   (reads[96+:32]),
      .m_overlaps(overlaps[96+:32]),
      .m_idles   (idles[96+:32]),
      .m_fails   (fails[96+:32])
  );

  tb_macros_ram #(
      .INDEX(4),
      .WIDTH(64)
  ) u_ram_256x64 (
      .clk       (clk),
      .seed      (seed),
      .cycle     (cycle),
      .m_reads   (reads[128+:32]),
      .m_overlaps(overlaps[128+:32]),
      .m_idles   (idles[128+:32]),
      .m_fails   (fails[128+:32])
  );

  // Summary, one line per model. A model that saw no read, no read of the
  // word being written or no clock without a read has not been checked.
  function [8*20-1:0] model_name;
    input integer index;
    begin
      case (index)
        0: model_name = "fakeregfile_32x46";
        1: model_name = "fakeregfile_64x64";
        2: model_name = "fakeregfile_128x64";
        3: model_name = "fakeram7_256x256";
        default: model_name = "fakeram_256x64";
      endcase
    end
  endfunction

  initial begin
    failed = 0;
    wait (cycle == CYCLES);
    @(negedge clk);
    for (model = 0; model < MODELS; model = model + 1) begin
      $display(
          "model %0s: %0d reads, %0d of the word being written, %0d clocks without a read, %0d failed",
          model_name(model), reads[32*model+:32], overlaps[32*model+:32], idles[32*model+:32],
          fails[32*model+:32]);
      if (fails[32*model+:32] != 0) failed = failed + 1;
      if (reads[32*model+:32] == 0 || overlaps[32*model+:32] == 0 || idles[32*model+:32] == 0) begin
        $display("FAIL %0s seed %0d: a read case was never exercised", model_name(model), seed);
        failed = failed + 1;
      end
    end
    $display("macro models: %0d passed, %0d failed", MODELS - failed, failed);
    $finish;
  end

endmodule
