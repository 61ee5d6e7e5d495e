// Latency and output checks for jrt_tri_pipe
module jrt_tri_pipe_chk #(
    parameter TAG_W = 16
) (
    input        clk,
    input        rst_n,
    input        s_valid,
    input        m_valid,
    input        m_candidate,
    input [31:0] m_t,
    input [31:0] m_det,
    input [31:0] m_u,
    input [31:0] m_v
);

  localparam LATENCY = 18;

  // Cycles since reset, saturating at the latency
  reg [4:0] settled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= 5'd0;
    end else if (settled_reg != LATENCY[4:0]) begin
      settled_reg <= settled_reg + 5'd1;
    end
  end

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_valid));

  // Fixed latency
  valid_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n)
    (settled_reg == LATENCY[4:0]) |-> (m_valid == $past(
      s_valid, LATENCY
  )));

  nothing_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (settled_reg != LATENCY[4:0]) |-> !m_valid);

  // A candidate carries finite values and a nonzero det
  candidate_finite :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_candidate |->
      !(&m_t[30:23]) && !(&m_det[30:23]) && !(&m_u[30:23]) && !(&m_v[30:23]) &&
      (m_det[30:0] != 31'd0));

  candidate_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(m_candidate));

endmodule

bind jrt_tri_pipe jrt_tri_pipe_chk #(
    .TAG_W(TAG_W)
) u_tri_pipe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .m_valid    (m_valid),
    .m_candidate(m_candidate),
    .m_t        (m_t),
    .m_det      (m_det),
    .m_u        (m_u),
    .m_v        (m_v)
);
