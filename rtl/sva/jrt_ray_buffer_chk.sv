// Read-data valids of the HIT read lanes of jrt_ray_buffer
module jrt_ray_buffer_chk (
    input clk,
    input rst_n,
    input s_hit_leaf_valid,
    input s_hit_finish_valid,
    input m_hit_leaf_valid,
    input m_hit_finish_valid
);

  // Each lane has its own copy of HIT, so neither read ever waits
  leaf_data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_hit_leaf_valid == $past(
      s_hit_leaf_valid && rst_n
  ));

  finish_data_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_hit_finish_valid == $past(
      s_hit_finish_valid && rst_n
  ));

  cover_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) m_hit_leaf_valid && m_hit_finish_valid);

endmodule

bind jrt_ray_buffer jrt_ray_buffer_chk u_ray_buffer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_hit_leaf_valid  (s_hit_leaf_valid),
    .s_hit_finish_valid(s_hit_finish_valid),
    .m_hit_leaf_valid  (m_hit_leaf_valid),
    .m_hit_finish_valid(m_hit_finish_valid)
);
