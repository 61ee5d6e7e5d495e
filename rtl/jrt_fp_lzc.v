// Leading-zero count as a binary tree of valid/count pairs.
module jrt_fp_lzc #(
    parameter LOG_WIDTH = 5
) (
    input  [(1<<LOG_WIDTH)-1:0] s_bits,
    output [     LOG_WIDTH-1:0] m_count
);

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LOG_WIDTH; level = level + 1) begin : g_level
      localparam NODES = 1 << (LOG_WIDTH - level);
      // The root valid bit is left unread because callers pad the input with a one.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      NODES-1:0] any;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NODES*level-1:0] count;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign any[node]   = s_bits[2*node+1] | s_bits[2*node];
          assign count[node] = ~s_bits[2*node+1];
        end else begin : g_merge
          wire             upper_any = g_level[level-1].any[2*node+1];
          wire [level-2:0] upper_count = g_level[level-1].count[(2*node+1)*(level-1)+:level-1];
          wire [level-2:0] lower_count = g_level[level-1].count[(2*node)*(level-1)+:level-1];

          assign any[node] = upper_any | g_level[level-1].any[2*node];
          assign count[node*level+:level] = upper_any ? {1'b0, upper_count} : {1'b1, lower_count};
        end
      end
    end
  endgenerate

  assign m_count = g_level[LOG_WIDTH].count;

endmodule
