// Handshakes and internal room of jrt_setup
`include "jrt_defs.vh"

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
    input [2:0] free_entry,
    input [31:0] m_div_a,
    input [`JRT_DIV_TAG_W-1:0] m_div_tag,
    input s_div_valid,
    input [`JRT_DIV_TAG_W-1:0] s_div_tag,
    input mul_start,
    input [2:0] done_entry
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

  // Three reciprocals per setup, one for each axis
  localparam ENTRIES = 8;

  wire [2:0] issue_entry = m_div_tag[4:2];
  wire [1:0] issue_axis = m_div_tag[1:0];
  wire [2:0] return_entry = s_div_tag[4:2];
  wire divide_sent = m_div_valid && m_div_ready;

  reg [2:0] sent_axes_reg[0:ENTRIES-1];
  reg [2:0] returned_reg[0:ENTRIES-1];
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        sent_axes_reg[e] <= 3'd0;
        returned_reg[e]  <= 3'd0;
      end
    end else begin
      if (divide_sent && issue_axis != 2'd3) begin
        sent_axes_reg[issue_entry][issue_axis] <= 1'b1;
      end
      if (s_div_valid) begin
        returned_reg[return_entry] <= returned_reg[return_entry] + 3'd1;
      end
      if (accept) begin
        sent_axes_reg[free_entry] <= 3'd0;
        returned_reg[free_entry]  <= 3'd0;
      end
    end
  end

  reciprocal_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
    divide_sent |-> m_div_a == `JRT_FP_ONE && issue_axis != 2'd3);

  one_reciprocal_per_axis :
  assert property (@(posedge clk) disable iff (!rst_n)
    divide_sent |-> busy_reg[issue_entry] && !sent_axes_reg[issue_entry][issue_axis]);

  reciprocal_returns_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_div_valid |-> busy_reg[return_entry] && returned_reg[return_entry] < 3'd3);

  three_reciprocals_per_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    mul_start |-> sent_axes_reg[done_entry] == 3'b111 && returned_reg[done_entry] == 3'd3);

  cover_three_reciprocals :
  cover property (@(posedge clk) disable iff (!rst_n) mul_start);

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
    .free_entry      (free_entry),
    .m_div_a         (m_div_a),
    .m_div_tag       (m_div_tag),
    .s_div_valid     (s_div_valid),
    .s_div_tag       (s_div_tag),
    .mul_start       (mul_start),
    .done_entry      (done_entry)
);
