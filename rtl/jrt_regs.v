// APB3 register slave with the context table behind it. Address and write data
// are registered in the setup phase, which APB guarantees holds them steady for
// the access phase, so decode, the write rules and the read mux all start from
// flops. Every access completes in its first access cycle outside reset.
`include "jrt_defs.vh"

module jrt_regs (
    input clk,
    input rst_n,
    input port_hold,

    // APB slave
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`JRT_APB_ADDR_W-1:0] s_apb_paddr,
    input  [`JRT_APB_DATA_W-1:0] s_apb_pwdata,
    output [`JRT_APB_DATA_W-1:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr,
    output                       irq,

    // Occupancy and completion conditions
    input [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] held_count,
    input [             `JRT_SLOT_CNT_W-1:0] free_slots,
    input [                   `JRT_MSHR_W:0] free_mshrs,
    input [     `JRT_NUM_CTX*`JRT_CAP_W-1:0] mshrs_held,
    input [     `JRT_NUM_CTX*`JRT_CAP_W-1:0] axi_outstanding,
    input [                `JRT_NUM_CTX-1:0] slots_idle,
    input [                `JRT_NUM_CTX-1:0] mem_idle,
    input [                `JRT_NUM_CTX-1:0] sweep_done,

    // Error reports
    input                   err_valid,
    input [ `JRT_CTX_W-1:0] err_ctx,
    input [            1:0] err_kind,
    input                   err_write,
    input [`JRT_ADDR_W-1:0] err_addr,

    // Event and counter pulses
    input [  `JRT_NUM_CTX-1:0] rsm_drop,
    input [  `JRT_NUM_CTX-1:0] cnt_rays_done,
    input [  `JRT_NUM_CTX-1:0] cnt_box,
    input [  `JRT_NUM_CTX-1:0] cnt_leaf,
    input [`JRT_NUM_CTX*2-1:0] cnt_esc,
    input [  `JRT_NUM_CTX-1:0] cnt_miss,
    input [  `JRT_NUM_CTX-1:0] cnt_spill,
    input [  `JRT_NUM_CTX-1:0] cnt_fill,
    input [`JRT_NUM_CTX*3-1:0] cnt_anyhit,

    // Configuration toward the other units
    output [     `JRT_NUM_CTX*`JRT_CST_W-1:0] ctx_state,
    output [  `JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] ctx_weight,
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_min,
    output [`JRT_NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_max,
    output [      `JRT_NUM_CTX*`JRT_WAYS-1:0] ctx_waymask,
    output [     `JRT_NUM_CTX*`JRT_CAP_W-1:0] ctx_cap,
    output [    `JRT_NUM_CTX*`JRT_ADDR_W-1:0] ctx_root,
    output [    `JRT_NUM_CTX*`JRT_ADDR_W-1:0] ctx_spill,
    output [                `JRT_NUM_CTX-1:0] sweep_req,
    output [              `JRT_ESC_AGE_W-1:0] esc_age_setup,
    output [              `JRT_ESC_AGE_W-1:0] esc_age_box,
    output [              `JRT_ESC_AGE_W-1:0] esc_age_leaf
);

  localparam CTXS = `JRT_NUM_CTX;
  localparam CNT_W = `JRT_SLOT_CNT_W;
  localparam DATA_W = `JRT_APB_DATA_W;
  localparam ADDR_W = `JRT_ADDR_W;

  integer c;

  reg alive_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg <= 1'b0;
    end else begin
      alive_reg <= 1'b1;
    end
  end

  // Setup-phase capture. Both load in every cycle, reset included, and are used
  // only in an access cycle, which never comes before the first load.
  reg [`JRT_APB_ADDR_W-1:0] addr_reg;
  reg [         DATA_W-1:0] wdata_reg;

  always @(posedge clk) begin
    addr_reg  <= s_apb_paddr;
    wdata_reg <= s_apb_pwdata;
  end

  wire access = s_apb_psel & s_apb_penable & alive_reg & rst_n;

  // Decode
  wire aligned = addr_reg[1:0] == 2'b00;
  wire in_global = aligned && addr_reg[11:6] == 6'd0;
  wire [5:0] block = addr_reg[11:6];
  wire in_ctx = aligned && block >= 6'd4 && block < 6'd20;
  wire [`JRT_CTX_W-1:0] ctx = block[`JRT_CTX_W-1:0] - 4'd4;
  wire [5:0] offset = addr_reg[5:0];
  localparam [11:0] CNT0_BASE = `JRT_REG_CNT0_BASE;
  localparam [11:0] CNT1_BASE = `JRT_REG_CNT1_BASE;
  localparam [11:0] OCC_BASE = `JRT_REG_OCC_BASE;
  localparam [3:0] OCC_OUTSTANDING = `JRT_OCC_AXI_OUTSTANDING;

  wire in_counter = aligned && (addr_reg[11:8] == CNT0_BASE[11:8] || addr_reg[11:8] == CNT1_BASE[11:8]);
  wire [6:0] counter_word = {addr_reg[7:4], addr_reg[8], addr_reg[3:2]};
  wire in_occupancy = aligned && addr_reg[11:8] == OCC_BASE[11:8] && !addr_reg[3];
  wire [`JRT_CTX_W-1:0] occupancy_ctx = addr_reg[7:4];

  // Context table
  wire [CTXS*4-1:0] ctx_event;
  wire [CTXS*3-1:0] ctx_err_info;
  wire [CTXS*ADDR_W-1:0] ctx_err_addr;
  wire [CTXS*DATA_W-1:0] ctx_drops;
  wire [CTXS*`JRT_NUM_CNT*DATA_W-1:0] ctx_counters;
  wire ctx_write;

  jrt_ctx_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (ctx_write),
      .wr_ctx       (ctx),
      .wr_offset    (offset),
      .wr_data      (wdata_reg),
      .slots_idle   (slots_idle),
      .mem_idle     (mem_idle),
      .sweep_done   (sweep_done),
      .err_valid    (err_valid),
      .err_ctx      (err_ctx),
      .err_kind     (err_kind),
      .err_write    (err_write),
      .err_addr     (err_addr),
      .rsm_drop     (rsm_drop),
      .cnt_rays_done(cnt_rays_done),
      .cnt_box      (cnt_box),
      .cnt_leaf     (cnt_leaf),
      .cnt_esc      (cnt_esc),
      .cnt_miss     (cnt_miss),
      .cnt_spill    (cnt_spill),
      .cnt_fill     (cnt_fill),
      .cnt_anyhit   (cnt_anyhit),
      .ctx_state    (ctx_state),
      .ctx_weight   (ctx_weight),
      .ctx_min      (ctx_min),
      .ctx_max      (ctx_max),
      .ctx_waymask  (ctx_waymask),
      .ctx_cap      (ctx_cap),
      .ctx_root     (ctx_root),
      .ctx_spill    (ctx_spill),
      .sweep_req    (sweep_req),
      .ctx_event    (ctx_event),
      .ctx_err_info (ctx_err_info),
      .ctx_err_addr (ctx_err_addr),
      .ctx_drops    (ctx_drops),
      .ctx_counters (ctx_counters)
  );

  // Fields of the addressed context
  wire [    `JRT_CST_W-1:0] state = ctx_state[ctx*`JRT_CST_W+:`JRT_CST_W];
  wire [         CNT_W-1:0] min_now = ctx_min[ctx*CNT_W+:CNT_W];
  wire [         CNT_W-1:0] max_now = ctx_max[ctx*CNT_W+:CNT_W];
  wire [    `JRT_CAP_W-1:0] cap_now = ctx_cap[ctx*`JRT_CAP_W+:`JRT_CAP_W];
  wire [              47:6] root_now = ctx_root[ctx*ADDR_W+6+:42];
  wire [             47:11] spill_now = ctx_spill[ctx*ADDR_W+11+:37];

  // Global registers
  reg  [`JRT_ESC_AGE_W-1:0] esc_age_setup_reg;
  reg  [`JRT_ESC_AGE_W-1:0] esc_age_box_reg;
  reg  [`JRT_ESC_AGE_W-1:0] esc_age_leaf_reg;
  reg  [          CTXS-1:0] irq_enable_reg;
  reg  [         CNT_W-1:0] min_sum_reg;
  reg  [               6:0] cap_sum_reg;
  reg  [          CTXS-1:0] irq_status;

  always @(*) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      irq_status[c] = |ctx_event[4*c+:4];
    end
  end

  // Write rules
  wire [9:0] min_sum_new = {1'b0, min_sum_reg} - {1'b0, min_now} + {1'b0, wdata_reg[8:0]};
  wire [7:0] cap_sum_new = {1'b0, cap_sum_reg} - {2'd0, cap_now} + {2'd0, wdata_reg[5:0]};
  wire disabled = state == `JRT_CST_DISABLED;
  reg global_ok;
  reg ctx_ok;

  always @(*) begin
    case (addr_reg)
      `JRT_REG_ESC_AGE_SETUP, `JRT_REG_ESC_AGE_BOX, `JRT_REG_ESC_AGE_LEAF:
      global_ok = wdata_reg[`JRT_ESC_AGE_W-1:0] != {`JRT_ESC_AGE_W{1'b0}};
      `JRT_REG_IRQ_ENABLE: global_ok = 1'b1;
      default: global_ok = 1'b0;
    endcase

    case (offset)
      `JRT_CREG_CMD: begin
        case (wdata_reg)
          `JRT_CMD_ENABLE: ctx_ok = state == `JRT_CST_DISABLED;
          `JRT_CMD_DRAIN: ctx_ok = state == `JRT_CST_RUNNING;
          `JRT_CMD_RESET:
          ctx_ok = state == `JRT_CST_RUNNING || state == `JRT_CST_DRAINING ||
                   state == `JRT_CST_ERROR;
          default: ctx_ok = 1'b0;
        endcase
      end
      `JRT_CREG_EVENT: ctx_ok = 1'b1;
      `JRT_CREG_ROOT_LO: ctx_ok = disabled || wdata_reg[31:6] == root_now[31:6];
      `JRT_CREG_ROOT_HI: ctx_ok = disabled || wdata_reg[15:0] == root_now[47:32];
      `JRT_CREG_SPILL_LO: ctx_ok = disabled || wdata_reg[31:11] == spill_now[31:11];
      `JRT_CREG_SPILL_HI: ctx_ok = disabled || wdata_reg[15:0] == spill_now[47:32];
      `JRT_CREG_WEIGHT: ctx_ok = wdata_reg[`JRT_WEIGHT_W-1:0] != {`JRT_WEIGHT_W{1'b0}};
      `JRT_CREG_SLOTS:
      ctx_ok = wdata_reg[24:16] <= 9'd256 && wdata_reg[8:0] <= wdata_reg[24:16] &&
               min_sum_new <= 10'd256;
      `JRT_CREG_WAYMASK: ctx_ok = wdata_reg[`JRT_WAYS-1:0] != {`JRT_WAYS{1'b0}};
      `JRT_CREG_AXICAP: ctx_ok = cap_sum_new <= 8'd32;
      default: ctx_ok = 1'b0;
    endcase
  end

  wire write_ok = (in_global && global_ok) || (in_ctx && ctx_ok);
  wire write = access & s_apb_pwrite;
  wire write_done = write & write_ok;

  assign ctx_write = write_done & in_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= {CTXS{1'b0}};
      min_sum_reg    <= {CNT_W{1'b0}};
      cap_sum_reg    <= 7'd32;

      esc_age_setup_reg <= `JRT_ESC_AGE_SETUP_RESET;
      esc_age_box_reg   <= `JRT_ESC_AGE_BOX_RESET;
      esc_age_leaf_reg  <= `JRT_ESC_AGE_LEAF_RESET;
    end else begin
      if (write_done && in_global && addr_reg == `JRT_REG_ESC_AGE_SETUP) begin
        esc_age_setup_reg <= wdata_reg[`JRT_ESC_AGE_W-1:0];
      end
      if (write_done && in_global && addr_reg == `JRT_REG_ESC_AGE_BOX) begin
        esc_age_box_reg <= wdata_reg[`JRT_ESC_AGE_W-1:0];
      end
      if (write_done && in_global && addr_reg == `JRT_REG_ESC_AGE_LEAF) begin
        esc_age_leaf_reg <= wdata_reg[`JRT_ESC_AGE_W-1:0];
      end
      if (write_done && in_global && addr_reg == `JRT_REG_IRQ_ENABLE) begin
        irq_enable_reg <= wdata_reg[CTXS-1:0];
      end
      if (ctx_write && offset == `JRT_CREG_SLOTS) begin
        min_sum_reg <= min_sum_new[CNT_W-1:0];
      end
      if (ctx_write && offset == `JRT_CREG_AXICAP) begin
        cap_sum_reg <= cap_sum_new[6:0];
      end
    end
  end

  // Read mux
  reg [DATA_W-1:0] global_data;
  reg [DATA_W-1:0] ctx_data;
  reg [DATA_W-1:0] read_data;
  wire [DATA_W-1:0] counter_data = ctx_counters[counter_word*DATA_W+:DATA_W];
  wire [ADDR_W-1:0] err_addr_now = ctx_err_addr[ctx*ADDR_W+:ADDR_W];
  wire [`JRT_CAP_W-1:0] held_now = mshrs_held[occupancy_ctx*`JRT_CAP_W+:`JRT_CAP_W];
  wire [`JRT_CAP_W-1:0] outstanding_now = axi_outstanding[occupancy_ctx*`JRT_CAP_W+:`JRT_CAP_W];
  wire [DATA_W-1:0] occupancy_data = {
    {(DATA_W - `JRT_CAP_W) {1'b0}}, addr_reg[3:0] == OCC_OUTSTANDING ? outstanding_now : held_now
  };

  always @(*) begin
    case (addr_reg)
      `JRT_REG_ID: global_data = `JRT_ID_VALUE;
      `JRT_REG_ESC_AGE_SETUP: global_data = {{(DATA_W - `JRT_ESC_AGE_W) {1'b0}}, esc_age_setup_reg};
      `JRT_REG_IRQ_STATUS: global_data = {{(DATA_W - CTXS) {1'b0}}, irq_status};
      `JRT_REG_IRQ_ENABLE: global_data = {{(DATA_W - CTXS) {1'b0}}, irq_enable_reg};
      `JRT_REG_MIN_SUM: global_data = {{(DATA_W - CNT_W) {1'b0}}, min_sum_reg};
      `JRT_REG_CAP_SUM: global_data = {25'd0, cap_sum_reg};
      `JRT_REG_FREE_SLOTS: global_data = {{(DATA_W - CNT_W) {1'b0}}, free_slots};
      `JRT_REG_FREE_MSHRS: global_data = {{(DATA_W - `JRT_MSHR_W - 1) {1'b0}}, free_mshrs};
      `JRT_REG_ESC_AGE_BOX: global_data = {{(DATA_W - `JRT_ESC_AGE_W) {1'b0}}, esc_age_box_reg};
      `JRT_REG_ESC_AGE_LEAF: global_data = {{(DATA_W - `JRT_ESC_AGE_W) {1'b0}}, esc_age_leaf_reg};
      default: global_data = {DATA_W{1'b0}};
    endcase

    case (offset)
      `JRT_CREG_STATE: ctx_data = {{(DATA_W - `JRT_CST_W) {1'b0}}, state};
      `JRT_CREG_EVENT: ctx_data = {28'd0, ctx_event[ctx*4+:4]};
      `JRT_CREG_ROOT_LO: ctx_data = {root_now[31:6], 6'd0};
      `JRT_CREG_ROOT_HI: ctx_data = {16'd0, root_now[47:32]};
      `JRT_CREG_SPILL_LO: ctx_data = {spill_now[31:11], 11'd0};
      `JRT_CREG_SPILL_HI: ctx_data = {16'd0, spill_now[47:32]};
      `JRT_CREG_WEIGHT:
      ctx_data = {{(DATA_W - `JRT_WEIGHT_W) {1'b0}}, ctx_weight[ctx*`JRT_WEIGHT_W+:`JRT_WEIGHT_W]};
      `JRT_CREG_SLOTS: ctx_data = {7'd0, max_now, 7'd0, min_now};
      `JRT_CREG_WAYMASK:
      ctx_data = {{(DATA_W - `JRT_WAYS) {1'b0}}, ctx_waymask[ctx*`JRT_WAYS+:`JRT_WAYS]};
      `JRT_CREG_AXICAP: ctx_data = {{(DATA_W - `JRT_CAP_W) {1'b0}}, cap_now};
      `JRT_CREG_ERR_INFO: ctx_data = {29'd0, ctx_err_info[ctx*3+:3]};
      `JRT_CREG_ERR_ADDR_LO: ctx_data = err_addr_now[31:0];
      `JRT_CREG_ERR_ADDR_HI: ctx_data = {16'd0, err_addr_now[47:32]};
      `JRT_CREG_IN_FLIGHT: ctx_data = {{(DATA_W - CNT_W) {1'b0}}, held_count[ctx*CNT_W+:CNT_W]};
      `JRT_CREG_RSM_DROPS: ctx_data = ctx_drops[ctx*DATA_W+:DATA_W];
      default: ctx_data = {DATA_W{1'b0}};
    endcase

    if (in_global) begin
      read_data = global_data;
    end else if (in_ctx) begin
      read_data = ctx_data;
    end else if (in_counter) begin
      read_data = counter_data;
    end else if (in_occupancy) begin
      read_data = occupancy_data;
    end else begin
      read_data = {DATA_W{1'b0}};
    end
  end

  // PREADY, PSLVERR and the interrupt take their reset from port_hold (!rst_n
  // at the top), which reaches nothing else here, because rst_n itself arrives
  // at the end of the buffer tree to every flop. The copy is inverted because
  // synthesis merges two ports that are tied to the same net.
  wire port_write = s_apb_psel & s_apb_penable & s_apb_pwrite & alive_reg & !port_hold;

  assign s_apb_prdata  = read_data;
  assign s_apb_pready  = alive_reg & !port_hold;
  assign s_apb_pslverr = port_write & !write_ok;
  assign irq           = |(irq_status & irq_enable_reg) & !port_hold;
  assign esc_age_setup = esc_age_setup_reg;
  assign esc_age_box   = esc_age_box_reg;
  assign esc_age_leaf  = esc_age_leaf_reg;

endmodule
