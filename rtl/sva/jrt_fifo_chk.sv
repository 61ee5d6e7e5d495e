// Handshake and occupancy checks for jrt_fifo
module jrt_fifo_chk #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input               clk,
    input               rst_n,
    input               s_valid,
    input               s_ready,
    input               m_valid,
    input               m_ready,
    input [  WIDTH-1:0] m_data,
    input [COUNT_W-1:0] m_count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_count <= DEPTH);

  // Output holds until taken
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (m_count == DEPTH) |-> !s_ready);

  empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (m_count == 0) |-> !m_valid);

endmodule

bind jrt_fifo jrt_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .m_count(m_count)
);
