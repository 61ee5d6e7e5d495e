`include "jrt_defs.vh"

// Pipeline and output-order checks for jrt_box_pipe
module jrt_box_pipe_chk #(
    parameter TAG_W   = 16,
    parameter LATENCY = 13
) (
    input                         clk,
    input                         rst_n,
    input                         s_valid,
    input [            TAG_W-1:0] s_tag,
    input                         m_valid,
    input [            TAG_W-1:0] m_tag,
    input [                  3:0] m_child_valid,
    input [    4*`JRT_CODE_W-1:0] m_child_code,
    input [4*`JRT_STK_DIST_W-1:0] m_child_dist
);

  localparam DIST_W = `JRT_STK_DIST_W;

  // Total order on stack distances as unsigned keys, -0 folded onto +0
  function automatic [DIST_W-1:0] order_key(input [DIST_W-1:0] distance);
    if (distance[DIST_W-2:0] == '0) begin
      order_key = {1'b1, {(DIST_W - 1) {1'b0}}};
    end else if (distance[DIST_W-1]) begin
      order_key = ~distance;
    end else begin
      order_key = {1'b1, distance[DIST_W-2:0]};
    end
  endfunction

  // Fixed latency, one result per node
  valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid);

  no_spurious_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !s_valid |-> ##LATENCY !m_valid);

  tag_follows :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY(m_tag == $past(
      s_tag, LATENCY
  )));

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_valid));

  // Children fill the lanes from lane 0
  lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_child_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  lanes_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !m_valid |-> (m_child_valid == 4'b0000));

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      code_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_child_valid[lane] |-> (m_child_code[4*lane+:4] <= `JRT_CODE_INSTANCE));

      if (lane < 3) begin : g_order
        nearest_first :
        assert property (@(posedge clk) disable iff (!rst_n) m_child_valid[lane+1] |-> (order_key(
            m_child_dist[DIST_W*lane+:DIST_W]
        ) <= order_key(
            m_child_dist[DIST_W*(lane+1)+:DIST_W]
        )));
      end
    end
  endgenerate

endmodule

bind jrt_box_pipe jrt_box_pipe_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_box_pipe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_tag        (s_tag),
    .m_valid      (m_valid),
    .m_tag        (m_tag),
    .m_child_valid(m_child_valid),
    .m_child_code (m_child_code),
    .m_child_dist (m_child_dist)
);
