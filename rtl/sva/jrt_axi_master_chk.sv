// AXI handshake, ID ownership and cap checks of jrt_axi_master
`include "jrt_defs.vh"

module jrt_axi_master_chk (
    input clk,
    input rst_n,
    input port_hold,

    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [           `JRT_NUM_CTX-1:0] s_ctx_staged,
    input                               s_crd_valid,
    input [             `JRT_CTX_W-1:0] s_crd_ctx,
    input                               s_frd_valid,
    input [             `JRT_CTX_W-1:0] s_frd_ctx,
    input                               s_wr_valid,
    input [             `JRT_CTX_W-1:0] s_wr_ctx,
    input [           `JRT_NUM_CTX-1:0] m_ctx_room,
    input [           `JRT_NUM_CTX-1:0] m_ctx_wroom,
    input [                        2:0] request,
    input [                        2:0] grant,
    input [             `JRT_CTX_W-1:0] grant_ctx,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_outstanding,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] reserved,
    input                               read_grant,
    input [          `JRT_AXI_ID_W-1:0] read_id,
    input                               done_valid_reg,
    input [          `JRT_AXI_ID_W-1:0] done_id_reg,

    input [  `JRT_AXI_ID_W-1:0] m_axi_arid,
    input [    `JRT_ADDR_W-1:0] m_axi_araddr,
    input [`JRT_AXI_USER_W-1:0] m_axi_aruser,
    input                       m_axi_arvalid,
    input                       m_axi_arready,
    input [  `JRT_AXI_ID_W-1:0] m_axi_awid,
    input [    `JRT_ADDR_W-1:0] m_axi_awaddr,
    input [`JRT_AXI_USER_W-1:0] m_axi_awuser,
    input                       m_axi_awvalid,
    input                       m_axi_awready,
    input [`JRT_AXI_DATA_W-1:0] m_axi_wdata,
    input                       m_axi_wlast,
    input                       m_axi_wvalid,
    input                       m_axi_wready,
    input [  `JRT_AXI_ID_W-1:0] m_axi_rid,
    input                       m_axi_rvalid,
    input                       m_axi_rready,
    input                       m_axi_bready
);

  // Channels hold their payload until taken
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_aruser
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awuser
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0);

  aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0);

  // Responses are never held back once reset is over
  ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> m_axi_rready && m_axi_bready);

  // Every AXI valid and ready is low from the first cycle of reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  port_hold_is_reset :
  assert property (@(posedge clk) port_hold == !rst_n);

  // A context takes a transaction only below its cap
  grant_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|grant) |-> reserved[grant_ctx*`JRT_CAP_W+:`JRT_CAP_W] <
      s_ctx_cap[grant_ctx*`JRT_CAP_W+:`JRT_CAP_W]);

  // A read leaves one unit of the cap to a staged spill of its context
  read_leaves_spill_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_grant |-> {1'b0, reserved[grant_ctx*`JRT_CAP_W+:`JRT_CAP_W]} +
      {`JRT_CAP_W'd0, s_ctx_staged[grant_ctx]} <
      {1'b0, s_ctx_cap[grant_ctx*`JRT_CAP_W+:`JRT_CAP_W]});

  // Every transaction on the bus holds a reservation
  reg [`JRT_NUM_CTX-1:0] over_reservation;
  integer c;

  always @(*) begin
    for (c = 0; c < `JRT_NUM_CTX; c = c + 1) begin
      over_reservation[c] = m_ctx_outstanding[c*`JRT_CAP_W+:`JRT_CAP_W] > reserved[c*`JRT_CAP_W+:`JRT_CAP_W];
    end
  end

  bus_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) over_reservation == {`JRT_NUM_CTX{1'b0}});

  // Round-robin turns. An offered request whose context has room is passed
  // over at most twice in the cycles in which it can be taken. Cycles with a
  // busy read address register or write staging do not count.
  wire [2:0] offered = {
    s_wr_valid && m_ctx_wroom[s_wr_ctx],
    s_frd_valid && m_ctx_room[s_frd_ctx],
    s_crd_valid && m_ctx_room[s_crd_ctx]
  };
  reg [7:0] passed_reg[0:2];
  reg [2:0] third_pass;
  integer k, m, n;

  always @(posedge clk) begin
    for (m = 0; m < 3; m = m + 1) begin
      if (!rst_n || grant[m] || !offered[m]) begin
        passed_reg[m] <= 8'd0;
      end else if (request[m] && passed_reg[m] != 8'd255) begin
        passed_reg[m] <= passed_reg[m] + 8'd1;
      end
    end
  end

  always @(*) begin
    for (k = 0; k < 3; k = k + 1) begin
      third_pass[k] = request[k] && !grant[k] && passed_reg[k] >= 8'd2;
    end
  end

  turn_within_two_passes :
  assert property (@(posedge clk) disable iff (!rst_n) third_pass == 3'b000);

  // Longest wait of an offered request for its grant, in cycles and in passes
  reg [31:0] wait_reg[0:2];
  reg [31:0] wait_max_reg[0:2];
  reg [ 7:0] passed_max_reg[0:2];
  reg [63:0] grants_reg[0:2];

  initial begin
    for (n = 0; n < 3; n = n + 1) begin
      wait_max_reg[n]   = 32'd0;
      passed_max_reg[n] = 8'd0;
      grants_reg[n]     = 64'd0;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 3; n = n + 1) begin
      if (!rst_n || grant[n] || !offered[n]) begin
        wait_reg[n] <= 32'd0;
      end else begin
        wait_reg[n] <= wait_reg[n] + 32'd1;
      end
      if (rst_n && offered[n] && wait_reg[n] > wait_max_reg[n]) begin
        wait_max_reg[n] <= wait_reg[n];
      end
      if (rst_n && passed_reg[n] > passed_max_reg[n]) begin
        passed_max_reg[n] <= passed_reg[n];
      end
      if (rst_n && grant[n]) begin
        grants_reg[n] <= grants_reg[n] + 64'd1;
      end
    end
  end

  final begin
    if (grants_reg[1] != 64'd0) begin
      $display("axi-turns: longest wait node read=%0d fill=%0d write=%0d cycles, most passes %0d %0d %0d (stated 2), fills=%0d",
               wait_max_reg[0], wait_max_reg[1], wait_max_reg[2], passed_max_reg[0], passed_max_reg[1],
               passed_max_reg[2], grants_reg[1]);
    end
  end

  // One read per ID, and read data only for an ID that is outstanding
  reg [63:0] busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 64'd0;
    end else begin
      if (done_valid_reg) begin
        busy_reg[done_id_reg] <= 1'b0;
      end
      if (read_grant) begin
        busy_reg[read_id] <= 1'b1;
      end
    end
  end

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> !busy_reg[read_id]);

  read_data_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> busy_reg[m_axi_rid]);

endmodule

bind jrt_axi_master jrt_axi_master_chk u_axi_master_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_hold        (port_hold),
    .s_ctx_cap        (s_ctx_cap),
    .s_ctx_staged     (s_ctx_staged),
    .s_crd_valid      (s_crd_valid),
    .s_crd_ctx        (s_crd_ctx),
    .s_frd_valid      (s_frd_valid),
    .s_frd_ctx        (s_frd_ctx),
    .s_wr_valid       (s_wr_valid),
    .s_wr_ctx         (s_wr_ctx),
    .m_ctx_room       (m_ctx_room),
    .m_ctx_wroom      (m_ctx_wroom),
    .request          (request),
    .grant            (grant),
    .grant_ctx        (grant_ctx),
    .m_ctx_outstanding(m_ctx_outstanding),
    .reserved         (reserved),
    .read_grant       (read_grant),
    .read_id          (read_id),
    .done_valid_reg   (done_valid_reg),
    .done_id_reg      (done_id_reg),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_aruser     (m_axi_aruser),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awuser     (m_axi_awuser),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_bready     (m_axi_bready)
);
