// AXI4 master of the block. Node-cache reads, stack fills and spill writes
// are taken one per cycle in round-robin order, each only while its context
// is below its cap of outstanding transactions. Read beats of different IDs
// may interleave, so the first beat of every read is kept in a buffer indexed
// by its ID and the second beat completes the line. Responses and errors are
// routed back through the ID to the MSHR, fill tracker or slot that owns them.
`include "jrt_defs.vh"

module jrt_axi_master (
    input clk,
    input rst_n,
    // !rst_n for the port gates alone, ahead of the reset tree to the flops
    input port_hold,

    // Caps on outstanding transactions, and contexts with a staged spill
    input [`JRT_NUM_CTX*`JRT_CAP_W-1:0] s_ctx_cap,
    input [           `JRT_NUM_CTX-1:0] s_ctx_staged,

    // Node-cache reads, ID = MSHR
    input                    s_crd_valid,
    output                   s_crd_ready,
    input  [`JRT_MSHR_W-1:0] s_crd_id,
    input  [ `JRT_CTX_W-1:0] s_crd_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses are 64-byte aligned, the offset bits are ignored
    input  [`JRT_ADDR_W-1:0] s_crd_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stack fills, ID = 32 + tracker
    input                    s_frd_valid,
    output                   s_frd_ready,
    input  [            2:0] s_frd_id,
    input  [ `JRT_CTX_W-1:0] s_frd_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses are 64-byte aligned, the offset bits are ignored
    input  [`JRT_ADDR_W-1:0] s_frd_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Spill writes, ID = slot mod 32
    input                    s_wr_valid,
    output                   s_wr_ready,
    input  [`JRT_SLOT_W-1:0] s_wr_slot,
    input  [ `JRT_CTX_W-1:0] s_wr_ctx,
    input  [`JRT_ADDR_W-1:0] s_wr_addr,
    input  [`JRT_LINE_W-1:0] s_wr_data,

    // Node-cache fills, each announced a cycle ahead
    output                       m_cfill_next,
    output     [`JRT_MSHR_W-1:0] m_cfill_next_id,
    output reg                   m_cfill_valid,
    output reg [`JRT_MSHR_W-1:0] m_cfill_id,
    output     [`JRT_LINE_W-1:0] m_cfill_data,
    output reg                   m_cfill_error,

    // Stack fill responses
    output reg                   m_sfill_valid,
    output reg [            2:0] m_sfill_id,
    output     [`JRT_LINE_W-1:0] m_sfill_data,
    output reg                   m_sfill_error,

    // Spill write responses
    output                   m_wresp_valid,
    output [`JRT_SLOT_W-1:0] m_wresp_slot,
    output                   m_wresp_error,

    // Error reports, at most one per cycle
    output                   m_err_valid,
    output [ `JRT_CTX_W-1:0] m_err_ctx,
    output [            1:0] m_err_kind,
    output                   m_err_write,
    output [`JRT_ADDR_W-1:0] m_err_addr,

    // Outstanding transactions per context
    output [           `JRT_NUM_CTX-1:0] m_ctx_room,
    output [           `JRT_NUM_CTX-1:0] m_ctx_wroom,
    output [           `JRT_NUM_CTX-1:0] m_ctx_idle,
    output [`JRT_NUM_CTX*`JRT_CAP_W-1:0] m_ctx_outstanding,

    // AXI write address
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

    // AXI write data
    output [`JRT_AXI_DATA_W-1:0] m_axi_wdata,
    output [`JRT_AXI_STRB_W-1:0] m_axi_wstrb,
    output                       m_axi_wlast,
    output                       m_axi_wvalid,
    input                        m_axi_wready,

    // AXI write response
    input  [`JRT_AXI_ID_W-1:0] m_axi_bid,
    input  [              1:0] m_axi_bresp,
    input                      m_axi_bvalid,
    output                     m_axi_bready,

    // AXI read address
    output reg [  `JRT_AXI_ID_W-1:0] m_axi_arid,
    output reg [    `JRT_ADDR_W-1:0] m_axi_araddr,
    output     [                7:0] m_axi_arlen,
    output     [                2:0] m_axi_arsize,
    output     [                1:0] m_axi_arburst,
    output                           m_axi_arlock,
    output     [                3:0] m_axi_arcache,
    output     [                2:0] m_axi_arprot,
    output     [                3:0] m_axi_arqos,
    output reg [`JRT_AXI_USER_W-1:0] m_axi_aruser,
    output                           m_axi_arvalid,
    input                            m_axi_arready,

    // AXI read data
    input  [  `JRT_AXI_ID_W-1:0] m_axi_rid,
    input  [`JRT_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                1:0] m_axi_rresp,
    input                        m_axi_rlast,
    input                        m_axi_rvalid,
    output                       m_axi_rready
);

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam CTX_W = `JRT_CTX_W;
  localparam CAP_W = `JRT_CAP_W;
  localparam ID_W = `JRT_AXI_ID_W;
  localparam READ_IDS = `JRT_NUM_MSHR + `JRT_NUM_FILL_TRK;
  localparam LINE_W = `JRT_ADDR_W - 6;
  localparam DATA_W = `JRT_AXI_DATA_W;

  localparam [ID_W-1:0] FILL_BASE = `JRT_NUM_MSHR;

  integer i;

  // Responses are taken in every cycle outside reset. The ports also follow
  // port_hold (!rst_n), because the registers only clear at the first edge in
  // reset.
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  assign m_axi_rready = ready_reg && !port_hold;
  assign m_axi_bready = ready_reg && !port_hold;

  // Cap reservations, and transactions outstanding on the bus
  reg [  CAP_W-1:0] count_reg[0:NUM_CTX-1];
  reg [  CAP_W-1:0] issued_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] room;
  reg [NUM_CTX-1:0] wroom;

  // Reads leave one unit of the cap to a staged spill, so the spill always
  // leaves once one transaction of its context has completed
  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      room[i] = {1'b0, count_reg[i]} + {{CAP_W{1'b0}}, s_ctx_staged[i]} <
          {1'b0, s_ctx_cap[i*CAP_W+:CAP_W]};
      wroom[i] = count_reg[i] < s_ctx_cap[i*CAP_W+:CAP_W];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [NUM_CTX*CAP_W-1:0] reserved;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_count
      assign m_ctx_outstanding[g*CAP_W+:CAP_W] = issued_reg[g];
      assign reserved[g*CAP_W+:CAP_W] = count_reg[g];
      assign m_ctx_idle[g] = count_reg[g] == {CAP_W{1'b0}};
    end
  endgenerate

  assign m_ctx_room  = room;
  assign m_ctx_wroom = wroom;

  // Acceptance, one transaction per cycle
  wire       write_free;
  reg        ar_valid_reg;
  wire       ar_free = !ar_valid_reg || m_axi_arready;
  wire [2:0] request;
  reg  [2:0] rotate_reg;

  assign request[0] = s_crd_valid && ar_free && room[s_crd_ctx];
  assign request[1] = s_frd_valid && ar_free && room[s_frd_ctx];
  assign request[2] = s_wr_valid && write_free && wroom[s_wr_ctx];

  wire [2:0] after = request & ~(rotate_reg | (rotate_reg - 1'b1));
  wire [2:0] candidates = (|after) ? after : request;
  wire [2:0] grant = candidates & (~candidates + 1'b1);

  assign s_crd_ready = grant[0];
  assign s_frd_ready = grant[1];
  assign s_wr_ready  = grant[2];

  wire [CTX_W-1:0] grant_ctx = grant[0] ? s_crd_ctx : grant[1] ? s_frd_ctx : s_wr_ctx;

  // A write taken while the read address register is busy leaves the turn
  // where it was. The reads could not compete in that cycle, and moving the
  // turn to the write would hand it back to the cache reads every time, so
  // a fill could wait forever.
  always @(posedge clk) begin
    if (!rst_n) begin
      rotate_reg <= 3'b001;
    end else if ((|grant) && ar_free) begin
      rotate_reg <= grant;
    end
  end

  // Read address
  wire read_grant = grant[0] || grant[1];
  wire [ID_W-1:0] read_id = grant[0] ? {1'b0, s_crd_id} : FILL_BASE + {3'd0, s_frd_id};
  wire [LINE_W-1:0] read_line = grant[0] ? s_crd_addr[`JRT_ADDR_W-1:6] : s_frd_addr[`JRT_ADDR_W-1:6];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      m_axi_arid   <= {ID_W{1'b0}};
      m_axi_araddr <= {`JRT_ADDR_W{1'b0}};
      m_axi_aruser <= {`JRT_AXI_USER_W{1'b0}};
    end else begin
      if (read_grant) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      if (read_grant) begin
        m_axi_arid   <= read_id;
        m_axi_araddr <= {read_line, 6'd0};
        m_axi_aruser <= grant_ctx;
      end
    end
  end

  assign m_axi_arlen   = 8'd1;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b010;
  assign m_axi_arqos   = 4'd0;

  // Owner of every read ID
  reg [ CTX_W-1:0] read_ctx_reg  [0:READ_IDS-1];
  reg [LINE_W-1:0] read_line_reg [0:READ_IDS-1];
  reg [       1:0] first_resp_reg[0:READ_IDS-1];

  always @(posedge clk) begin
    if (read_grant) begin
      read_ctx_reg[read_id]  <= grant_ctx;
      read_line_reg[read_id] <= read_line;
    end
  end

  // First beats wait in a buffer indexed by the read ID
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_first = r_take && !m_axi_rlast;
  wire r_last = r_take && m_axi_rlast;
  wire [DATA_W-1:0] stored_beat;

  // A first beat is registered before the buffer is written, because the
  // port's input budget leaves too little of the cycle for the macro's data
  // setup. A last beat that follows its first beat at once reads the register.
  reg first_we_reg;
  reg [ID_W-1:0] first_id_reg;
  reg [DATA_W-1:0] first_data_reg;
  reg first_bypass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_we_reg     <= 1'b0;
      first_bypass_reg <= 1'b0;
    end else begin
      first_we_reg     <= r_first;
      first_bypass_reg <= r_last && first_we_reg && first_id_reg == m_axi_rid;
    end
    if (r_first) begin
      first_id_reg   <= m_axi_rid;
      first_data_reg <= m_axi_rdata;
    end
  end

  jrt_ram_1r1w #(
      .DEPTH (READ_IDS),
      .WIDTH (DATA_W),
      .ADDR_W(ID_W)
  ) u_first_beat (
      .clk    (clk),
      .s_we   (first_we_reg),
      .s_waddr(first_id_reg),
      .s_wdata(first_data_reg),
      .s_re   (r_last),
      .s_raddr(m_axi_rid),
      .m_rdata(stored_beat)
  );

  wire [DATA_W-1:0] first_beat = first_bypass_reg ? first_data_reg : stored_beat;

  always @(posedge clk) begin
    if (r_first) begin
      first_resp_reg[m_axi_rid] <= m_axi_rresp;
    end
  end

  // Line complete one cycle after its last beat
  reg              done_valid_reg;
  reg [  ID_W-1:0] done_id_reg;
  reg [DATA_W-1:0] done_beat_reg;
  reg [       1:0] done_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= r_last;
    end
    done_id_reg   <= m_axi_rid;
    done_beat_reg <= m_axi_rdata;
    done_resp_reg <= m_axi_rresp | first_resp_reg[m_axi_rid];
  end

  // Both SLVERR and DECERR have bit 1 set, and DECERR wins when the beats differ
  wire done_error = done_resp_reg[1];
  wire done_fill = done_id_reg >= FILL_BASE;
  wire [`JRT_LINE_W-1:0] done_line = {done_beat_reg, first_beat};
  wire [CTX_W-1:0] done_ctx = read_ctx_reg[done_id_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_cfill_valid <= 1'b0;
      m_sfill_valid <= 1'b0;
    end else begin
      m_cfill_valid <= done_valid_reg && !done_fill;
      m_sfill_valid <= done_valid_reg && done_fill;
    end
    m_cfill_id    <= done_id_reg[`JRT_MSHR_W-1:0];
    m_cfill_error <= done_error;
    m_sfill_id    <= done_id_reg[2:0];
    m_sfill_error <= done_error;
  end

  assign m_cfill_next = done_valid_reg && !done_fill;
  assign m_cfill_next_id    = done_id_reg[`JRT_MSHR_W-1:0];

  reg [`JRT_LINE_W-1:0] fill_line_reg;

  always @(posedge clk) begin
    if (done_valid_reg) begin
      fill_line_reg <= done_line;
    end
  end

  assign m_cfill_data = fill_line_reg;
  assign m_sfill_data = fill_line_reg;

  // Read error report
  reg                   rerr_valid_reg;
  reg [      CTX_W-1:0] rerr_ctx_reg;
  reg [            1:0] rerr_kind_reg;
  reg [`JRT_ADDR_W-1:0] rerr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rerr_valid_reg <= 1'b0;
    end else begin
      rerr_valid_reg <= done_valid_reg && done_error;
    end
    rerr_ctx_reg  <= done_ctx;
    rerr_kind_reg <= done_resp_reg[0] ? `JRT_ERR_DECERR : `JRT_ERR_SLVERR;
    rerr_addr_reg <= {read_line_reg[done_id_reg], 6'd0};
  end

  // Spill writes
  wire [      CTX_W-1:0] wresp_ctx;
  wire [            1:0] wresp_kind;
  wire [`JRT_ADDR_W-1:0] wresp_addr;
  wire [      CTX_W-1:0] b_ctx;

  wire                   aw_valid;
  wire                   w_valid;

  jrt_axi_write u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_free       (write_free),
      .s_valid      (grant[2]),
      .s_slot       (s_wr_slot),
      .s_ctx        (s_wr_ctx),
      .s_addr       (s_wr_addr),
      .s_data       (s_wr_data),
      .m_resp_valid (m_wresp_valid),
      .m_resp_slot  (m_wresp_slot),
      .m_resp_error (m_wresp_error),
      .m_resp_ctx   (wresp_ctx),
      .m_resp_kind  (wresp_kind),
      .m_resp_addr  (wresp_addr),
      .m_bus_ctx    (b_ctx),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_awvalid(aw_valid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (w_valid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .bready       (m_axi_bready)
  );

  assign m_axi_arvalid = ar_valid_reg && !port_hold;
  assign m_axi_awvalid = aw_valid && !port_hold;
  assign m_axi_wvalid  = w_valid && !port_hold;

  assign m_axi_awlen   = 8'd1;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b010;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wstrb   = {`JRT_AXI_STRB_W{1'b1}};

  jrt_axi_error u_error (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_read_valid (rerr_valid_reg),
      .s_read_ctx   (rerr_ctx_reg),
      .s_read_kind  (rerr_kind_reg),
      .s_read_addr  (rerr_addr_reg),
      .s_write_valid(m_wresp_valid && m_wresp_error),
      .s_write_ctx  (wresp_ctx),
      .s_write_kind (wresp_kind),
      .s_write_addr (wresp_addr),
      .m_valid      (m_err_valid),
      .m_ctx        (m_err_ctx),
      .m_kind       (m_err_kind),
      .m_write      (m_err_write),
      .m_addr       (m_err_addr)
  );

  // A request reserves a unit of its context's cap when it is taken, and the
  // unit returns once the response has been passed on. The reservation spans
  // the whole bus transaction, so the count on the bus stays within the cap.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        count_reg[i] <= {CAP_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        count_reg[i] <= count_reg[i] +
                        {{(CAP_W - 1) {1'b0}}, (|grant) && grant_ctx == i[CTX_W-1:0]} -
                        {{(CAP_W - 1) {1'b0}}, done_valid_reg && done_ctx == i[CTX_W-1:0]} -
                        {{(CAP_W - 1) {1'b0}}, m_wresp_valid && wresp_ctx == i[CTX_W-1:0]};
      end
    end
  end

  // Bus count, from the address handshake to the last read beat or the write
  // response handshake
  wire             ar_take = m_axi_arvalid && m_axi_arready;
  wire             aw_take = m_axi_awvalid && m_axi_awready;
  wire             b_take = m_axi_bvalid && m_axi_bready;
  wire [CTX_W-1:0] r_last_ctx = read_ctx_reg[m_axi_rid];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        issued_reg[i] <= {CAP_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        issued_reg[i] <= issued_reg[i] +
                         {{(CAP_W - 1) {1'b0}}, ar_take && m_axi_aruser[CTX_W-1:0] == i[CTX_W-1:0]} +
                         {{(CAP_W - 1) {1'b0}}, aw_take && m_axi_awuser[CTX_W-1:0] == i[CTX_W-1:0]} -
                         {{(CAP_W - 1) {1'b0}}, r_last && r_last_ctx == i[CTX_W-1:0]} -
                         {{(CAP_W - 1) {1'b0}}, b_take && b_ctx == i[CTX_W-1:0]};
      end
    end
  end

endmodule
