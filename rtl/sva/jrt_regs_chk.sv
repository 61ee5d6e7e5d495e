// APB handshake and write-rule invariants for jrt_regs
module jrt_regs_chk (
    input         clk,
    input         rst_n,
    input         port_hold,
    input         alive_reg,
    input         s_apb_psel,
    input         s_apb_penable,
    input         s_apb_pwrite,
    input [ 11:0] s_apb_paddr,
    input [ 11:0] addr_reg,
    input         s_apb_pready,
    input         s_apb_pslverr,
    input [  8:0] min_sum_reg,
    input [  6:0] cap_sum_reg,
    input [143:0] ctx_min,
    input [143:0] ctx_max,
    input [ 95:0] ctx_cap,
    input [ 63:0] ctx_weight,
    input [127:0] ctx_waymask,
    input [ 47:0] ctx_state
);

  integer        c;
  reg     [12:0] min_total;
  reg     [12:0] cap_total;
  reg            fields_ok;

  always @(*) begin
    min_total = 13'd0;
    cap_total = 13'd0;
    fields_ok = 1'b1;
    for (c = 0; c < 16; c = c + 1) begin
      min_total = min_total + {4'd0, ctx_min[9*c+:9]};
      cap_total = cap_total + {7'd0, ctx_cap[6*c+:6]};
      fields_ok = fields_ok && ctx_min[9*c+:9] <= ctx_max[9*c+:9] && ctx_max[9*c+:9] <= 9'd256 &&
                  ctx_weight[4*c+:4] != 4'd0 && ctx_waymask[8*c+:8] != 8'd0 &&
                  ctx_state[3*c+:3] <= 3'd4;
    end
  end

  not_ready_in_reset :
  assert property (@(posedge clk) (!rst_n || !alive_reg) |-> !s_apb_pready);

  port_hold_is_reset :
  assert property (@(posedge clk) port_hold == !rst_n);

  error_only_on_write :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pwrite);

  // The decode relies on the address captured in the setup phase
  address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_apb_psel && s_apb_penable && s_apb_pready |-> s_apb_paddr == addr_reg);

  sums_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    min_total == {4'd0, min_sum_reg} && cap_total == {6'd0, cap_sum_reg});

  sums_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) min_sum_reg <= 9'd256 && cap_sum_reg <= 7'd32);

  fields_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fields_ok);

endmodule

bind jrt_regs jrt_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_hold    (port_hold),
    .alive_reg    (alive_reg),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .addr_reg     (addr_reg),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .min_sum_reg  (min_sum_reg),
    .cap_sum_reg  (cap_sum_reg),
    .ctx_min      (ctx_min),
    .ctx_max      (ctx_max),
    .ctx_cap      (ctx_cap),
    .ctx_weight   (ctx_weight),
    .ctx_waymask  (ctx_waymask),
    .ctx_state    (ctx_state)
);
