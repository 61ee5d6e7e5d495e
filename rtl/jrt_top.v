// Jonkoping-RTU top level
`include "jrt_defs.vh"

module jrt_top (
    input clk,
    input rst_n,

    // Ray requests, two beats per ray
    input  [           `JRT_NUM_PORTS-1:0] s_ray_valid,
    output [           `JRT_NUM_PORTS-1:0] s_ray_ready,
    input  [`JRT_NUM_PORTS*`JRT_REQ_W-1:0] s_ray_data,

    // Results, two beats per result
    output [           `JRT_NUM_PORTS-1:0] m_res_valid,
    input  [           `JRT_NUM_PORTS-1:0] m_res_ready,
    output [           `JRT_NUM_PORTS-1:0] m_res_last,
    output [`JRT_NUM_PORTS*`JRT_RES_W-1:0] m_res_data,

    // Any-hit resume
    input                      s_resume_valid,
    output                     s_resume_ready,
    input  [`JRT_RESUME_W-1:0] s_resume_data,

    // AXI4 master, write address
    output [  `JRT_AXI_ID_W-1:0] m_axi_awid,
    output [    `JRT_ADDR_W-1:0] m_axi_awaddr,
    output [                7:0] m_axi_awlen,
    output [                2:0] m_axi_awsize,
    output [                1:0] m_axi_awburst,
    output                       m_axi_awlock,
    output [                3:0] m_axi_awcache,
    output [                2:0] m_axi_awprot,
    output [                3:0] m_axi_awqos,
    output [`JRT_AXI_USER_W-1:0] m_axi_awuser,
    output                       m_axi_awvalid,
    input                        m_axi_awready,

    // Write data
    output [`JRT_AXI_DATA_W-1:0] m_axi_wdata,
    output [`JRT_AXI_STRB_W-1:0] m_axi_wstrb,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,

    // Write response
    input  [`JRT_AXI_ID_W-1:0] m_axi_bid,
    input  [              1:0] m_axi_bresp,
    input                      m_axi_bvalid,
    output                     m_axi_bready,

    // Read address
    output [  `JRT_AXI_ID_W-1:0] m_axi_arid,
    output [    `JRT_ADDR_W-1:0] m_axi_araddr,
    output [                7:0] m_axi_arlen,
    output [                2:0] m_axi_arsize,
    output [                1:0] m_axi_arburst,
    output                       m_axi_arlock,
    output [                3:0] m_axi_arcache,
    output [                2:0] m_axi_arprot,
    output [                3:0] m_axi_arqos,
    output [`JRT_AXI_USER_W-1:0] m_axi_aruser,
    output                       m_axi_arvalid,
    input                        m_axi_arready,

    // Read data
    input  [  `JRT_AXI_ID_W-1:0] m_axi_rid,
    input  [`JRT_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready,

    // APB register port
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`JRT_APB_ADDR_W-1:0] s_apb_paddr,
    input  [`JRT_APB_DATA_W-1:0] s_apb_pwdata,
    output [`JRT_APB_DATA_W-1:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr,

    output irq
);

  // The units are not connected yet, so every port is held idle and nothing is accepted
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, clk, rst_n, s_ray_valid, s_ray_data, m_res_ready,
                         s_resume_valid, s_resume_data, m_axi_awready, m_axi_wready,
                         m_axi_bid, m_axi_bresp, m_axi_bvalid, m_axi_arready, m_axi_rid,
                         m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rvalid, s_apb_psel,
                         s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata};
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_ray_ready    = {`JRT_NUM_PORTS{1'b0}};
  assign m_res_valid    = {`JRT_NUM_PORTS{1'b0}};
  assign m_res_last     = {`JRT_NUM_PORTS{1'b0}};
  assign m_res_data     = {`JRT_NUM_PORTS * `JRT_RES_W{1'b0}};
  assign s_resume_ready = 1'b0;
  assign m_axi_awid     = {`JRT_AXI_ID_W{1'b0}};
  assign m_axi_awaddr   = {`JRT_ADDR_W{1'b0}};
  assign m_axi_awlen    = 8'd1;
  assign m_axi_awsize   = 3'd5;
  assign m_axi_awburst  = 2'd1;
  assign m_axi_awlock   = 1'b0;
  assign m_axi_awcache  = 4'b0011;
  assign m_axi_awprot   = 3'b010;
  assign m_axi_awqos    = 4'd0;
  assign m_axi_awuser   = {`JRT_AXI_USER_W{1'b0}};
  assign m_axi_awvalid  = 1'b0;
  assign m_axi_wdata    = {`JRT_AXI_DATA_W{1'b0}};
  assign m_axi_wstrb    = {`JRT_AXI_STRB_W{1'b1}};
  assign m_axi_wlast    = 1'b0;
  assign m_axi_wvalid   = 1'b0;
  assign m_axi_bready   = 1'b0;
  assign m_axi_arid     = {`JRT_AXI_ID_W{1'b0}};
  assign m_axi_araddr   = {`JRT_ADDR_W{1'b0}};
  assign m_axi_arlen    = 8'd1;
  assign m_axi_arsize   = 3'd5;
  assign m_axi_arburst  = 2'd1;
  assign m_axi_arlock   = 1'b0;
  assign m_axi_arcache  = 4'b0011;
  assign m_axi_arprot   = 3'b010;
  assign m_axi_arqos    = 4'd0;
  assign m_axi_aruser   = {`JRT_AXI_USER_W{1'b0}};
  assign m_axi_arvalid  = 1'b0;
  assign m_axi_rready   = 1'b0;
  assign s_apb_prdata   = {`JRT_APB_DATA_W{1'b0}};
  assign s_apb_pready   = 1'b0;
  assign s_apb_pslverr  = 1'b0;
  assign irq            = 1'b0;

endmodule
