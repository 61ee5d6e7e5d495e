// Output handshake, queue room and list membership checks for jrt_result
module jrt_result_chk (
    input         clk,
    input         rst_n,
    input         port_hold,
    input [  3:0] m_res_valid,
    input [  3:0] m_res_ready,
    input [  3:0] m_res_last,
    input [511:0] m_res_data,
    input         append,
    input [  8:0] com_entry,
    input         pop_valid,
    input [  8:0] pop_entry,
    input [  3:0] imm_push,
    input [  3:0] imm_ready,
    input         read_valid_reg,
    input [  1:0] read_port_reg,
    input [  3:0] main_ready,
    input [ 15:0] rays_done
);

  // Entries on a list, kept here to catch a record appended twice
  reg [511:0] listed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      listed_reg <= 512'd0;
    end else begin
      if (pop_valid) listed_reg[pop_entry] <= 1'b0;
      if (append) listed_reg[com_entry] <= 1'b1;
    end
  end

  port_hold_is_reset :
  assert property (@(posedge clk) port_hold == !rst_n);

  // An ANYHIT entry may be appended again in the cycle in which it is popped
  append_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      append |-> !listed_reg[com_entry] || (pop_valid && pop_entry == com_entry));

  pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> listed_reg[pop_entry]);

  imm_room :
  assert property (@(posedge clk) disable iff (!rst_n) (imm_push & ~imm_ready) == 4'b0);

  main_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_reg |-> main_ready[read_port_reg]);

  one_done_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rays_done));

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      result_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid[p] && !m_res_ready[p] |=>
          m_res_valid[p] && $stable(
          m_res_last[p]
      ) && $stable(
          m_res_data[128*p+:128]
      ));

      beat_one_follows :
      assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid[p] && m_res_ready[p] && !m_res_last[p] |=> m_res_valid[p] && m_res_last[p]);
    end
  endgenerate

endmodule

bind jrt_result jrt_result_chk u_result_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_hold     (port_hold),
    .m_res_valid   (m_res_valid),
    .m_res_ready   (m_res_ready),
    .m_res_last    (m_res_last),
    .m_res_data    (m_res_data),
    .append        (append),
    .com_entry     (com_entry),
    .pop_valid     (pop_valid),
    .pop_entry     (pop_entry),
    .imm_push      (s_imm_valid & {4{alive_reg}}),
    .imm_ready     (imm_ready),
    .read_valid_reg(read_valid_reg),
    .read_port_reg (read_port_reg),
    .main_ready    (main_ready),
    .rays_done     (rays_done)
);
