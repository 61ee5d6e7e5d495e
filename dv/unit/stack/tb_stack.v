// Stack unit testbench top: the stack with the AXI master it talks to
`include "jrt_defs.vh"

module tb_stack (
    input clk,
    input rst_n,

    input [`JRT_NUM_CTX*`JRT_CST_W-1:0] s_ctx_state,
    input [`JRT_NUM_CTX*`JRT_ADDR_W-1:0] s_ctx_spill,
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_ctx_weight,
    input [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_ctx_effective,

    input                   s_init_valid,
    input [`JRT_SLOT_W-1:0] s_init_slot,
    input [ `JRT_CTX_W-1:0] s_init_ctx,

    input                           s_push_valid,
    input  [       `JRT_SLOT_W-1:0] s_push_slot,
    input  [                   1:0] s_push_count,
    input  [3*`JRT_STK_ENTRY_W-1:0] s_push_entries,
    output                          m_push_overflow,

    input                   s_mark_valid,
    input [`JRT_SLOT_W-1:0] s_mark_slot,

    input                    s_pop_valid,
    output                   s_pop_ready,
    input  [`JRT_SLOT_W-1:0] s_pop_slot,
    input  [  `JRT_FP_W-1:0] s_pop_cull,

    output                        m_pop_valid,
    output [     `JRT_SLOT_W-1:0] m_pop_slot,
    output                        m_pop_found,
    output [`JRT_STK_ENTRY_W-1:0] m_pop_entry,
    output                        m_pop_to_world,

    output                     m_repop_valid,
    output [  `JRT_SLOT_W-1:0] m_repop_slot,
    output [              7:0] m_land_written,
    output [             63:0] m_land_slots,
    output                     m_gap_valid,
    output                     m_end_valid,
    output [  `JRT_SLOT_W-1:0] m_end_slot,
    output [`JRT_STATUS_W-1:0] m_end_status,

    output [`JRT_NUM_SLOTS-1:0] m_deep,
    output [  `JRT_NUM_CTX-1:0] m_deep_ok,
    output [  `JRT_NUM_CTX-1:0] m_deep_ok2,
    input                       s_reserve_valid,
    input  [   `JRT_SLOT_W-1:0] s_reserve_slot,
    input                       s_release_valid,
    input  [   `JRT_SLOT_W-1:0] s_release_slot,

    output [`JRT_NUM_SLOTS-1:0] m_spill_busy,
    output [`JRT_NUM_CTX-1:0] m_ctx_staged,
    output [`JRT_NUM_CTX*`JRT_STAGE_W-1:0] m_ctx_blocks,
    output [`JRT_NUM_CTX-1:0] m_ctx_capped,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_spills,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_fills,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_outstanding,

    output                   m_err_valid,
    output [ `JRT_CTX_W-1:0] m_err_ctx,
    output [            1:0] m_err_kind,
    output                   m_err_write,
    output [`JRT_ADDR_W-1:0] m_err_addr,

    output [  `JRT_AXI_ID_W-1:0] m_axi_awid,
    output [    `JRT_ADDR_W-1:0] m_axi_awaddr,
    output [                7:0] m_axi_awlen,
    output [                2:0] m_axi_awsize,
    output [                1:0] m_axi_awburst,
    output [`JRT_AXI_USER_W-1:0] m_axi_awuser,
    output                       m_axi_awvalid,
    input                        m_axi_awready,
    output [`JRT_AXI_DATA_W-1:0] m_axi_wdata,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,
    input  [  `JRT_AXI_ID_W-1:0] m_axi_bid,
    input  [                1:0] m_axi_bresp,
    input                        m_axi_bvalid,
    output                       m_axi_bready,
    output [  `JRT_AXI_ID_W-1:0] m_axi_arid,
    output [    `JRT_ADDR_W-1:0] m_axi_araddr,
    output [                7:0] m_axi_arlen,
    output [`JRT_AXI_USER_W-1:0] m_axi_aruser,
    output                       m_axi_arvalid,
    input                        m_axi_arready,
    input  [  `JRT_AXI_ID_W-1:0] m_axi_rid,
    input  [`JRT_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready
);

  wire                    frd_valid;
  wire                    frd_ready;
  wire [             2:0] frd_id;
  wire [  `JRT_CTX_W-1:0] frd_ctx;
  wire [ `JRT_ADDR_W-1:0] frd_addr;
  wire                    sfill_valid;
  wire [             2:0] sfill_id;
  wire [ `JRT_LINE_W-1:0] sfill_data;
  wire                    sfill_error;
  wire                    wr_valid;
  wire                    wr_ready;
  wire [ `JRT_SLOT_W-1:0] wr_slot;
  wire [  `JRT_CTX_W-1:0] wr_ctx;
  wire [ `JRT_ADDR_W-1:0] wr_addr;
  wire [ `JRT_LINE_W-1:0] wr_data;
  wire                    wresp_valid;
  wire [ `JRT_SLOT_W-1:0] wresp_slot;
  wire                    wresp_error;
  wire [`JRT_NUM_CTX-1:0] ctx_room;
  wire [`JRT_NUM_CTX-1:0] ctx_wroom;

  jrt_stack u_stack (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ctx_state    (s_ctx_state),
      .s_ctx_spill    (s_ctx_spill),
      .s_ctx_weight   (s_ctx_weight),
      .s_ctx_effective(s_ctx_effective),
      .s_ctx_room     (ctx_room),
      .s_ctx_wroom    (ctx_wroom),
      .s_init_valid   (s_init_valid),
      .s_init_slot    (s_init_slot),
      .s_init_ctx     (s_init_ctx),
      .s_push_valid   (s_push_valid),
      .s_push_slot    (s_push_slot),
      .s_push_count   (s_push_count),
      .s_push_entries (s_push_entries),
      .m_push_overflow(m_push_overflow),
      .s_mark_valid   (s_mark_valid),
      .s_mark_slot    (s_mark_slot),
      .s_pop_valid    (s_pop_valid),
      .s_pop_ready    (s_pop_ready),
      .s_pop_slot     (s_pop_slot),
      .s_pop_cull     (s_pop_cull),
      .m_pop_valid    (m_pop_valid),
      .m_pop_slot     (m_pop_slot),
      .m_pop_found    (m_pop_found),
      .m_pop_entry    (m_pop_entry),
      .m_pop_to_world (m_pop_to_world),
      .m_repop_valid  (m_repop_valid),
      .m_repop_slot   (m_repop_slot),
      .m_gap_valid    (m_gap_valid),
      .s_enter_valid  (1'b0),
      .s_enter_slot   ({`JRT_SLOT_W{1'b0}}),
      .m_end_valid    (m_end_valid),
      .m_end_slot     (m_end_slot),
      .m_end_status   (m_end_status),
      .m_deep         (m_deep),
      .m_deep_ok      (m_deep_ok),
      .m_deep_ok2     (m_deep_ok2),
      .s_reserve_valid(s_reserve_valid),
      .s_reserve_slot (s_reserve_slot),
      .s_release_valid(s_release_valid),
      .s_release_slot (s_release_slot),
      .m_spill_busy   (m_spill_busy),
      .m_ctx_staged   (m_ctx_staged),
      .m_ctx_blocks   (m_ctx_blocks),
      .m_ctx_capped   (m_ctx_capped),
      .m_ctx_spills   (m_ctx_spills),
      .m_ctx_fills    (m_ctx_fills),
      .m_frd_valid    (frd_valid),
      .m_frd_ready    (frd_ready),
      .m_frd_id       (frd_id),
      .m_frd_ctx      (frd_ctx),
      .m_frd_addr     (frd_addr),
      .s_sfill_valid  (sfill_valid),
      .s_sfill_id     (sfill_id),
      .s_sfill_data   (sfill_data),
      .s_sfill_error  (sfill_error),
      .m_wr_valid     (wr_valid),
      .m_wr_ready     (wr_ready),
      .m_wr_slot      (wr_slot),
      .m_wr_ctx       (wr_ctx),
      .m_wr_addr      (wr_addr),
      .m_wr_data      (wr_data),
      .s_wresp_valid  (wresp_valid),
      .s_wresp_slot   (wresp_slot),
      .s_wresp_error  (wresp_error)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  jrt_axi_master u_axi (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_hold        (!rst_n),
      .s_ctx_cap        (s_ctx_cap),
      .s_ctx_staged     (m_ctx_staged),
      .s_crd_valid      (1'b0),
      .s_crd_ready      (),
      .s_crd_id         ({`JRT_MSHR_W{1'b0}}),
      .s_crd_ctx        ({`JRT_CTX_W{1'b0}}),
      .s_crd_addr       ({`JRT_ADDR_W{1'b0}}),
      .s_frd_valid      (frd_valid),
      .s_frd_ready      (frd_ready),
      .s_frd_id         (frd_id),
      .s_frd_ctx        (frd_ctx),
      .s_frd_addr       (frd_addr),
      .s_wr_valid       (wr_valid),
      .s_wr_ready       (wr_ready),
      .s_wr_slot        (wr_slot),
      .s_wr_ctx         (wr_ctx),
      .s_wr_addr        (wr_addr),
      .s_wr_data        (wr_data),
      .m_cfill_next     (),
      .m_cfill_next_id  (),
      .m_cfill_valid    (),
      .m_cfill_id       (),
      .m_cfill_data     (),
      .m_cfill_error    (),
      .m_sfill_valid    (sfill_valid),
      .m_sfill_id       (sfill_id),
      .m_sfill_data     (sfill_data),
      .m_sfill_error    (sfill_error),
      .m_wresp_valid    (wresp_valid),
      .m_wresp_slot     (wresp_slot),
      .m_wresp_error    (wresp_error),
      .m_err_valid      (m_err_valid),
      .m_err_ctx        (m_err_ctx),
      .m_err_kind       (m_err_kind),
      .m_err_write      (m_err_write),
      .m_err_addr       (m_err_addr),
      .m_ctx_room       (ctx_room),
      .m_ctx_wroom      (ctx_wroom),
      .m_ctx_idle       (),
      .m_ctx_outstanding(m_ctx_outstanding),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awqos      (),
      .m_axi_awuser     (m_axi_awuser),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (),
      .m_axi_arburst    (),
      .m_axi_arlock     (),
      .m_axi_arcache    (),
      .m_axi_arprot     (),
      .m_axi_arqos      (),
      .m_axi_aruser     (m_axi_aruser),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Blocks written into the ring this cycle, and the slot of each tracker
  assign m_land_written = u_stack.land_written;
  assign m_land_slots   = u_stack.land_slots;

  // The bench pushes without sending its rays through a box pipe first, so
  // every writeback is taken to use every bank
  initial force u_stack.pipe_window_reg = {(12 * 8) {1'b1}};

endmodule
