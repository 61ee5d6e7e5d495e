// Setup with the real divider pool, commit side idle
`include "jrt_defs.vh"

module tb_setup (
    input         clk,
    input         rst_n,
    input         s_valid,
    output        s_ready,
    input  [ 8:0] s_tag,
    input  [95:0] s_org,
    input  [95:0] s_dir,
    output        m_valid,
    input         m_ready,
    output [ 8:0] m_tag,
    output [95:0] m_org,
    output [95:0] m_dir,
    output [95:0] m_inv,
    output [ 5:0] m_axes,
    output [95:0] m_shear,

    // Entry pick on its own
    input  [ 7:0] s_pick_request,
    output [ 2:0] m_pick_index,
    output        m_pick_found
);

  jrt_setup_pick u_pick (
      .s_request(s_pick_request),
      .m_index  (m_pick_index),
      .m_found  (m_pick_found)
  );

  wire                        div_valid;
  wire                        div_ready;
  wire [                31:0] div_a;
  wire [                31:0] div_b;
  wire [  `JRT_DIV_TAG_W-1:0] div_tag;
  wire                        quot_valid;
  wire [                31:0] quot;
  wire [  `JRT_DIV_TAG_W-1:0] quot_tag;
  wire                        commit_ready;
  wire                        commit_valid;
  wire [                31:0] commit_q;
  wire [  `JRT_DIV_TAG_W-1:0] commit_tag;
  wire [`JRT_DIV_ENGINES-1:0] busy;

  jrt_setup u_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_tag      (s_tag),
      .s_org      (s_org),
      .s_dir      (s_dir),
      .m_div_valid(div_valid),
      .m_div_ready(div_ready),
      .m_div_a    (div_a),
      .m_div_b    (div_b),
      .m_div_tag  (div_tag),
      .s_div_valid(quot_valid),
      .s_div_q    (quot),
      .s_div_tag  (quot_tag),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_tag      (m_tag),
      .m_org      (m_org),
      .m_dir      (m_dir),
      .m_inv      (m_inv),
      .m_axes     (m_axes),
      .m_shear    (m_shear)
  );

  jrt_div_pool u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_setup_valid (div_valid),
      .s_setup_ready (div_ready),
      .s_setup_a     (div_a),
      .s_setup_b     (div_b),
      .s_setup_tag   (div_tag),
      .m_setup_valid (quot_valid),
      .m_setup_q     (quot),
      .m_setup_tag   (quot_tag),
      .s_commit_valid(1'b0),
      .s_commit_ready(commit_ready),
      .s_commit_a    (32'd0),
      .s_commit_b    (32'd0),
      .s_commit_tag  ({`JRT_DIV_TAG_W{1'b0}}),
      .m_commit_valid(commit_valid),
      .m_commit_q    (commit_q),
      .m_commit_tag  (commit_tag),
      .m_busy        (busy)
  );

endmodule
