// Ray arrays, culling distances and per-slot control state. The record arrays
// sit in RAM macros with one named port per user, and where two users share a
// macro port the one on an issue path always wins. Control state lives in
// flops with generic write ports that carry a field mask, and read ports that
// return a slot's whole control record.
`include "jrt_defs.vh"

module jrt_ray_buffer #(
    parameter NUM_CTL_WR = 4,
    parameter NUM_CTL_RD = 4
) (
    input clk,
    input rst_n,

    // REQ: intake writes, setup and the instance transform read
    input                    s_req_wr_valid,
    output                   s_req_wr_ready,
    input  [`JRT_SLOT_W-1:0] s_req_wr_slot,
    input  [ `JRT_REQ_W-1:0] s_req_wr_data,
    input                    s_req_setup_valid,
    output                   s_req_setup_ready,
    input  [`JRT_SLOT_W-1:0] s_req_setup_slot,
    input                    s_req_xform_valid,
    output                   s_req_xform_ready,
    input  [`JRT_SLOT_W-1:0] s_req_xform_slot,
    output                   m_req_setup_valid,
    output                   m_req_xform_valid,
    output [ `JRT_REQ_W-1:0] m_req_data,

    // WBOX and OBOX: setup writes, box issue reads
    input                    s_box_wr_valid,
    input                    s_box_wr_object,
    input  [`JRT_SLOT_W-1:0] s_box_wr_slot,
    input  [ `JRT_REQ_W-1:0] s_box_wr_data,
    input                    s_box_rd_valid,
    input                    s_box_rd_object,
    input  [`JRT_SLOT_W-1:0] s_box_rd_slot,
    output [ `JRT_REQ_W-1:0] m_box_rd_data,

    // WTRI and OTRI: setup writes, leaf issue reads
    input                    s_tri_wr_valid,
    input                    s_tri_wr_object,
    input  [`JRT_SLOT_W-1:0] s_tri_wr_slot,
    input  [ `JRT_REQ_W-1:0] s_tri_wr_data,
    input                    s_tri_rd_valid,
    input                    s_tri_rd_object,
    input  [`JRT_SLOT_W-1:0] s_tri_rd_slot,
    output [ `JRT_REQ_W-1:0] m_tri_rd_data,

    // HIT: commit and setup write, leaf issue and finish read
    input                    s_hit_commit_valid,
    input  [`JRT_SLOT_W-1:0] s_hit_commit_slot,
    input  [ `JRT_REQ_W-1:0] s_hit_commit_data,
    input                    s_hit_init_valid,
    output                   s_hit_init_ready,
    input  [`JRT_SLOT_W-1:0] s_hit_init_slot,
    input  [ `JRT_REQ_W-1:0] s_hit_init_data,
    input                    s_hit_leaf_valid,
    input  [`JRT_SLOT_W-1:0] s_hit_leaf_slot,
    input                    s_hit_finish_valid,
    output                   s_hit_finish_ready,
    input  [`JRT_SLOT_W-1:0] s_hit_finish_slot,
    output                   m_hit_leaf_valid,
    output                   m_hit_finish_valid,
    output [ `JRT_REQ_W-1:0] m_hit_data,

    // CAND: commit only
    input                    s_cand_valid,
    input                    s_cand_write,
    input  [`JRT_SLOT_W-1:0] s_cand_slot,
    input  [ `JRT_REQ_W-1:0] s_cand_wdata,
    output [ `JRT_REQ_W-1:0] m_cand_rdata,

    // Culling distance: setup initializes, commit refreshes
    input                    s_cull_init_valid,
    input  [`JRT_SLOT_W-1:0] s_cull_init_slot,
    input  [  `JRT_FP_W-1:0] s_cull_init_data,
    input                    s_cull_wr_valid,
    input  [`JRT_SLOT_W-1:0] s_cull_wr_slot,
    input  [  `JRT_FP_W-1:0] s_cull_wr_data,
    input  [`JRT_SLOT_W-1:0] s_cull_box_slot,
    output [  `JRT_FP_W-1:0] m_cull_box,
    input  [`JRT_SLOT_W-1:0] s_cull_leaf_slot,
    output [  `JRT_FP_W-1:0] m_cull_leaf,
    input  [`JRT_SLOT_W-1:0] s_cull_stack_slot,
    output [  `JRT_FP_W-1:0] m_cull_stack,

    // Control state
    input  [            NUM_CTL_WR-1:0] s_ctl_wr_valid,
    input  [NUM_CTL_WR*`JRT_SLOT_W-1:0] s_ctl_wr_slot,
    input  [          NUM_CTL_WR*7-1:0] s_ctl_wr_fields,
    input  [        NUM_CTL_WR*148-1:0] s_ctl_wr_data,
    input  [NUM_CTL_RD*`JRT_SLOT_W-1:0] s_ctl_rd_slot,
    output [        NUM_CTL_RD*148-1:0] m_ctl_rd_data
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam REC_W = `JRT_REQ_W;
  localparam FP_W = `JRT_FP_W;

  // Control record layout
  localparam CTL_W = 148;
  localparam STATE_LSB = 0;
  localparam STATE_W = 4;
  localparam OWNER_LSB = 4;
  localparam OWNER_W = 54;
  localparam SPACE_LSB = 58;
  localparam NEXT_LSB = 59;
  localparam NEXT_W = 36;
  localparam LEAF_LSB = 95;
  localparam LEAF_W = 3;
  localparam BLAS_LSB = 98;
  localparam BLAS_W = 42;
  localparam SEQ_W = 8;

  // Field-mask bits
  localparam FIELD_STATE = 0;
  localparam FIELD_OWNER = 1;
  localparam FIELD_SPACE = 2;
  localparam FIELD_NEXT = 3;
  localparam FIELD_LEAF = 4;
  localparam FIELD_BLAS = 5;
  localparam FIELD_SEQ = 6;
  localparam NUM_FIELDS = 7;

  integer i;
  integer p;

  // REQ port arbitration, round robin over write, setup read and transform read
  reg [1:0] req_turn_reg;
  wire [2:0] req_want = {s_req_xform_valid, s_req_setup_valid, s_req_wr_valid};
  reg [2:0] req_grant;

  always @(*) begin
    req_grant = 3'b000;
    case (req_turn_reg)
      2'd0: begin
        if (req_want[0]) req_grant = 3'b001;
        else if (req_want[1]) req_grant = 3'b010;
        else if (req_want[2]) req_grant = 3'b100;
      end
      2'd1: begin
        if (req_want[1]) req_grant = 3'b010;
        else if (req_want[2]) req_grant = 3'b100;
        else if (req_want[0]) req_grant = 3'b001;
      end
      default: begin
        if (req_want[2]) req_grant = 3'b100;
        else if (req_want[0]) req_grant = 3'b001;
        else if (req_want[1]) req_grant = 3'b010;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_turn_reg <= 2'd0;
    end else if (req_grant[0]) begin
      req_turn_reg <= 2'd1;
    end else if (req_grant[1]) begin
      req_turn_reg <= 2'd2;
    end else if (req_grant[2]) begin
      req_turn_reg <= 2'd0;
    end
  end

  assign s_req_wr_ready    = req_grant[0];
  assign s_req_setup_ready = req_grant[1];
  assign s_req_xform_ready = req_grant[2];

  wire [SLOT_W-1:0] req_addr = req_grant[0] ? s_req_wr_slot :
                               req_grant[1] ? s_req_setup_slot : s_req_xform_slot;

  jrt_ram_sp #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_req (
      .clk    (clk),
      .s_en   (|req_grant),
      .s_we   (req_grant[0]),
      .s_addr (req_addr),
      .s_wdata(s_req_wr_data),
      .m_rdata(m_req_data)
  );

  reg req_setup_valid_reg;
  reg req_xform_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_setup_valid_reg <= 1'b0;
      req_xform_valid_reg <= 1'b0;
    end else begin
      req_setup_valid_reg <= req_grant[1];
      req_xform_valid_reg <= req_grant[2];
    end
  end

  assign m_req_setup_valid = req_setup_valid_reg;
  assign m_req_xform_valid = req_xform_valid_reg;

  // Box records, one macro per space
  wire [REC_W-1:0] wbox_rdata;
  wire [REC_W-1:0] obox_rdata;
  reg              box_object_reg;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_wbox (
      .clk    (clk),
      .s_we   (s_box_wr_valid & ~s_box_wr_object),
      .s_waddr(s_box_wr_slot),
      .s_wdata(s_box_wr_data),
      .s_re   (s_box_rd_valid & ~s_box_rd_object),
      .s_raddr(s_box_rd_slot),
      .m_rdata(wbox_rdata)
  );

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_obox (
      .clk    (clk),
      .s_we   (s_box_wr_valid & s_box_wr_object),
      .s_waddr(s_box_wr_slot),
      .s_wdata(s_box_wr_data),
      .s_re   (s_box_rd_valid & s_box_rd_object),
      .s_raddr(s_box_rd_slot),
      .m_rdata(obox_rdata)
  );

  // Triangle records, one macro per space
  wire [REC_W-1:0] wtri_rdata;
  wire [REC_W-1:0] otri_rdata;
  reg              tri_object_reg;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_wtri (
      .clk    (clk),
      .s_we   (s_tri_wr_valid & ~s_tri_wr_object),
      .s_waddr(s_tri_wr_slot),
      .s_wdata(s_tri_wr_data),
      .s_re   (s_tri_rd_valid & ~s_tri_rd_object),
      .s_raddr(s_tri_rd_slot),
      .m_rdata(wtri_rdata)
  );

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_otri (
      .clk    (clk),
      .s_we   (s_tri_wr_valid & s_tri_wr_object),
      .s_waddr(s_tri_wr_slot),
      .s_wdata(s_tri_wr_data),
      .s_re   (s_tri_rd_valid & s_tri_rd_object),
      .s_raddr(s_tri_rd_slot),
      .m_rdata(otri_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      box_object_reg <= 1'b0;
      tri_object_reg <= 1'b0;
    end else begin
      if (s_box_rd_valid) begin
        box_object_reg <= s_box_rd_object;
      end
      if (s_tri_rd_valid) begin
        tri_object_reg <= s_tri_rd_object;
      end
    end
  end

  assign m_box_rd_data = box_object_reg ? obox_rdata : wbox_rdata;
  assign m_tri_rd_data = tri_object_reg ? otri_rdata : wtri_rdata;

  // HIT: commit and leaf issue never wait
  assign s_hit_init_ready = ~s_hit_commit_valid;
  assign s_hit_finish_ready = ~s_hit_leaf_valid;

  wire hit_we = s_hit_commit_valid | s_hit_init_valid;
  wire hit_re = s_hit_leaf_valid | s_hit_finish_valid;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_hit (
      .clk    (clk),
      .s_we   (hit_we),
      .s_waddr(s_hit_commit_valid ? s_hit_commit_slot : s_hit_init_slot),
      .s_wdata(s_hit_commit_valid ? s_hit_commit_data : s_hit_init_data),
      .s_re   (hit_re),
      .s_raddr(s_hit_leaf_valid ? s_hit_leaf_slot : s_hit_finish_slot),
      .m_rdata(m_hit_data)
  );

  reg hit_leaf_valid_reg;
  reg hit_finish_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_leaf_valid_reg   <= 1'b0;
      hit_finish_valid_reg <= 1'b0;
    end else begin
      hit_leaf_valid_reg   <= s_hit_leaf_valid;
      hit_finish_valid_reg <= s_hit_finish_valid & ~s_hit_leaf_valid;
    end
  end

  assign m_hit_leaf_valid   = hit_leaf_valid_reg;
  assign m_hit_finish_valid = hit_finish_valid_reg;

  // CAND
  jrt_ram_sp #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_cand (
      .clk    (clk),
      .s_en   (s_cand_valid),
      .s_we   (s_cand_write),
      .s_addr (s_cand_slot),
      .s_wdata(s_cand_wdata),
      .m_rdata(m_cand_rdata)
  );

  // Culling distances
  // The array is written before any reader uses a slot, so it is not reset.
  reg [FP_W-1:0] cull_reg[0:NUM_SLOTS-1];

  always @(posedge clk) begin
    if (s_cull_init_valid) begin
      cull_reg[s_cull_init_slot] <= s_cull_init_data;
    end
    if (s_cull_wr_valid) begin
      cull_reg[s_cull_wr_slot] <= s_cull_wr_data;
    end
  end

  assign m_cull_box   = cull_reg[s_cull_box_slot];
  assign m_cull_leaf  = cull_reg[s_cull_leaf_slot];
  assign m_cull_stack = cull_reg[s_cull_stack_slot];

  // Control state
  // State, space and park sequence are reset. The other fields are written
  // at admission or before the first reader of the slot.
  reg  [   STATE_W-1:0] state_reg  [ 0:NUM_SLOTS-1];
  reg  [   OWNER_W-1:0] owner_reg  [ 0:NUM_SLOTS-1];
  reg  [ NUM_SLOTS-1:0] space_reg;
  reg  [    NEXT_W-1:0] next_reg   [ 0:NUM_SLOTS-1];
  reg  [    LEAF_W-1:0] leaf_reg   [ 0:NUM_SLOTS-1];
  reg  [    BLAS_W-1:0] blas_reg   [ 0:NUM_SLOTS-1];
  reg  [     SEQ_W-1:0] seq_reg    [ 0:NUM_SLOTS-1];

  // Write ports
  wire [    SLOT_W-1:0] port_slot  [0:NUM_CTL_WR-1];
  wire [NUM_FIELDS-1:0] port_fields[0:NUM_CTL_WR-1];
  wire [     CTL_W-1:0] port_data  [0:NUM_CTL_WR-1];

  genvar g;
  generate
    for (g = 0; g < NUM_CTL_WR; g = g + 1) begin : g_ctl_wr
      assign port_slot[g] = s_ctl_wr_slot[g*SLOT_W+:SLOT_W];
      assign port_fields[g] = s_ctl_wr_fields[g*NUM_FIELDS+:NUM_FIELDS] & {NUM_FIELDS{s_ctl_wr_valid[g]}};
      assign port_data[g] = s_ctl_wr_data[g*CTL_W+:CTL_W];
    end
  endgenerate

  // Later ports win on a shared slot and field. The sequence field only
  // advances, so its bits in the write data are ignored.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        state_reg[i] <= {STATE_W{1'b0}};
        seq_reg[i]   <= {SEQ_W{1'b0}};
      end
      space_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      for (p = 0; p < NUM_CTL_WR; p = p + 1) begin
        if (port_fields[p][FIELD_STATE]) begin
          state_reg[port_slot[p]] <= port_data[p][STATE_LSB+:STATE_W];
        end
        if (port_fields[p][FIELD_SPACE]) begin
          space_reg[port_slot[p]] <= port_data[p][SPACE_LSB];
        end
        if (port_fields[p][FIELD_SEQ]) begin
          seq_reg[port_slot[p]] <= seq_reg[port_slot[p]] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NUM_CTL_WR; p = p + 1) begin
      if (port_fields[p][FIELD_OWNER]) begin
        owner_reg[port_slot[p]] <= port_data[p][OWNER_LSB+:OWNER_W];
      end
      if (port_fields[p][FIELD_NEXT]) begin
        next_reg[port_slot[p]] <= port_data[p][NEXT_LSB+:NEXT_W];
      end
      if (port_fields[p][FIELD_LEAF]) begin
        leaf_reg[port_slot[p]] <= port_data[p][LEAF_LSB+:LEAF_W];
      end
      if (port_fields[p][FIELD_BLAS]) begin
        blas_reg[port_slot[p]] <= port_data[p][BLAS_LSB+:BLAS_W];
      end
    end
  end

  // Read ports
  generate
    for (g = 0; g < NUM_CTL_RD; g = g + 1) begin : g_ctl_rd
      wire [SLOT_W-1:0] slot = s_ctl_rd_slot[g*SLOT_W+:SLOT_W];
      assign m_ctl_rd_data[g*CTL_W+:CTL_W] = {
        seq_reg[slot],
        blas_reg[slot],
        leaf_reg[slot],
        next_reg[slot],
        space_reg[slot],
        owner_reg[slot],
        state_reg[slot]
      };
    end
  endgenerate

endmodule
