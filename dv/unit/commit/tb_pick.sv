// Result round robin of commit: the first requester at or after the start, wrapping around
`timescale 1ns / 1ps

module tb_pick;
  localparam N = 32;
  localparam N_W = 5;
  localparam CASES = 200000;

  reg [N-1:0] req;
  reg [N_W-1:0] start;
  wire any;
  wire [N_W-1:0] index;

  jrt_hit_pick #(
      .N  (N),
      .N_W(N_W)
  ) dut (
      .s_req  (req),
      .s_start(start),
      .m_any  (any),
      .m_index(index)
  );

  integer passed = 0;
  integer failed = 0;
  integer count;
  integer step;
  integer expected;
  integer bits;

  initial begin
    for (count = 0; count < CASES; count = count + 1) begin
      // Sparse, dense and single-bit request patterns
      bits = $urandom % 4;
      req = $urandom;
      if (bits == 0) req = req & $urandom & $urandom;
      if (bits == 1) req = 32'd1 << ($urandom % N);
      if (bits == 2) req = req | $urandom;
      if (count % 1000 == 0) req = 32'd0;
      start = $urandom;
      #1;

      expected = -1;
      for (step = 0; step < N && expected < 0; step = step + 1) begin
        if (req[(start+step)%N]) expected = (start + step) % N;
      end

      if (any !== (expected >= 0) || (expected >= 0 && index !== expected[N_W-1:0])) begin
        failed = failed + 1;
        if (failed <= 10) $display("pick: FAIL req=%08x start=%0d expected %0d got any=%0d index=%0d", req, start,
                                   expected, any, index);
      end else begin
        passed = passed + 1;
      end
    end

    $display("pick: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pick: wrong requester");
    $finish;
  end
endmodule
