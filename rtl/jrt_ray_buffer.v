// Ray arrays, culling distances and per-slot control state. The record arrays
// sit in RAM macros with one named port per user, and where two users share a
// macro port the one on an issue path always wins. The control state is split
// into field groups in flops, each with only the write lanes of the units that
// write it and the read lanes of the units that read it.
`include "jrt_defs.vh"

module jrt_ray_buffer #(
    parameter NUM_CTX_RD    = 8,
    parameter NUM_TAG_RD    = 2,
    parameter NUM_FLAGS_RD  = 2,
    parameter NUM_SPACE_WR  = 3,
    parameter NUM_SPACE_RD  = 2,
    parameter NUM_NEXT_WR   = 4,
    parameter NUM_OFFSET_RD = 2,
    parameter NUM_CODE_RD   = 2,
    parameter NUM_LEAF_WR   = 5,
    parameter NUM_LEAF_RD   = 3,
    parameter NUM_BLAS_RD   = 2,
    parameter NUM_SEQ_WR    = 2,
    parameter NUM_SEQ_RD    = 2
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
    input  [`JRT_SLOT_W-1:0] s_hit_finish_slot,
    output                   m_hit_finish_empty,
    output                   m_hit_leaf_valid,
    output                   m_hit_finish_valid,
    output [ `JRT_REQ_W-1:0] m_hit_data,
    output [ `JRT_REQ_W-1:0] m_hit_finish_data,

    // CAND: commit writes and reads for a resume, and any-hit jobs read
    input                    s_cand_valid,
    input                    s_cand_write,
    input  [`JRT_SLOT_W-1:0] s_cand_slot,
    input  [ `JRT_REQ_W-1:0] s_cand_wdata,
    output [ `JRT_REQ_W-1:0] m_cand_rdata,
    input                    s_cand_job_valid,
    input  [`JRT_SLOT_W-1:0] s_cand_job_slot,
    output [ `JRT_REQ_W-1:0] m_cand_job_rdata,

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

    // Owner: admission writes
    input                                  s_owner_wr_valid,
    input  [              `JRT_SLOT_W-1:0] s_owner_wr_slot,
    input  [               `JRT_CTX_W-1:0] s_owner_wr_ctx,
    input  [              `JRT_PORT_W-1:0] s_owner_wr_port,
    input  [               `JRT_TAG_W-1:0] s_owner_wr_tag,
    input  [             `JRT_RFLAG_W-1:0] s_owner_wr_flags,
    input  [                `JRT_WAYS-1:0] s_owner_wr_mask,
    input  [   NUM_CTX_RD*`JRT_SLOT_W-1:0] s_ctx_rd_slot,
    output [    NUM_CTX_RD*`JRT_CTX_W-1:0] m_ctx_rd_data,
    input  [              `JRT_SLOT_W-1:0] s_port_rd_slot,
    output [              `JRT_PORT_W-1:0] m_port_rd_data,
    input  [   NUM_TAG_RD*`JRT_SLOT_W-1:0] s_tag_rd_slot,
    output [    NUM_TAG_RD*`JRT_TAG_W-1:0] m_tag_rd_data,
    input  [ NUM_FLAGS_RD*`JRT_SLOT_W-1:0] s_flags_rd_slot,
    output [NUM_FLAGS_RD*`JRT_RFLAG_W-1:0] m_flags_rd_data,
    input  [              `JRT_SLOT_W-1:0] s_mask_rd_slot,
    output [                `JRT_WAYS-1:0] m_mask_rd_data,

    // Space
    input  [            NUM_SPACE_WR-1:0] s_space_wr_valid,
    input  [NUM_SPACE_WR*`JRT_SLOT_W-1:0] s_space_wr_slot,
    input  [            NUM_SPACE_WR-1:0] s_space_wr_data,
    input  [NUM_SPACE_RD*`JRT_SLOT_W-1:0] s_space_rd_slot,
    output [            NUM_SPACE_RD-1:0] m_space_rd_data,

    // Next node, offset and stack code
    input  [                NUM_NEXT_WR-1:0] s_next_wr_valid,
    input  [    NUM_NEXT_WR*`JRT_SLOT_W-1:0] s_next_wr_slot,
    input  [  NUM_NEXT_WR*`JRT_OFFSET_W-1:0] s_next_wr_offset,
    input  [    NUM_NEXT_WR*`JRT_CODE_W-1:0] s_next_wr_code,
    input  [  NUM_OFFSET_RD*`JRT_SLOT_W-1:0] s_offset_rd_slot,
    output [NUM_OFFSET_RD*`JRT_OFFSET_W-1:0] m_offset_rd_data,
    input  [    NUM_CODE_RD*`JRT_SLOT_W-1:0] s_code_rd_slot,
    output [    NUM_CODE_RD*`JRT_CODE_W-1:0] m_code_rd_data,

    // Leaf position
    input  [            NUM_LEAF_WR-1:0] s_leaf_wr_valid,
    input  [NUM_LEAF_WR*`JRT_SLOT_W-1:0] s_leaf_wr_slot,
    input  [          NUM_LEAF_WR*3-1:0] s_leaf_wr_data,
    input  [NUM_LEAF_RD*`JRT_SLOT_W-1:0] s_leaf_rd_slot,
    output [          NUM_LEAF_RD*3-1:0] m_leaf_rd_data,

    // BLAS base: the instance step writes
    input                                    s_blas_wr_valid,
    input  [                `JRT_SLOT_W-1:0] s_blas_wr_slot,
    input  [                `JRT_ADDR_W-7:0] s_blas_wr_data,
    input  [    NUM_BLAS_RD*`JRT_SLOT_W-1:0] s_blas_rd_slot,
    output [NUM_BLAS_RD*(`JRT_ADDR_W-6)-1:0] m_blas_rd_data,

    // Park sequence
    input  [            NUM_SEQ_WR-1:0] s_seq_wr_valid,
    input  [NUM_SEQ_WR*`JRT_SLOT_W-1:0] s_seq_wr_slot,
    input  [NUM_SEQ_RD*`JRT_SLOT_W-1:0] s_seq_rd_slot,
    output [ NUM_SEQ_RD*`JRT_SEQ_W-1:0] m_seq_rd_data
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam REC_W = `JRT_REQ_W;
  localparam FP_W = `JRT_FP_W;

  // REQ port arbitration, round robin over write, setup read and transform read
  reg  [1:0] req_turn_reg;
  wire [2:0] req_want = {s_req_xform_valid, s_req_setup_valid, s_req_wr_valid};
  reg  [2:0] req_grant;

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

  // HIT: commit and leaf issue never wait. The finish lane reads its own copy,
  // which takes every HIT write, so leaf issue never holds a finish off.
  assign s_hit_init_ready = ~s_hit_commit_valid;

  wire hit_we = s_hit_commit_valid | s_hit_init_valid;
  wire [SLOT_W-1:0] hit_waddr = s_hit_commit_valid ? s_hit_commit_slot : s_hit_init_slot;
  wire [REC_W-1:0] hit_wdata = s_hit_commit_valid ? s_hit_commit_data : s_hit_init_data;

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_hit (
      .clk    (clk),
      .s_we   (hit_we),
      .s_waddr(hit_waddr),
      .s_wdata(hit_wdata),
      .s_re   (s_hit_leaf_valid),
      .s_raddr(s_hit_leaf_slot),
      .m_rdata(m_hit_data)
  );

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_hit_finish (
      .clk    (clk),
      .s_we   (hit_we),
      .s_waddr(hit_waddr),
      .s_wdata(hit_wdata),
      .s_re   (s_hit_finish_valid),
      .s_raddr(s_hit_finish_slot),
      .m_rdata(m_hit_finish_data)
  );

  reg hit_leaf_valid_reg;
  reg hit_finish_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_leaf_valid_reg   <= 1'b0;
      hit_finish_valid_reg <= 1'b0;
    end else begin
      hit_leaf_valid_reg   <= s_hit_leaf_valid;
      hit_finish_valid_reg <= s_hit_finish_valid;
    end
  end

  assign m_hit_leaf_valid   = hit_leaf_valid_reg;
  assign m_hit_finish_valid = hit_finish_valid_reg;

  // Empty flags of HIT, written with it, so that a finish without a hit needs
  // no read. Leaf issue takes the read port in most cycles of a busy tri pipe.
  localparam HIT_EMPTY_BIT = 193;

  reg [NUM_SLOTS-1:0] hit_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_empty_reg <= {NUM_SLOTS{1'b1}};
    end else if (hit_we) begin
      hit_empty_reg[hit_waddr] <= hit_wdata[HIT_EMPTY_BIT];
    end
  end

  assign m_hit_finish_empty = hit_empty_reg[s_hit_finish_slot];

  // CAND, and a copy that takes every CAND write for the any-hit jobs, whose
  // reads would otherwise wait for cycles without a park or a resume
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

  jrt_ram_1r1w #(
      .DEPTH (NUM_SLOTS),
      .WIDTH (REC_W),
      .ADDR_W(SLOT_W)
  ) u_cand_job (
      .clk    (clk),
      .s_we   (s_cand_valid & s_cand_write),
      .s_waddr(s_cand_slot),
      .s_wdata(s_cand_wdata),
      .s_re   (s_cand_job_valid),
      .s_raddr(s_cand_job_slot),
      .m_rdata(m_cand_job_rdata)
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
  // The state field is never written with anything but zero and has no
  // reader, so it has no storage. Only space and the park sequence are reset,
  // because every other field is written at admission or before its first
  // reader.
  jrt_ray_field #(
      .WIDTH (`JRT_CTX_W),
      .NUM_WR(1),
      .NUM_RD(NUM_CTX_RD),
      .RESET (0)
  ) u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_owner_wr_valid),
      .s_wr_slot (s_owner_wr_slot),
      .s_wr_data (s_owner_wr_ctx),
      .s_rd_slot (s_ctx_rd_slot),
      .m_rd_data (m_ctx_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_PORT_W),
      .NUM_WR(1),
      .NUM_RD(1),
      .RESET (0)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_owner_wr_valid),
      .s_wr_slot (s_owner_wr_slot),
      .s_wr_data (s_owner_wr_port),
      .s_rd_slot (s_port_rd_slot),
      .m_rd_data (m_port_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_TAG_W),
      .NUM_WR(1),
      .NUM_RD(NUM_TAG_RD),
      .RESET (0)
  ) u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_owner_wr_valid),
      .s_wr_slot (s_owner_wr_slot),
      .s_wr_data (s_owner_wr_tag),
      .s_rd_slot (s_tag_rd_slot),
      .m_rd_data (m_tag_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_RFLAG_W),
      .NUM_WR(1),
      .NUM_RD(NUM_FLAGS_RD),
      .RESET (0)
  ) u_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_owner_wr_valid),
      .s_wr_slot (s_owner_wr_slot),
      .s_wr_data (s_owner_wr_flags),
      .s_rd_slot (s_flags_rd_slot),
      .m_rd_data (m_flags_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_WAYS),
      .NUM_WR(1),
      .NUM_RD(1),
      .RESET (0)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_owner_wr_valid),
      .s_wr_slot (s_owner_wr_slot),
      .s_wr_data (s_owner_wr_mask),
      .s_rd_slot (s_mask_rd_slot),
      .m_rd_data (m_mask_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (1),
      .NUM_WR(NUM_SPACE_WR),
      .NUM_RD(NUM_SPACE_RD),
      .RESET (1)
  ) u_space (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_space_wr_valid),
      .s_wr_slot (s_space_wr_slot),
      .s_wr_data (s_space_wr_data),
      .s_rd_slot (s_space_rd_slot),
      .m_rd_data (m_space_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_OFFSET_W),
      .NUM_WR(NUM_NEXT_WR),
      .NUM_RD(NUM_OFFSET_RD),
      .RESET (0)
  ) u_offset (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_next_wr_valid),
      .s_wr_slot (s_next_wr_slot),
      .s_wr_data (s_next_wr_offset),
      .s_rd_slot (s_offset_rd_slot),
      .m_rd_data (m_offset_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_CODE_W),
      .NUM_WR(NUM_NEXT_WR),
      .NUM_RD(NUM_CODE_RD),
      .RESET (0)
  ) u_code (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_next_wr_valid),
      .s_wr_slot (s_next_wr_slot),
      .s_wr_data (s_next_wr_code),
      .s_rd_slot (s_code_rd_slot),
      .m_rd_data (m_code_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (3),
      .NUM_WR(NUM_LEAF_WR),
      .NUM_RD(NUM_LEAF_RD),
      .RESET (0)
  ) u_leaf (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_leaf_wr_valid),
      .s_wr_slot (s_leaf_wr_slot),
      .s_wr_data (s_leaf_wr_data),
      .s_rd_slot (s_leaf_rd_slot),
      .m_rd_data (m_leaf_rd_data)
  );

  jrt_ray_field #(
      .WIDTH (`JRT_ADDR_W - 6),
      .NUM_WR(1),
      .NUM_RD(NUM_BLAS_RD),
      .RESET (0)
  ) u_blas (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_blas_wr_valid),
      .s_wr_slot (s_blas_wr_slot),
      .s_wr_data (s_blas_wr_data),
      .s_rd_slot (s_blas_rd_slot),
      .m_rd_data (m_blas_rd_data)
  );

  jrt_ray_seq #(
      .NUM_WR(NUM_SEQ_WR),
      .NUM_RD(NUM_SEQ_RD)
  ) u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_seq_wr_valid),
      .s_wr_slot (s_seq_wr_slot),
      .s_rd_slot (s_seq_rd_slot),
      .m_rd_data (m_seq_rd_data)
  );

endmodule
