// AXI handshake, ID ownership and cap checks of jrt_axi_master
`include "jrt_defs.vh"

module jrt_axi_master_chk (
    input clk,
    input rst_n,
    input port_hold,

    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [           `JRT_NUM_CTX-1:0] s_ctx_staged,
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
