// Instance step. An instance record from the leaf line queue is held while the
// ray's world-space origin and direction are read from REQ, then goes through
// the instance transform. The object-space ray is queued for setup, and the
// control state and the stack boundary are updated as it leaves the transform.
// Room in the object queue is reserved when a record is taken, because the
// transform has no ready on its output.
`include "jrt_defs.vh"

module jrt_inst_ctrl #(
    parameter XF_TAG_W = 40
) (
    input clk,
    input rst_n,

    // Instance record from the leaf path
    input                    s_inst_valid,
    output                   s_inst_ready,
    input  [`JRT_SLOT_W-1:0] s_inst_slot,
    input  [            7:0] s_inst_mask,
    input  [`JRT_LINE_W-1:0] s_inst_line,

    // REQ read
    output                   m_req_valid,
    input                    m_req_ready,
    output [`JRT_SLOT_W-1:0] m_req_slot,
    input                    s_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // tmax is not needed in object space
    input  [ `JRT_REQ_W-1:0] s_req_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Instance transform
    output                   m_xf_valid,
    input                    m_xf_ready,
    output [   XF_TAG_W-1:0] m_xf_tag,
    output [`JRT_LINE_W-1:0] m_xf_inst,
    output [           95:0] m_xf_org,
    output [           95:0] m_xf_dir,
    output [            7:0] m_xf_mask,

    input                s_xf_valid,
    input [XF_TAG_W-1:0] s_xf_tag,
    input [        95:0] s_xf_org,
    input [        95:0] s_xf_dir,
    input                s_xf_skip,
    input                s_xf_malformed,
    /* verilator lint_off UNUSEDSIGNAL */
    // A good BLAS base has its low six bits clear
    input [        47:0] s_xf_blas_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input [        31:0] s_xf_inst_id,
    input [         7:0] s_xf_inst_flags,

    // Object-space ray entering the BLAS
    output                   m_ctl_wr_valid,
    output [`JRT_SLOT_W-1:0] m_ctl_wr_slot,
    output [            6:0] m_ctl_wr_fields,
    output [ `JRT_CTL_W-1:0] m_ctl_wr_data,
    output                   m_mark_valid,
    output [`JRT_SLOT_W-1:0] m_mark_slot,

    // Skipped instance goes to the pop queue, a malformed one ends the ray
    output                   m_pop_valid,
    output [`JRT_SLOT_W-1:0] m_pop_slot,
    output                   m_end_valid,
    output [`JRT_SLOT_W-1:0] m_end_slot,

    // Object-space ray toward setup
    output                   m_obj_valid,
    input                    m_obj_ready,
    output [`JRT_SLOT_W-1:0] m_obj_slot,
    output [           95:0] m_obj_org,
    output [           95:0] m_obj_dir,
    output [           31:0] m_obj_tmin,
    output [           31:0] m_obj_inst_id,
    output [            7:0] m_obj_inst_flags
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam LINE_W = `JRT_LINE_W;
  localparam FP_W = `JRT_FP_W;
  localparam VEC_W = `JRT_VEC_W;
  localparam OBJ_DEPTH = 4;
  localparam CREDIT_W = 3;

  // Transform tag and object queue entry
  localparam TAG_TMIN = SLOT_W;
  localparam OBJ_ORG = SLOT_W;
  localparam OBJ_DIR = OBJ_ORG + VEC_W;
  localparam OBJ_TMIN = OBJ_DIR + VEC_W;
  localparam OBJ_INST_ID = OBJ_TMIN + FP_W;
  localparam OBJ_INST_FLAGS = OBJ_INST_ID + `JRT_ID32_W;
  localparam OBJ_W = OBJ_INST_FLAGS + `JRT_IFLAG_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_XFORM = 2'd3;

  localparam [6:0] FIELDS_ENTER = 7'b0111100;

  // Object queue room, taken with the record and returned as the ray leaves
  reg [CREDIT_W-1:0] credit_reg;
  wire credit_take;
  wire [1:0] credit_back;

  reg [1:0] state_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [7:0] mask_reg;
  reg [LINE_W-1:0] line_reg;
  reg [95:0] org_reg;
  reg [95:0] dir_reg;
  reg [31:0] tmin_reg;

  assign s_inst_ready = state_reg == ST_IDLE && credit_reg != {CREDIT_W{1'b0}};
  assign credit_take  = s_inst_valid && s_inst_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= OBJ_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, credit_take} +
                    {{(CREDIT_W - 1) {1'b0}}, credit_back[0]} +
                    {{(CREDIT_W - 1) {1'b0}}, credit_back[1]};
    end
  end

  // One record at a time: read REQ, then hand it to the transform
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (credit_take) state_reg <= ST_READ;
        ST_READ: if (m_req_ready) state_reg <= ST_DATA;
        ST_DATA: if (s_req_valid) state_reg <= ST_XFORM;
        default: if (m_xf_ready) state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (credit_take) begin
      slot_reg <= s_inst_slot;
      mask_reg <= s_inst_mask;
      line_reg <= s_inst_line;
    end
    if (state_reg == ST_DATA && s_req_valid) begin
      org_reg  <= s_req_data[`JRT_REQ0_ORG];
      dir_reg  <= s_req_data[`JRT_REQ0_DIR];
      tmin_reg <= s_req_data[`JRT_REQ0_TMIN];
    end
  end

  assign m_req_valid = state_reg == ST_READ;
  assign m_req_slot  = slot_reg;

  assign m_xf_valid  = state_reg == ST_XFORM;
  assign m_xf_tag    = {tmin_reg, slot_reg};
  assign m_xf_inst   = line_reg;
  assign m_xf_org    = org_reg;
  assign m_xf_dir    = dir_reg;
  assign m_xf_mask   = mask_reg;

  // Transform result
  wire [SLOT_W-1:0] x_slot = s_xf_tag[SLOT_W-1:0];
  wire [FP_W-1:0] x_tmin = s_xf_tag[TAG_TMIN+:FP_W];
  wire x_enter = s_xf_valid && !s_xf_malformed && !s_xf_skip;

  reg [`JRT_CTL_W-1:0] enter_data;

  always @(*) begin
    enter_data = {`JRT_CTL_W{1'b0}};
    enter_data[`JRT_CTL_SPACE] = 1'b1;
    enter_data[`JRT_CTL_NEXT_OFFSET] = {`JRT_OFFSET_W{1'b0}};
    enter_data[`JRT_CTL_NEXT_CODE] = `JRT_CODE_NODE;
    enter_data[`JRT_CTL_BLAS] = s_xf_blas_base[47:6];
  end

  assign m_ctl_wr_valid  = x_enter;
  assign m_ctl_wr_slot   = x_slot;
  assign m_ctl_wr_fields = FIELDS_ENTER;
  assign m_ctl_wr_data   = enter_data;
  assign m_mark_valid    = x_enter;
  assign m_mark_slot     = x_slot;

  assign m_end_valid     = s_xf_valid && s_xf_malformed;
  assign m_end_slot      = x_slot;
  assign m_pop_valid     = s_xf_valid && !s_xf_malformed && s_xf_skip;
  assign m_pop_slot      = x_slot;
  assign credit_back[0]  = s_xf_valid && !x_enter;

  // Object queue
  wire obj_take = m_obj_valid && m_obj_ready;
  wire [OBJ_W-1:0] obj_head;

  assign credit_back[1] = obj_take;

  /* verilator lint_off PINCONNECTEMPTY */
  // Room is tracked by the credits
  jrt_fifo #(
      .WIDTH  (OBJ_W),
      .DEPTH  (OBJ_DEPTH),
      .PTR_W  (2),
      .COUNT_W(3)
  ) u_obj_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(x_enter),
      .s_ready(),
      .s_data ({s_xf_inst_flags, s_xf_inst_id, x_tmin, s_xf_dir, s_xf_org, x_slot}),
      .m_valid(m_obj_valid),
      .m_ready(m_obj_ready),
      .m_data (obj_head),
      .m_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_obj_slot       = obj_head[SLOT_W-1:0];
  assign m_obj_org        = obj_head[OBJ_ORG+:VEC_W];
  assign m_obj_dir        = obj_head[OBJ_DIR+:VEC_W];
  assign m_obj_tmin       = obj_head[OBJ_TMIN+:FP_W];
  assign m_obj_inst_id    = obj_head[OBJ_INST_ID+:`JRT_ID32_W];
  assign m_obj_inst_flags = obj_head[OBJ_INST_FLAGS+:`JRT_IFLAG_W];

endmodule
