// Handshakes and internal room of jrt_setup
module jrt_setup_chk (
    input clk,
    input rst_n,
    input m_valid,
    input m_ready,
    input m_div_valid,
    input m_div_ready,
    input in_valid_reg,
    input issue_fifo_ready,
    input entry_complete,
    input done_fifo_ready,
    input mul_output_valid,
    input out_fifo_ready,
    input accept,
    input [7:0] busy_reg,
    input [2:0] free_entry
);

  // Records hold until taken
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid);

  divide_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_div_valid && !m_div_ready |=> m_div_valid);

  // Every internal queue has room when it is written
  issue_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_reg |-> issue_fifo_ready);

  done_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_complete |-> done_fifo_ready);

  output_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) mul_output_valid |-> out_fifo_ready);

  // An entry is given to one ray at a time
  entry_free_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy_reg[free_entry]);

endmodule

bind jrt_setup jrt_setup_chk u_setup_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_valid         (m_valid),
    .m_ready         (m_ready),
    .m_div_valid     (m_div_valid),
    .m_div_ready     (m_div_ready),
    .in_valid_reg    (in_valid_reg),
    .issue_fifo_ready(issue_fifo_ready),
    .entry_complete  (entry_complete),
    .done_fifo_ready (done_fifo_ready),
    .mul_output_valid(mul_valid_reg[1]),
    .out_fifo_ready  (out_fifo_ready),
    .accept          (accept),
    .busy_reg        (busy_reg),
    .free_entry      (free_entry)
);
