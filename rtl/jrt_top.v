// Jonkoping-RTU top level. Every unit is instantiated once, and the traversal
// control modules join them: they move ray slots between the ready lists, the
// node cache, the pipelines, the stack, commit and the result unit.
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

  localparam NUM_CTX = `JRT_NUM_CTX;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam CTX_W = `JRT_CTX_W;
  localparam CTL_W = `JRT_CTL_W;
  localparam REC_W = `JRT_REQ_W;
  localparam AGE_W = `JRT_AGE_W;
  localparam STATUS_W = `JRT_STATUS_W;
  localparam SETUP_TAG_W = 81;
  localparam BOX_TAG_W = 13;
  localparam TRI_TAG_W = 83;
  localparam XF_TAG_W = 40;
  localparam NUM_END = 7;
  localparam [STATUS_W-1:0] ST_MEM_ERROR = `JRT_ST_MEM_ERROR;
  localparam [STATUS_W-1:0] ST_BVH_ERROR = `JRT_ST_BVH_ERROR;
  localparam [STATUS_W-1:0] ST_ABORTED = `JRT_ST_ABORTED;

  // Reset of the gates on the block's outputs, apart from the units' reset trees
  wire port_hold = !rst_n;

  // Register file and contexts
  wire [NUM_CTX*`JRT_CST_W-1:0] ctx_state;
  wire [NUM_CTX*`JRT_WEIGHT_W-1:0] ctx_weight;
  wire [NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_min;
  wire [NUM_CTX*`JRT_SLOT_CNT_W-1:0] ctx_max;
  wire [NUM_CTX*`JRT_WAYS-1:0] ctx_waymask;
  wire [NUM_CTX*`JRT_CAP_W-1:0] ctx_cap;
  wire [NUM_CTX*`JRT_ADDR_W-1:0] ctx_root;
  wire [NUM_CTX*`JRT_ADDR_W-1:0] ctx_spill;
  wire [NUM_CTX-1:0] sweep_req;
  wire [`JRT_ESC_AGE_W-1:0] esc_age_setup;
  wire [`JRT_ESC_AGE_W-1:0] esc_age_box;
  wire [`JRT_ESC_AGE_W-1:0] esc_age_leaf;

  wire [NUM_CTX*`JRT_SLOT_CNT_W-1:0] held_count;
  wire [`JRT_SLOT_CNT_W-1:0] free_slots;
  wire [NUM_CTX-1:0] slots_idle;
  wire [NUM_CTX*`JRT_WEIGHT_W-1:0] effective_weight;
  wire [`JRT_CAP_W-1:0] free_mshrs;
  wire [NUM_CTX-1:0] cache_quiet;
  wire [NUM_CTX-1:0] axi_idle;
  wire [NUM_CTX-1:0] sweep_done;
  wire err_valid;
  wire [CTX_W-1:0] err_ctx;
  wire [1:0] err_kind;
  wire err_write;
  wire [`JRT_ADDR_W-1:0] err_addr;
  wire [NUM_CTX-1:0] rsm_drop;
  wire [NUM_CTX-1:0] rays_done;
  wire [NUM_CTX-1:0] cnt_box;
  wire [NUM_CTX-1:0] cnt_leaf;
  wire [2*NUM_CTX-1:0] cnt_esc;
  wire [NUM_CTX-1:0] cnt_miss;
  wire [NUM_CTX-1:0] cnt_spill;
  wire [NUM_CTX-1:0] cnt_fill;
  wire [3*NUM_CTX-1:0] cnt_anyhit;
  wire [NUM_CTX*`JRT_CAP_W-1:0] mshrs_held;
  wire [NUM_CTX*`JRT_CAP_W-1:0] axi_outstanding;

  jrt_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_hold      (port_hold),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .held_count     (held_count),
      .free_slots     (free_slots),
      .free_mshrs     (free_mshrs),
      .mshrs_held     (mshrs_held),
      .axi_outstanding(axi_outstanding),
      .slots_idle     (slots_idle),
      .mem_idle       (cache_quiet & axi_idle),
      .sweep_done     (sweep_done),
      .err_valid      (err_valid),
      .err_ctx        (err_ctx),
      .err_kind       (err_kind),
      .err_write      (err_write),
      .err_addr       (err_addr),
      .rsm_drop       (rsm_drop),
      .cnt_rays_done  (rays_done),
      .cnt_box        (cnt_box),
      .cnt_leaf       (cnt_leaf),
      .cnt_esc        (cnt_esc),
      .cnt_miss       (cnt_miss),
      .cnt_spill      (cnt_spill),
      .cnt_fill       (cnt_fill),
      .cnt_anyhit     (cnt_anyhit),
      .ctx_state      (ctx_state),
      .ctx_weight     (ctx_weight),
      .ctx_min        (ctx_min),
      .ctx_max        (ctx_max),
      .ctx_waymask    (ctx_waymask),
      .ctx_cap        (ctx_cap),
      .ctx_root       (ctx_root),
      .ctx_spill      (ctx_spill),
      .sweep_req      (sweep_req),
      .esc_age_setup  (esc_age_setup),
      .esc_age_box    (esc_age_box),
      .esc_age_leaf   (esc_age_leaf)
  );

  // Ray buffer
  wire req_wr_ready;
  wire req_setup_valid;
  wire req_setup_ready;
  wire [SLOT_W-1:0] req_setup_slot;
  wire req_xform_valid;
  wire req_xform_ready;
  wire [SLOT_W-1:0] req_xform_slot;
  wire req_setup_rvalid;
  wire req_xform_rvalid;
  wire [REC_W-1:0] req_rdata;

  wire box_wr_valid;
  wire box_wr_object;
  wire [SLOT_W-1:0] box_wr_slot;
  wire [REC_W-1:0] box_wr_data;
  wire box_rd_valid;
  wire box_rd_object;
  wire [SLOT_W-1:0] box_rd_slot;
  wire [REC_W-1:0] box_rd_data;
  wire tri_wr_valid;
  wire tri_wr_object;
  wire [SLOT_W-1:0] tri_wr_slot;
  wire [REC_W-1:0] tri_wr_data;
  wire tri_rd_valid;
  wire tri_rd_object;
  wire [SLOT_W-1:0] tri_rd_slot;
  wire [REC_W-1:0] tri_rd_data;

  wire hit_commit_valid;
  wire [REC_W-1:0] hit_commit_data;
  wire hit_init_valid;
  wire hit_init_ready;
  wire [SLOT_W-1:0] hit_init_slot;
  wire [REC_W-1:0] hit_init_data;
  wire hit_leaf_valid;
  wire [SLOT_W-1:0] hit_leaf_slot;
  wire hit_finish_valid;
  wire [SLOT_W-1:0] hit_finish_slot;
  wire hit_finish_empty;
  wire hit_finish_rvalid;
  wire [REC_W-1:0] hit_rdata;
  wire [REC_W-1:0] hit_finish_rdata;
  wire cand_job_valid;
  wire [SLOT_W-1:0] cand_job_slot;
  wire [REC_W-1:0] cand_job_rdata;

  // Commit's divide list, counted against the setup limits
  wire list_join_valid;
  wire list_take_valid;
  wire [SLOT_W-1:0] list_take_slot;
  wire fin_set_valid;
  wire [SLOT_W-1:0] fin_set_slot;

  wire park_valid;
  wire cand_valid;
  wire [SLOT_W-1:0] cand_slot;
  wire [192:0] cand_record;
  wire hit_write;
  wire [SLOT_W-1:0] rec_slot;
  wire [31:0] rec_t;
  wire [31:0] rec_det;
  wire [31:0] rec_u;
  wire [31:0] rec_v;
  wire [31:0] rec_prim;
  wire [31:0] rec_inst;
  wire rec_front;
  wire [REC_W-1:0] cand_wdata;
  wire cand_rd_valid;
  wire [SLOT_W-1:0] cand_rd_slot;
  wire tri_out_valid;
  wire [REC_W-1:0] cand_rdata;

  wire cull_init_valid;
  wire [SLOT_W-1:0] cull_init_slot;
  wire [`JRT_FP_W-1:0] cull_init_data;
  wire cull_wr_valid;
  wire [SLOT_W-1:0] cull_wr_slot;
  wire [`JRT_FP_W-1:0] cull_wr_data;
  wire [SLOT_W-1:0] cull_box_slot;
  wire [`JRT_FP_W-1:0] cull_box;
  wire [SLOT_W-1:0] cull_leaf_slot;
  wire [`JRT_FP_W-1:0] cull_leaf;
  wire [SLOT_W-1:0] cull_stack_slot;
  wire [`JRT_FP_W-1:0] cull_stack;

  // Control field groups, lanes in rising write priority
  localparam OFFSET_W = `JRT_OFFSET_W;
  localparam CODE_W = `JRT_CODE_W;
  localparam FLAGS_W = `JRT_RFLAG_W;
  localparam MASK_W = `JRT_WAYS;
  localparam BLAS_W = `JRT_ADDR_W - 6;
  localparam SEQ_W = `JRT_SEQ_W;
  localparam LEAF_W = 3;

  wire ctl_owner_valid;
  wire [SLOT_W-1:0] ctl_owner_slot;
  wire [CTX_W-1:0] ctl_owner_ctx;
  wire [`JRT_PORT_W-1:0] ctl_owner_port;
  wire [`JRT_TAG_W-1:0] ctl_owner_tag;
  wire [FLAGS_W-1:0] ctl_owner_flags;
  wire [MASK_W-1:0] ctl_owner_mask;
  wire [8*SLOT_W-1:0] ctl_ctx_rd_slot;
  wire [8*CTX_W-1:0] ctl_ctx_rd_data;
  wire [SLOT_W-1:0] ctl_port_rd_slot;
  wire [`JRT_PORT_W-1:0] ctl_port_rd_data;
  wire [2*SLOT_W-1:0] ctl_tag_rd_slot;
  wire [2*`JRT_TAG_W-1:0] ctl_tag_rd_data;
  wire [SLOT_W-1:0] ctl_flags_rd_slot;
  wire [FLAGS_W-1:0] ctl_flags_rd_data;
  wire [SLOT_W-1:0] ctl_mask_rd_slot;
  wire [MASK_W-1:0] ctl_mask_rd_data;
  wire [2:0] ctl_space_wr_valid;
  wire [3*SLOT_W-1:0] ctl_space_wr_slot;
  wire [2:0] ctl_space_wr_data;
  wire [2*SLOT_W-1:0] ctl_space_rd_slot;
  wire [1:0] ctl_space_rd_data;
  wire [3:0] ctl_next_wr_valid;
  wire [4*SLOT_W-1:0] ctl_next_wr_slot;
  wire [4*OFFSET_W-1:0] ctl_next_wr_offset;
  wire [4*CODE_W-1:0] ctl_next_wr_code;
  wire [2*SLOT_W-1:0] ctl_offset_rd_slot;
  wire [2*OFFSET_W-1:0] ctl_offset_rd_data;
  wire [SLOT_W-1:0] ctl_code_rd_slot;
  wire [CODE_W-1:0] ctl_code_rd_data;
  wire [4:0] ctl_leaf_wr_valid;
  wire [5*SLOT_W-1:0] ctl_leaf_wr_slot;
  wire [5*LEAF_W-1:0] ctl_leaf_wr_data;
  wire [2*SLOT_W-1:0] ctl_leaf_rd_slot;
  wire [2*LEAF_W-1:0] ctl_leaf_rd_data;
  wire ctl_blas_wr_valid;
  wire [SLOT_W-1:0] ctl_blas_wr_slot;
  wire [BLAS_W-1:0] ctl_blas_wr_data;
  wire [2*SLOT_W-1:0] ctl_blas_rd_slot;
  wire [2*BLAS_W-1:0] ctl_blas_rd_data;
  wire [1:0] ctl_seq_wr_valid;
  wire [2*SLOT_W-1:0] ctl_seq_wr_slot;
  wire [2*SLOT_W-1:0] ctl_seq_rd_slot;
  wire [2*SEQ_W-1:0] ctl_seq_rd_data;

  wire adm_valid;
  wire [SLOT_W-1:0] adm_slot;
  wire [REC_W-1:0] adm_req;

  jrt_ray_buffer #(
      .NUM_CTX_RD   (8),
      .NUM_TAG_RD   (2),
      .NUM_FLAGS_RD (1),
      .NUM_SPACE_WR (3),
      .NUM_SPACE_RD (2),
      .NUM_NEXT_WR  (4),
      .NUM_OFFSET_RD(2),
      .NUM_CODE_RD  (1),
      .NUM_LEAF_WR  (5),
      .NUM_LEAF_RD  (2),
      .NUM_BLAS_RD  (2),
      .NUM_SEQ_WR   (2),
      .NUM_SEQ_RD   (2)
  ) u_ray_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_req_wr_valid    (adm_valid),
      .s_req_wr_ready    (req_wr_ready),
      .s_req_wr_slot     (adm_slot),
      .s_req_wr_data     (adm_req),
      .s_req_setup_valid (req_setup_valid),
      .s_req_setup_ready (req_setup_ready),
      .s_req_setup_slot  (req_setup_slot),
      .s_req_xform_valid (req_xform_valid),
      .s_req_xform_ready (req_xform_ready),
      .s_req_xform_slot  (req_xform_slot),
      .m_req_setup_valid (req_setup_rvalid),
      .m_req_xform_valid (req_xform_rvalid),
      .m_req_data        (req_rdata),
      .s_box_wr_valid    (box_wr_valid),
      .s_box_wr_object   (box_wr_object),
      .s_box_wr_slot     (box_wr_slot),
      .s_box_wr_data     (box_wr_data),
      .s_box_rd_valid    (box_rd_valid),
      .s_box_rd_object   (box_rd_object),
      .s_box_rd_slot     (box_rd_slot),
      .m_box_rd_data     (box_rd_data),
      .s_tri_wr_valid    (tri_wr_valid),
      .s_tri_wr_object   (tri_wr_object),
      .s_tri_wr_slot     (tri_wr_slot),
      .s_tri_wr_data     (tri_wr_data),
      .s_tri_rd_valid    (tri_rd_valid),
      .s_tri_rd_object   (tri_rd_object),
      .s_tri_rd_slot     (tri_rd_slot),
      .m_tri_rd_data     (tri_rd_data),
      .s_hit_commit_valid(hit_commit_valid),
      .s_hit_commit_slot (rec_slot),
      .s_hit_commit_data (hit_commit_data),
      .s_hit_init_valid  (hit_init_valid),
      .s_hit_init_ready  (hit_init_ready),
      .s_hit_init_slot   (hit_init_slot),
      .s_hit_init_data   (hit_init_data),
      .s_hit_leaf_valid  (hit_leaf_valid),
      .s_hit_leaf_slot   (hit_leaf_slot),
      .s_hit_finish_valid(hit_finish_valid),
      .s_hit_finish_slot (hit_finish_slot),
      .m_hit_finish_empty(hit_finish_empty),
      // The best-hit read of leaf issue has a fixed latency
      /* verilator lint_off PINCONNECTEMPTY */
      .m_hit_leaf_valid  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .m_hit_finish_valid(hit_finish_rvalid),
      .m_hit_data        (hit_rdata),
      .m_hit_finish_data (hit_finish_rdata),
      .s_cand_valid      (cand_valid || cand_rd_valid),
      .s_cand_write      (cand_valid),
      .s_cand_slot       (cand_valid ? cand_slot : cand_rd_slot),
      .s_cand_wdata      (cand_wdata),
      .m_cand_rdata      (cand_rdata),
      .s_cand_job_valid  (cand_job_valid),
      .s_cand_job_slot   (cand_job_slot),
      .m_cand_job_rdata  (cand_job_rdata),
      .s_cull_init_valid (cull_init_valid),
      .s_cull_init_slot  (cull_init_slot),
      .s_cull_init_data  (cull_init_data),
      .s_cull_wr_valid   (cull_wr_valid),
      .s_cull_wr_slot    (cull_wr_slot),
      .s_cull_wr_data    (cull_wr_data),
      .s_cull_box_slot   (cull_box_slot),
      .m_cull_box        (cull_box),
      .s_cull_leaf_slot  (cull_leaf_slot),
      .m_cull_leaf       (cull_leaf),
      .s_cull_stack_slot (cull_stack_slot),
      .m_cull_stack      (cull_stack),
      .s_owner_wr_valid  (ctl_owner_valid),
      .s_owner_wr_slot   (ctl_owner_slot),
      .s_owner_wr_ctx    (ctl_owner_ctx),
      .s_owner_wr_port   (ctl_owner_port),
      .s_owner_wr_tag    (ctl_owner_tag),
      .s_owner_wr_flags  (ctl_owner_flags),
      .s_owner_wr_mask   (ctl_owner_mask),
      .s_ctx_rd_slot     (ctl_ctx_rd_slot),
      .m_ctx_rd_data     (ctl_ctx_rd_data),
      .s_port_rd_slot    (ctl_port_rd_slot),
      .m_port_rd_data    (ctl_port_rd_data),
      .s_tag_rd_slot     (ctl_tag_rd_slot),
      .m_tag_rd_data     (ctl_tag_rd_data),
      .s_flags_rd_slot   (ctl_flags_rd_slot),
      .m_flags_rd_data   (ctl_flags_rd_data),
      .s_mask_rd_slot    (ctl_mask_rd_slot),
      .m_mask_rd_data    (ctl_mask_rd_data),
      .s_space_wr_valid  (ctl_space_wr_valid),
      .s_space_wr_slot   (ctl_space_wr_slot),
      .s_space_wr_data   (ctl_space_wr_data),
      .s_space_rd_slot   (ctl_space_rd_slot),
      .m_space_rd_data   (ctl_space_rd_data),
      .s_next_wr_valid   (ctl_next_wr_valid),
      .s_next_wr_slot    (ctl_next_wr_slot),
      .s_next_wr_offset  (ctl_next_wr_offset),
      .s_next_wr_code    (ctl_next_wr_code),
      .s_offset_rd_slot  (ctl_offset_rd_slot),
      .m_offset_rd_data  (ctl_offset_rd_data),
      .s_code_rd_slot    (ctl_code_rd_slot),
      .m_code_rd_data    (ctl_code_rd_data),
      .s_leaf_wr_valid   (ctl_leaf_wr_valid),
      .s_leaf_wr_slot    (ctl_leaf_wr_slot),
      .s_leaf_wr_data    (ctl_leaf_wr_data),
      .s_leaf_rd_slot    (ctl_leaf_rd_slot),
      .m_leaf_rd_data    (ctl_leaf_rd_data),
      .s_blas_wr_valid   (ctl_blas_wr_valid),
      .s_blas_wr_slot    (ctl_blas_wr_slot),
      .s_blas_wr_data    (ctl_blas_wr_data),
      .s_blas_rd_slot    (ctl_blas_rd_slot),
      .m_blas_rd_data    (ctl_blas_rd_data),
      .s_seq_wr_valid    (ctl_seq_wr_valid),
      .s_seq_wr_slot     (ctl_seq_wr_slot),
      .s_seq_rd_slot     (ctl_seq_rd_slot),
      .m_seq_rd_data     (ctl_seq_rd_data)
  );

  // Intake, admission into the control state and the stack
  wire [`JRT_TAG_W-1:0] adm_tag;
  wire [CTX_W-1:0] adm_ctx;
  wire [`JRT_PORT_W-1:0] adm_port;
  wire [`JRT_RFLAG_W-1:0] adm_flags;
  wire [`JRT_WAYS-1:0] adm_mask;
  wire intake_setup_valid;
  wire intake_setup_ready;
  wire [SLOT_W-1:0] intake_setup_slot;
  wire [CTX_W-1:0] intake_setup_ctx;
  wire [`JRT_NUM_PORTS-1:0] res_room;
  wire [`JRT_NUM_PORTS-1:0] imm_valid;
  wire [`JRT_NUM_PORTS*STATUS_W-1:0] imm_status;
  wire [`JRT_NUM_PORTS*`JRT_TAG_W-1:0] imm_tag;
  wire [`JRT_NUM_PORTS*CTX_W-1:0] imm_ctx;
  wire setup_issue_valid;
  wire [CTX_W-1:0] setup_issue_ctx;
  wire setup_world_valid;
  wire path_enter_valid;
  wire [SLOT_W-1:0] path_enter_slot;
  wire path_exit_valid;
  wire [SLOT_W-1:0] path_exit_slot;
  wire path_object_valid;
  wire [SLOT_W-1:0] path_object_slot;
  wire free_valid;
  wire [SLOT_W-1:0] free_slot;

  jrt_intake u_intake (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_hold         (port_hold),
      .s_ray_valid       (s_ray_valid),
      .s_ray_ready       (s_ray_ready),
      .s_ray_data        (s_ray_data),
      .cfg_state         (ctx_state),
      .cfg_weight        (ctx_weight),
      .cfg_min           (ctx_min),
      .cfg_max           (ctx_max),
      .s_free_valid      (free_valid),
      .s_free_slot       (free_slot),
      .m_adm_valid       (adm_valid),
      .m_adm_ready       (req_wr_ready),
      .m_adm_slot        (adm_slot),
      .m_adm_req         (adm_req),
      .m_adm_tag         (adm_tag),
      .m_adm_ctx         (adm_ctx),
      .m_adm_port        (adm_port),
      .m_adm_flags       (adm_flags),
      .m_adm_mask        (adm_mask),
      .m_setup_valid     (intake_setup_valid),
      .m_setup_ready     (intake_setup_ready),
      .m_setup_slot      (intake_setup_slot),
      .m_setup_ctx       (intake_setup_ctx),
      .s_issue_valid     (setup_issue_valid),
      .s_issue_ctx       (setup_issue_ctx),
      .s_world_valid     (setup_world_valid),
      .s_inst_enter_valid(path_enter_valid),
      .s_inst_enter_slot (path_enter_slot),
      .s_inst_exit_valid (path_exit_valid),
      .s_inst_exit_slot  (path_exit_slot),
      .s_obj_issue_valid (path_object_valid),
      .s_obj_issue_slot  (path_object_slot),
      .s_list_join_valid ({fin_set_valid, list_join_valid}),
      .s_list_join_slot  ({fin_set_slot, rec_slot}),
      .s_list_take_valid (list_take_valid),
      .s_list_take_slot  (list_take_slot),
      .res_room          (res_room),
      .m_imm_valid       (imm_valid),
      .m_imm_status      (imm_status),
      .m_imm_tag         (imm_tag),
      .m_imm_ctx         (imm_ctx),
      .held_count        (held_count),
      .free_slots        (free_slots),
      .slots_idle        (slots_idle),
      .effective_weight  (effective_weight)
  );

  wire adm_take = adm_valid && req_wr_ready;

  // Control write lanes
  // Each unit's lane goes to the groups its field mask can name. Within a
  // group the lanes rise in the order admission, box writeback, pop, leaf
  // step, instance entry and commit, and the highest valid lane on a slot wins.
  localparam FIELD_SPACE = 2;
  localparam FIELD_NEXT = 3;
  localparam FIELD_LEAF = 4;
  localparam FIELD_BLAS = 5;

  wire box_ctl_valid;
  wire [SLOT_W-1:0] box_ctl_slot;
  wire [6:0] box_ctl_fields;
  wire [CTL_W-1:0] box_ctl_data;
  wire pop_ctl_valid;
  wire [SLOT_W-1:0] pop_ctl_slot;
  wire [6:0] pop_ctl_fields;
  wire [CTL_W-1:0] pop_ctl_data;
  wire step_ctl_valid;
  wire [SLOT_W-1:0] step_ctl_slot;
  wire [6:0] step_ctl_fields;
  wire [CTL_W-1:0] step_ctl_data;
  wire inst_ctl_valid;
  wire [SLOT_W-1:0] inst_ctl_slot;
  wire [6:0] inst_ctl_fields;
  wire [CTL_W-1:0] inst_ctl_data;

  assign ctl_owner_valid = adm_take;
  assign ctl_owner_slot = adm_slot;
  assign ctl_owner_ctx = adm_ctx;
  assign ctl_owner_port = adm_port;
  assign ctl_owner_tag = adm_tag;
  assign ctl_owner_flags = adm_flags;
  assign ctl_owner_mask = adm_mask;

  assign ctl_space_wr_valid = {
    inst_ctl_valid && inst_ctl_fields[FIELD_SPACE],
    pop_ctl_valid && pop_ctl_fields[FIELD_SPACE],
    adm_take
  };
  assign ctl_space_wr_slot = {inst_ctl_slot, pop_ctl_slot, adm_slot};
  assign ctl_space_wr_data = {inst_ctl_data[`JRT_CTL_SPACE], pop_ctl_data[`JRT_CTL_SPACE], 1'b0};

  assign ctl_next_wr_valid = {
    inst_ctl_valid && inst_ctl_fields[FIELD_NEXT],
    pop_ctl_valid && pop_ctl_fields[FIELD_NEXT],
    box_ctl_valid && box_ctl_fields[FIELD_NEXT],
    adm_take
  };
  assign ctl_next_wr_slot = {inst_ctl_slot, pop_ctl_slot, box_ctl_slot, adm_slot};
  assign ctl_next_wr_offset = {
    inst_ctl_data[`JRT_CTL_NEXT_OFFSET],
    pop_ctl_data[`JRT_CTL_NEXT_OFFSET],
    box_ctl_data[`JRT_CTL_NEXT_OFFSET],
    {OFFSET_W{1'b0}}
  };
  assign ctl_next_wr_code = {
    inst_ctl_data[`JRT_CTL_NEXT_CODE],
    pop_ctl_data[`JRT_CTL_NEXT_CODE],
    box_ctl_data[`JRT_CTL_NEXT_CODE],
    `JRT_CODE_NODE
  };

  assign ctl_leaf_wr_valid = {
    inst_ctl_valid && inst_ctl_fields[FIELD_LEAF],
    step_ctl_valid && step_ctl_fields[FIELD_LEAF],
    pop_ctl_valid && pop_ctl_fields[FIELD_LEAF],
    box_ctl_valid && box_ctl_fields[FIELD_LEAF],
    adm_take
  };
  assign ctl_leaf_wr_slot = {inst_ctl_slot, step_ctl_slot, pop_ctl_slot, box_ctl_slot, adm_slot};
  assign ctl_leaf_wr_data = {
    inst_ctl_data[`JRT_CTL_LEAF_INDEX],
    step_ctl_data[`JRT_CTL_LEAF_INDEX],
    pop_ctl_data[`JRT_CTL_LEAF_INDEX],
    box_ctl_data[`JRT_CTL_LEAF_INDEX],
    {LEAF_W{1'b0}}
  };

  assign ctl_blas_wr_valid = inst_ctl_valid && inst_ctl_fields[FIELD_BLAS];
  assign ctl_blas_wr_slot = inst_ctl_slot;
  assign ctl_blas_wr_data = inst_ctl_data[`JRT_CTL_BLAS];

  assign ctl_seq_wr_valid = {park_valid, adm_take};
  assign ctl_seq_wr_slot = {rec_slot, adm_slot};

  // Fields a lane never writes
  wire unused_lane_bits = &{1'b0, box_ctl_data, pop_ctl_data, step_ctl_data, inst_ctl_data};

  // Control read lanes
  wire [SLOT_W-1:0] box_issue_rd_slot;
  wire [SLOT_W-1:0] leaf_issue_rd_slot;
  wire [SLOT_W-1:0] leaf_step_rd_slot;
  wire [SLOT_W-1:0] box_q_slot;
  wire [SLOT_W-1:0] leaf_q_slot;
  wire [SLOT_W-1:0] setup_wb_rd_slot;
  wire [SLOT_W-1:0] finish_rd_slot;
  wire [SLOT_W-1:0] match_rd_slot;
  wire [SLOT_W-1:0] park_rd_slot;

  wire [CTX_W-1:0] box_issue_ctx;
  wire [CTX_W-1:0] leaf_issue_ctx;
  wire [CTX_W-1:0] leaf_step_ctx;
  wire [CTX_W-1:0] box_q_ctx;
  wire [CTX_W-1:0] leaf_q_ctx;
  wire [CTX_W-1:0] setup_wb_ctx;
  wire [CTX_W-1:0] finish_ctx;
  wire [CTX_W-1:0] park_ctx;
  wire [`JRT_TAG_W-1:0] finish_tag;
  wire [`JRT_TAG_W-1:0] match_tag;
  wire [FLAGS_W-1:0] leaf_issue_flags;
  wire box_issue_space;
  wire leaf_issue_space;
  wire [OFFSET_W-1:0] box_issue_offset;
  wire [OFFSET_W-1:0] leaf_issue_offset;
  wire [CODE_W-1:0] leaf_issue_code;
  wire [LEAF_W-1:0] leaf_issue_index;
  wire [LEAF_W-1:0] leaf_step_index;
  wire [BLAS_W-1:0] box_issue_blas;
  wire [BLAS_W-1:0] leaf_issue_blas;
  wire [SEQ_W-1:0] finish_seq;
  wire [SEQ_W-1:0] match_seq;

  assign ctl_ctx_rd_slot = {
    park_rd_slot,
    finish_rd_slot,
    setup_wb_rd_slot,
    leaf_q_slot,
    box_q_slot,
    leaf_step_rd_slot,
    leaf_issue_rd_slot,
    box_issue_rd_slot
  };
  assign {
    park_ctx,
    finish_ctx,
    setup_wb_ctx,
    leaf_q_ctx,
    box_q_ctx,
    leaf_step_ctx,
    leaf_issue_ctx,
    box_issue_ctx
  } = ctl_ctx_rd_data;

  assign ctl_port_rd_slot = finish_rd_slot;
  assign ctl_tag_rd_slot = {match_rd_slot, finish_rd_slot};
  assign {match_tag, finish_tag} = ctl_tag_rd_data;
  assign ctl_flags_rd_slot = leaf_issue_rd_slot;
  assign leaf_issue_flags = ctl_flags_rd_data;
  assign ctl_mask_rd_slot = leaf_issue_rd_slot;

  assign ctl_space_rd_slot = {leaf_issue_rd_slot, box_issue_rd_slot};
  assign {leaf_issue_space, box_issue_space} = ctl_space_rd_data;
  assign ctl_offset_rd_slot = {leaf_issue_rd_slot, box_issue_rd_slot};
  assign {leaf_issue_offset, box_issue_offset} = ctl_offset_rd_data;
  assign ctl_code_rd_slot = leaf_issue_rd_slot;
  assign leaf_issue_code = ctl_code_rd_data;
  assign ctl_leaf_rd_slot = {leaf_step_rd_slot, leaf_issue_rd_slot};
  assign {leaf_step_index, leaf_issue_index} = ctl_leaf_rd_data;
  assign ctl_blas_rd_slot = {leaf_issue_rd_slot, box_issue_rd_slot};
  assign {leaf_issue_blas, box_issue_blas} = ctl_blas_rd_data;
  assign ctl_seq_rd_slot = {match_rd_slot, finish_rd_slot};
  assign {match_seq, finish_seq} = ctl_seq_rd_data;

  // Each reader's record, fields it does not read at zero
  reg [CTL_W-1:0] box_issue_ctl;
  reg [CTL_W-1:0] leaf_issue_ctl;
  reg [CTL_W-1:0] leaf_step_ctl;
  reg [CTL_W-1:0] box_q_ctl;
  reg [CTL_W-1:0] leaf_q_ctl;
  reg [CTL_W-1:0] setup_wb_ctl;
  reg [CTL_W-1:0] finish_ctl;
  reg [CTL_W-1:0] match_ctl;
  reg [CTL_W-1:0] park_ctl;

  always @(*) begin
    box_issue_ctl = {CTL_W{1'b0}};
    box_issue_ctl[`JRT_CTL_CTX] = box_issue_ctx;
    box_issue_ctl[`JRT_CTL_SPACE] = box_issue_space;
    box_issue_ctl[`JRT_CTL_NEXT_OFFSET] = box_issue_offset;
    box_issue_ctl[`JRT_CTL_BLAS] = box_issue_blas;

    leaf_issue_ctl = {CTL_W{1'b0}};
    leaf_issue_ctl[`JRT_CTL_CTX] = leaf_issue_ctx;
    leaf_issue_ctl[`JRT_CTL_FLAGS] = leaf_issue_flags;
    leaf_issue_ctl[`JRT_CTL_MASK] = ctl_mask_rd_data;
    leaf_issue_ctl[`JRT_CTL_SPACE] = leaf_issue_space;
    leaf_issue_ctl[`JRT_CTL_NEXT_OFFSET] = leaf_issue_offset;
    leaf_issue_ctl[`JRT_CTL_NEXT_CODE] = leaf_issue_code;
    leaf_issue_ctl[`JRT_CTL_LEAF_INDEX] = leaf_issue_index;
    leaf_issue_ctl[`JRT_CTL_BLAS] = leaf_issue_blas;

    leaf_step_ctl = {CTL_W{1'b0}};
    leaf_step_ctl[`JRT_CTL_CTX] = leaf_step_ctx;
    leaf_step_ctl[`JRT_CTL_LEAF_INDEX] = leaf_step_index;

    box_q_ctl = {CTL_W{1'b0}};
    box_q_ctl[`JRT_CTL_CTX] = box_q_ctx;

    leaf_q_ctl = {CTL_W{1'b0}};
    leaf_q_ctl[`JRT_CTL_CTX] = leaf_q_ctx;

    setup_wb_ctl = {CTL_W{1'b0}};
    setup_wb_ctl[`JRT_CTL_CTX] = setup_wb_ctx;

    finish_ctl = {CTL_W{1'b0}};
    finish_ctl[`JRT_CTL_CTX] = finish_ctx;
    finish_ctl[`JRT_CTL_PORT] = ctl_port_rd_data;
    finish_ctl[`JRT_CTL_TAG] = finish_tag;
    finish_ctl[`JRT_CTL_SEQ] = finish_seq;

    match_ctl = {CTL_W{1'b0}};
    match_ctl[`JRT_CTL_TAG] = match_tag;
    match_ctl[`JRT_CTL_SEQ] = match_seq;

    park_ctl = {CTL_W{1'b0}};
    park_ctl[`JRT_CTL_CTX] = park_ctx;
  end

  // Stack
  wire box_pipe_valid;
  wire [BOX_TAG_W-1:0] box_pipe_tag;
  wire push_valid;
  wire [SLOT_W-1:0] push_slot;
  wire [1:0] push_count;
  wire [3*`JRT_STK_ENTRY_W-1:0] push_entries;
  wire push_overflow;
  wire mark_valid;
  wire [SLOT_W-1:0] mark_slot;
  wire pop_valid;
  wire [SLOT_W-1:0] pop_slot;
  wire [`JRT_FP_W-1:0] pop_cull;
  wire pop_rvalid;
  wire [SLOT_W-1:0] pop_rslot;
  wire pop_found;
  wire [`JRT_STK_ENTRY_W-1:0] pop_entry;
  wire pop_to_world;

  wire pop_ready;
  wire repop_valid;
  wire [SLOT_W-1:0] repop_slot;
  wire stack_end_valid;
  wire [SLOT_W-1:0] stack_end_slot;
  wire [STATUS_W-1:0] stack_end_status;
  wire [NUM_SLOTS-1:0] stack_deep;
  wire [NUM_CTX-1:0] stack_deep_ok;
  wire [NUM_CTX-1:0] stack_deep_ok2;
  wire reserve_valid;
  wire [SLOT_W-1:0] reserve_slot;
  wire release_valid;
  wire [SLOT_W-1:0] release_slot;
  wire [NUM_SLOTS-1:0] spill_busy;
  wire [NUM_CTX-1:0] axi_room;
  wire [NUM_CTX-1:0] axi_wroom;
  wire [NUM_CTX-1:0] stack_staged;
  /* verilator lint_off UNUSEDSIGNAL */
  // The wait checker works out fully staged contexts on its own, so nothing reads this
  wire [NUM_CTX-1:0] stack_capped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire stack_gap;
  wire frd_valid;
  wire frd_ready;
  wire [2:0] frd_id;
  wire [CTX_W-1:0] frd_ctx;
  wire [`JRT_ADDR_W-1:0] frd_addr;
  wire sfill_valid;
  wire [2:0] sfill_id;
  wire [`JRT_LINE_W-1:0] sfill_data;
  wire sfill_error;
  wire wr_valid;
  wire wr_ready;
  wire [SLOT_W-1:0] wr_slot;
  wire [CTX_W-1:0] wr_ctx;
  wire [`JRT_ADDR_W-1:0] wr_addr;
  wire [`JRT_LINE_W-1:0] wr_data;
  wire wresp_valid;
  wire [SLOT_W-1:0] wresp_slot;
  wire wresp_error;

  /* verilator lint_off PINCONNECTEMPTY */
  // The registers take outstanding transactions from the AXI master, so the
  // stack's own spill and fill counts are not read here
  jrt_stack u_stack (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ctx_state    (ctx_state),
      .s_ctx_spill    (ctx_spill),
      .s_ctx_weight   (ctx_weight),
      .s_ctx_effective(effective_weight),
      .s_ctx_room     (axi_room),
      .s_ctx_wroom    (axi_wroom),
      .s_init_valid   (adm_take),
      .s_init_slot    (adm_slot),
      .s_init_ctx     (adm_ctx),
      .s_push_valid   (push_valid),
      .s_push_slot    (push_slot),
      .s_push_count   (push_count),
      .s_push_entries (push_entries),
      .m_push_overflow(push_overflow),
      .s_mark_valid   (mark_valid),
      .s_mark_slot    (mark_slot),
      .s_pop_valid    (pop_valid),
      .s_pop_ready    (pop_ready),
      .s_pop_slot     (pop_slot),
      .s_pop_cull     (pop_cull),
      .m_pop_valid    (pop_rvalid),
      .m_pop_slot     (pop_rslot),
      .m_pop_found    (pop_found),
      .m_pop_entry    (pop_entry),
      .m_pop_to_world (pop_to_world),
      .m_repop_valid  (repop_valid),
      .m_repop_slot   (repop_slot),
      .m_gap_valid    (stack_gap),
      .s_enter_valid  (box_pipe_valid),
      .s_enter_slot   (box_pipe_tag[SLOT_W-1:0]),
      .m_end_valid    (stack_end_valid),
      .m_end_slot     (stack_end_slot),
      .m_end_status   (stack_end_status),
      .m_deep         (stack_deep),
      .m_deep_ok      (stack_deep_ok),
      .m_deep_ok2     (stack_deep_ok2),
      .s_reserve_valid(reserve_valid),
      .s_reserve_slot (reserve_slot),
      .s_release_valid(release_valid),
      .s_release_slot (release_slot),
      .m_spill_busy   (spill_busy),
      .m_ctx_staged   (stack_staged),
      .m_ctx_blocks   (),
      .m_ctx_capped   (stack_capped),
      .m_ctx_spills   (),
      .m_ctx_fills    (),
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
  /* verilator lint_on PINCONNECTEMPTY */

  // Setup lists and scheduler
  wire [NUM_CTX-1:0] setup_list_ready;
  wire [NUM_CTX*AGE_W-1:0] setup_head_age;
  wire setup_pick_valid;
  wire setup_pick_ready;
  wire [CTX_W-1:0] setup_pick_ctx;
  wire setup_pick_esc;
  wire [SLOT_W-1:0] setup_pick_slot;
  wire setup_oldest_valid;
  wire [AGE_W-1:0] setup_oldest_age;
  wire setup_charge_valid;
  wire [CTX_W-1:0] setup_charge_ctx;

  jrt_ready_lists #(
      .NUM_SRC(1),
      .AGE_W  (AGE_W)
  ) u_setup_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (1'b0),
      .s_prio_slot  ({SLOT_W{1'b0}}),
      .s_prio_ctx   ({CTX_W{1'b0}}),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(1'b0),
      .s_front_slot ({SLOT_W{1'b0}}),
      .s_front_ctx  ({CTX_W{1'b0}}),
      .s_front_age  ({AGE_W{1'b0}}),
      .s_enq_valid  (intake_setup_valid),
      .s_enq_ready  (intake_setup_ready),
      .s_enq_slot   (intake_setup_slot),
      .s_enq_ctx    (intake_setup_ctx),
      .s_enq_age    ({AGE_W{1'b0}}),
      .s_deq_valid  (setup_pick_valid && setup_pick_ready),
      .s_deq_ctx    (setup_pick_ctx),
      .m_deq_slot   (setup_pick_slot),
      .m_ready      (setup_list_ready),
      .m_head_age   (setup_head_age)
  );

  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_setup_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (setup_list_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (ctx_weight),
      .s_head_age      (setup_head_age),
      .s_esc_age       (esc_age_setup),
      .s_charge_valid  (setup_charge_valid),
      .s_charge_ctx    (setup_charge_ctx),
      .m_pick_valid    (setup_pick_valid),
      .m_pick_ready    (setup_pick_ready),
      .m_pick_ctx      (setup_pick_ctx),
      .m_pick_escalated(setup_pick_esc),
      .m_oldest_valid  (setup_oldest_valid),
      .m_oldest_age    (setup_oldest_age)
  );

  // Setup picks leave the setup list counts of admission
  assign setup_issue_valid = setup_pick_valid && setup_pick_ready;
  assign setup_issue_ctx   = setup_pick_ctx;

  // Setup and the divider pool
  wire setup_in_valid;
  wire setup_in_ready;
  wire [SETUP_TAG_W-1:0] setup_in_tag;
  wire [95:0] setup_in_org;
  wire [95:0] setup_in_dir;
  wire setup_out_valid;
  wire setup_out_ready;
  wire [SETUP_TAG_W-1:0] setup_out_tag;
  wire [95:0] setup_out_org;
  wire [95:0] setup_out_dir;
  wire [95:0] setup_out_inv;
  wire [5:0] setup_out_axes;
  wire [95:0] setup_out_shear;
  wire setup_div_valid;
  wire setup_div_ready;
  wire [31:0] setup_div_a;
  wire [31:0] setup_div_b;
  wire [`JRT_DIV_TAG_W-1:0] setup_div_tag;
  wire setup_q_valid;
  wire [31:0] setup_q;
  wire [`JRT_DIV_TAG_W-1:0] setup_q_tag;
  wire commit_div_valid;
  wire commit_div_ready;
  wire [31:0] commit_div_a;
  wire [31:0] commit_div_b;
  wire [`JRT_DIV_TAG_W-1:0] commit_div_tag;
  wire commit_q_valid;
  wire [31:0] commit_q;
  wire [`JRT_DIV_TAG_W-1:0] commit_q_tag;

  wire obj_valid;
  wire obj_ready;
  wire [SLOT_W-1:0] obj_slot;
  wire [95:0] obj_org;
  wire [95:0] obj_dir;
  wire [31:0] obj_tmin;
  wire [31:0] obj_inst_id;
  wire [7:0] obj_inst_flags;

  wire box_enq_valid;
  wire [1:0] box_enq_ready;
  wire [SLOT_W-1:0] box_enq_slot;
  wire [CTX_W-1:0] box_enq_ctx;
  wire tmin_wr_valid;
  wire [SLOT_W-1:0] tmin_wr_slot;
  wire [`JRT_FP_W-1:0] tmin_wr_data;

  jrt_setup_ctrl #(
      .SETUP_TAG_W(SETUP_TAG_W),
      .AGE_W      (AGE_W)
  ) u_setup_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_pick_valid     (setup_pick_valid),
      .s_pick_ready     (setup_pick_ready),
      .s_pick_slot      (setup_pick_slot),
      .s_oldest_valid   (setup_oldest_valid),
      .s_oldest_age     (setup_oldest_age),
      .s_esc_age        (esc_age_setup),
      .m_world_valid    (setup_world_valid),
      .m_req_valid      (req_setup_valid),
      .m_req_ready      (req_setup_ready),
      .m_req_slot       (req_setup_slot),
      .s_req_valid      (req_setup_rvalid),
      .s_req_data       (req_rdata),
      .s_obj_enter      (mark_valid),
      .s_obj_valid      (obj_valid),
      .s_obj_ready      (obj_ready),
      .s_obj_slot       (obj_slot),
      .s_obj_org        (obj_org),
      .s_obj_dir        (obj_dir),
      .s_obj_tmin       (obj_tmin),
      .s_obj_inst_id    (obj_inst_id),
      .s_obj_inst_flags (obj_inst_flags),
      .m_setup_valid    (setup_in_valid),
      .m_setup_ready    (setup_in_ready),
      .m_setup_tag      (setup_in_tag),
      .m_setup_org      (setup_in_org),
      .m_setup_dir      (setup_in_dir),
      .s_setup_valid    (setup_out_valid),
      .s_setup_ready    (setup_out_ready),
      .s_setup_tag      (setup_out_tag),
      .s_setup_org      (setup_out_org),
      .s_setup_dir      (setup_out_dir),
      .s_setup_inv      (setup_out_inv),
      .s_setup_axes     (setup_out_axes),
      .s_setup_shear    (setup_out_shear),
      .m_box_wr_valid   (box_wr_valid),
      .m_box_wr_object  (box_wr_object),
      .m_box_wr_slot    (box_wr_slot),
      .m_box_wr_data    (box_wr_data),
      .m_tri_wr_valid   (tri_wr_valid),
      .m_tri_wr_object  (tri_wr_object),
      .m_tri_wr_slot    (tri_wr_slot),
      .m_tri_wr_data    (tri_wr_data),
      .m_hit_init_valid (hit_init_valid),
      .m_hit_init_ready (hit_init_ready),
      .m_hit_init_slot  (hit_init_slot),
      .m_hit_init_data  (hit_init_data),
      .m_cull_init_valid(cull_init_valid),
      .m_cull_init_slot (cull_init_slot),
      .m_cull_init_data (cull_init_data),
      .m_tmin_wr_valid  (tmin_wr_valid),
      .m_tmin_wr_slot   (tmin_wr_slot),
      .m_tmin_wr_data   (tmin_wr_data),
      .m_charge_valid   (setup_charge_valid),
      .m_charge_ctx     (setup_charge_ctx),
      .m_enq_valid      (box_enq_valid),
      .m_enq_ready      (box_enq_ready[0]),
      .m_enq_slot       (box_enq_slot),
      .m_enq_ctx        (box_enq_ctx),
      .m_ctl_rd_slot    (setup_wb_rd_slot),
      .s_ctl_rd_data    (setup_wb_ctl)
  );

  jrt_setup #(
      .TAG_W(SETUP_TAG_W)
  ) u_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (setup_in_valid),
      .s_ready    (setup_in_ready),
      .s_tag      (setup_in_tag),
      .s_org      (setup_in_org),
      .s_dir      (setup_in_dir),
      .m_div_valid(setup_div_valid),
      .m_div_ready(setup_div_ready),
      .m_div_a    (setup_div_a),
      .m_div_b    (setup_div_b),
      .m_div_tag  (setup_div_tag),
      .s_div_valid(setup_q_valid),
      .s_div_q    (setup_q),
      .s_div_tag  (setup_q_tag),
      .m_valid    (setup_out_valid),
      .m_ready    (setup_out_ready),
      .m_tag      (setup_out_tag),
      .m_org      (setup_out_org),
      .m_dir      (setup_out_dir),
      .m_inv      (setup_out_inv),
      .m_axes     (setup_out_axes),
      .m_shear    (setup_out_shear)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Engine activity is for the throughput test only
  jrt_div_pool u_div_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_setup_valid (setup_div_valid),
      .s_setup_ready (setup_div_ready),
      .s_setup_a     (setup_div_a),
      .s_setup_b     (setup_div_b),
      .s_setup_tag   (setup_div_tag),
      .m_setup_valid (setup_q_valid),
      .m_setup_q     (setup_q),
      .m_setup_tag   (setup_q_tag),
      .s_commit_valid(commit_div_valid),
      .s_commit_ready(commit_div_ready),
      .s_commit_a    (commit_div_a),
      .s_commit_b    (commit_div_b),
      .s_commit_tag  (commit_div_tag),
      .m_commit_valid(commit_q_valid),
      .m_commit_q    (commit_q),
      .m_commit_tag  (commit_q_tag),
      .m_busy        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Box and leaf queues in front of the ready lists
  wire box_retry_valid;
  wire [SLOT_W-1:0] box_retry_slot;
  wire pop_box_valid;
  wire [SLOT_W-1:0] pop_box_slot;
  wire replay_valid;
  wire [SLOT_W-1:0] replay_slot;
  wire replay_leaf;
  wire replay_chained;
  wire box_q_valid;
  wire [NUM_SLOTS-1:0] box_q_pending;
  wire box_retry_front;

  jrt_slot_queue #(
      .NUM_SET(3)
  ) u_box_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_set_valid({
        replay_valid && !replay_leaf && !replay_chained,
        pop_box_valid,
        box_retry_valid && !box_retry_front
      }),
      .s_set_slot({replay_slot, pop_box_slot, box_retry_slot}),
      .m_valid(box_q_valid),
      .m_ready(box_enq_ready[1]),
      .m_slot(box_q_slot),
      .m_pending(box_q_pending)
  );

  wire box_leaf_valid;
  wire [SLOT_W-1:0] box_leaf_slot;
  wire leaf_retry_valid;
  wire [SLOT_W-1:0] leaf_retry_slot;
  wire [CTX_W-1:0] leaf_retry_ctx;
  wire [AGE_W-1:0] leaf_retry_age;
  wire pop_leaf_valid;
  wire [SLOT_W-1:0] pop_leaf_slot;
  wire leaf_q_valid;
  wire leaf_q_ready;
  wire [NUM_SLOTS-1:0] leaf_q_pending;

  jrt_slot_queue #(
      .NUM_SET(3)
  ) u_leaf_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_set_valid({replay_valid && replay_leaf && !replay_chained, pop_leaf_valid, box_leaf_valid}),
      .s_set_slot({replay_slot, pop_leaf_slot, box_leaf_slot}),
      .m_valid(leaf_q_valid),
      .m_ready(leaf_q_ready),
      .m_slot(leaf_q_slot),
      .m_pending(leaf_q_pending)
  );

  // Box lists and scheduler
  wire box_prio_valid;
  wire [SLOT_W-1:0] box_prio_slot;
  wire [CTX_W-1:0] box_prio_ctx;
  wire [NUM_CTX-1:0] box_list_ready;
  wire [NUM_CTX*AGE_W-1:0] box_head_age;
  wire box_pick_valid;
  wire box_pick_ready;
  wire [CTX_W-1:0] box_pick_ctx;
  wire box_pick_esc;
  wire [SLOT_W-1:0] box_pick_slot;

  // Deep rays wait in deep lists until their context can reserve staging
  wire shallow_prio_valid;
  wire [SLOT_W-1:0] shallow_prio_slot;
  wire [CTX_W-1:0] shallow_prio_ctx;
  wire [1:0] shallow_enq_valid;
  wire [1:0] shallow_enq_ready;
  wire [2*SLOT_W-1:0] shallow_enq_slot;
  wire [2*CTX_W-1:0] shallow_enq_ctx;
  wire box_deq_valid;
  wire [SLOT_W-1:0] box_list_slot;
  wire [NUM_CTX-1:0] box_sched_ready;
  wire [NUM_CTX*AGE_W-1:0] box_sched_age;
  wire box_pick_deep;
  wire [2*AGE_W-1:0] shallow_enq_age;
  wire [NUM_CTX-1:0] box_deep_waiting;
  wire [AGE_W-1:0] box_pick_age;
  wire [AGE_W-1:0] box_retry_age;
  wire box_oldest_valid;
  wire [AGE_W-1:0] box_oldest_age;
  wire box_charge_valid;
  wire [CTX_W-1:0] box_charge_ctx;
  wire box_esc_valid;
  wire [CTX_W-1:0] box_esc_ctx;
  wire [CTX_W-1:0] box_retry_ctx;
  wire shallow_front_valid;
  wire [SLOT_W-1:0] shallow_front_slot;
  wire [CTX_W-1:0] shallow_front_ctx;
  wire [AGE_W-1:0] shallow_front_age;

  jrt_deep_lists #(
      .AGE_W(AGE_W)
  ) u_deep_lists (
      .clk(clk),
      .rst_n(rst_n),
      .s_prio_valid(box_prio_valid),
      .s_prio_slot(box_prio_slot),
      .s_prio_ctx(box_prio_ctx),
      .s_enq_valid({box_q_valid, box_enq_valid}),
      .s_enq_ready(box_enq_ready),
      .s_enq_slot({box_q_slot, box_enq_slot}),
      .s_enq_ctx({box_q_ctl[`JRT_CTL_CTX], box_enq_ctx}),
      .s_front_valid(box_retry_valid && box_retry_front),
      .s_front_slot(box_retry_slot),
      .s_front_ctx(box_retry_ctx),
      .s_front_age(box_retry_age),
      .m_front_valid(shallow_front_valid),
      .m_front_slot(shallow_front_slot),
      .m_front_ctx(shallow_front_ctx),
      .m_front_age(shallow_front_age),
      .s_stamp_valid({
        box_retry_valid, pop_box_valid, replay_valid && !replay_leaf && !replay_chained
      }),
      .s_stamp_slot({box_retry_slot, pop_box_slot, replay_slot}),
      .s_stamp_age({box_retry_age, {2 * AGE_W{1'b0}}}),
      .m_prio_valid(shallow_prio_valid),
      .m_prio_slot(shallow_prio_slot),
      .m_prio_ctx(shallow_prio_ctx),
      .m_enq_valid(shallow_enq_valid),
      .m_enq_ready(shallow_enq_ready),
      .m_enq_slot(shallow_enq_slot),
      .m_enq_ctx(shallow_enq_ctx),
      .m_enq_age(shallow_enq_age),
      .s_box_ready(box_list_ready),
      .s_box_age(box_head_age),
      .s_box_slot(box_list_slot),
      .m_box_deq_valid(box_deq_valid),
      .s_deep(stack_deep),
      .s_deep_ok(stack_deep_ok),
      .s_deep_ok2(stack_deep_ok2),
      .s_ctx_state(ctx_state),
      .m_deep_waiting(box_deep_waiting),
      .m_ready(box_sched_ready),
      .m_head_age(box_sched_age),
      .s_pick_valid(box_pick_valid),
      .s_pick_ready(box_pick_ready),
      .s_pick_ctx(box_pick_ctx),
      .m_pick_slot(box_pick_slot),
      .m_pick_deep(box_pick_deep),
      .m_pick_age(box_pick_age)
  );

  jrt_ready_lists #(
      .NUM_SRC(2),
      .AGE_W  (AGE_W)
  ) u_box_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (shallow_prio_valid),
      .s_prio_slot  (shallow_prio_slot),
      .s_prio_ctx   (shallow_prio_ctx),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(shallow_front_valid),
      .s_front_slot (shallow_front_slot),
      .s_front_ctx  (shallow_front_ctx),
      .s_front_age  (shallow_front_age),
      .s_enq_valid  (shallow_enq_valid),
      .s_enq_ready  (shallow_enq_ready),
      .s_enq_slot   (shallow_enq_slot),
      .s_enq_ctx    (shallow_enq_ctx),
      .s_enq_age    (shallow_enq_age),
      .s_deq_valid  (box_deq_valid),
      .s_deq_ctx    (box_pick_ctx),
      .m_deq_slot   (box_list_slot),
      .m_ready      (box_list_ready),
      .m_head_age   (box_head_age)
  );

  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_box_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (box_sched_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (ctx_weight),
      .s_head_age      (box_sched_age),
      .s_esc_age       (esc_age_box),
      .s_charge_valid  (box_charge_valid),
      .s_charge_ctx    (box_charge_ctx),
      .m_pick_valid    (box_pick_valid),
      .m_pick_ready    (box_pick_ready),
      .m_pick_ctx      (box_pick_ctx),
      .m_pick_escalated(box_pick_esc),
      .m_oldest_valid  (box_oldest_valid),
      .m_oldest_age    (box_oldest_age)
  );

  // Leaf lists and scheduler
  wire leaf_prio_valid;
  wire [SLOT_W-1:0] leaf_prio_slot;
  wire [CTX_W-1:0] leaf_prio_ctx;
  wire [NUM_CTX-1:0] leaf_list_ready;
  wire [NUM_CTX*AGE_W-1:0] leaf_head_age;
  wire leaf_pick_valid;
  wire leaf_pick_ready;
  wire [CTX_W-1:0] leaf_pick_ctx;
  wire leaf_pick_esc;
  wire [SLOT_W-1:0] leaf_pick_slot;
  wire leaf_oldest_valid;
  wire [AGE_W-1:0] leaf_oldest_age;
  wire leaf_charge_valid;
  wire [CTX_W-1:0] leaf_charge_ctx;
  wire leaf_esc_valid;
  wire [CTX_W-1:0] leaf_esc_ctx;
  wire [AGE_W-1:0] leaf_pick_age = leaf_head_age[leaf_pick_ctx*AGE_W+:AGE_W];

  // Leaf retries go back in front of their lists with their age. Resumed rays
  // join on a second source, which goes first whenever its head is the older.
  wire rsm_enq_valid;
  wire rsm_enq_ready;
  wire [SLOT_W-1:0] rsm_enq_slot;
  wire [CTX_W-1:0] rsm_enq_ctx;
  wire [8:0] rsm_enq_age;

  jrt_ready_lists #(
      .NUM_SRC     (2),
      .OLDEST_FIRST(1),
      .AGE_W       (AGE_W)
  ) u_leaf_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_prio_valid (leaf_prio_valid),
      .s_prio_slot  (leaf_prio_slot),
      .s_prio_ctx   (leaf_prio_ctx),
      .s_prio_age   ({AGE_W{1'b0}}),
      .s_front_valid(leaf_retry_valid),
      .s_front_slot (leaf_retry_slot),
      .s_front_ctx  (leaf_retry_ctx),
      .s_front_age  (leaf_retry_age),
      .s_enq_valid  ({rsm_enq_valid, leaf_q_valid}),
      .s_enq_ready  ({rsm_enq_ready, leaf_q_ready}),
      .s_enq_slot   ({rsm_enq_slot, leaf_q_slot}),
      .s_enq_ctx    ({rsm_enq_ctx, leaf_q_ctl[`JRT_CTL_CTX]}),
      .s_enq_age    ({{(AGE_W - 9) {1'b0}}, rsm_enq_age, {AGE_W{1'b0}}}),
      .s_deq_valid  (leaf_pick_valid && leaf_pick_ready),
      .s_deq_ctx    (leaf_pick_ctx),
      .m_deq_slot   (leaf_pick_slot),
      .m_ready      (leaf_list_ready),
      .m_head_age   (leaf_head_age)
  );

  jrt_sched #(
      .AGE_W(AGE_W)
  ) u_leaf_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ready         (leaf_list_ready),
      .s_eligible      ({NUM_CTX{1'b1}}),
      .s_weight        (ctx_weight),
      .s_head_age      (leaf_head_age),
      .s_esc_age       (esc_age_leaf),
      .s_charge_valid  (leaf_charge_valid),
      .s_charge_ctx    (leaf_charge_ctx),
      .m_pick_valid    (leaf_pick_valid),
      .m_pick_ready    (leaf_pick_ready),
      .m_pick_ctx      (leaf_pick_ctx),
      .m_pick_escalated(leaf_pick_esc),
      .m_oldest_valid  (leaf_oldest_valid),
      .m_oldest_age    (leaf_oldest_age)
  );

  // Counter events
  jrt_counters u_counters (
      .s_ar_valid        (m_axi_arvalid),
      .s_ar_ready        (m_axi_arready),
      .s_ar_id           (m_axi_arid),
      .s_ar_user         (m_axi_aruser),
      .s_aw_valid        (m_axi_awvalid),
      .s_aw_ready        (m_axi_awready),
      .s_aw_user         (m_axi_awuser),
      .s_res_valid       (m_res_valid),
      .s_res_ready       (m_res_ready),
      .s_res_last        (m_res_last),
      .s_res_data        (m_res_data),
      .s_setup_pick_valid(setup_pick_valid),
      .s_setup_pick_ready(setup_pick_ready),
      .s_setup_pick_esc  (setup_pick_esc),
      .s_setup_pick_ctx  (setup_pick_ctx),
      .s_box_esc_valid   (box_esc_valid),
      .s_box_esc_ctx     (box_esc_ctx),
      .s_leaf_esc_valid  (leaf_esc_valid),
      .s_leaf_esc_ctx    (leaf_esc_ctx),
      .m_cnt_miss        (cnt_miss),
      .m_cnt_fill        (cnt_fill),
      .m_cnt_spill       (cnt_spill),
      .m_cnt_anyhit      (cnt_anyhit),
      .m_cnt_esc         (cnt_esc)
  );

  // Node cache and AXI master
  wire box_look_valid;
  wire [SLOT_W-1:0] box_look_slot;
  wire [CTX_W-1:0] box_look_ctx;
  wire [`JRT_ADDR_W-1:0] box_look_addr;
  wire box_look_reissue;
  wire box_res_valid;
  wire [SLOT_W-1:0] box_res_slot;
  wire [1:0] box_res_outcome;
  wire [`JRT_LINE_W-1:0] box_res_data;
  wire leaf_look_valid;
  wire [SLOT_W-1:0] leaf_look_slot;
  wire [CTX_W-1:0] leaf_look_ctx;
  wire [`JRT_ADDR_W-1:0] leaf_look_addr;
  wire leaf_look_reissue;
  wire leaf_res_valid;
  wire [SLOT_W-1:0] leaf_res_slot;
  wire [1:0] leaf_res_outcome;
  wire [`JRT_LINE_W-1:0] leaf_res_data;
  wire fail_valid;
  wire [SLOT_W-1:0] fail_slot;
  wire rd_valid;
  wire rd_ready;
  wire [`JRT_MSHR_W-1:0] rd_id;
  wire [CTX_W-1:0] rd_ctx;
  wire [`JRT_ADDR_W-1:0] rd_addr;
  wire fill_next;
  wire [`JRT_MSHR_W-1:0] fill_next_id;
  wire fill_valid;
  wire [`JRT_MSHR_W-1:0] fill_id;
  wire [`JRT_LINE_W-1:0] fill_data;
  wire fill_error;

  /* verilator lint_off PINCONNECTEMPTY */
  // Ray contexts are read from the control state instead
  jrt_node_cache u_cache (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_box_valid     (box_look_valid),
      .s_box_slot      (box_look_slot),
      .s_box_ctx       (box_look_ctx),
      .s_box_addr      (box_look_addr),
      .s_box_reissue   (box_look_reissue),
      .m_box_valid     (box_res_valid),
      .m_box_slot      (box_res_slot),
      .m_box_outcome   (box_res_outcome),
      .m_box_data      (box_res_data),
      .s_leaf_valid    (leaf_look_valid),
      .s_leaf_slot     (leaf_look_slot),
      .s_leaf_ctx      (leaf_look_ctx),
      .s_leaf_addr     (leaf_look_addr),
      .s_leaf_reissue  (leaf_look_reissue),
      .m_leaf_valid    (leaf_res_valid),
      .m_leaf_slot     (leaf_res_slot),
      .m_leaf_outcome  (leaf_res_outcome),
      .m_leaf_data     (leaf_res_data),
      .s_ctx_way_mask  (ctx_waymask),
      .s_ctx_cap       (ctx_cap),
      .s_ctx_state     (ctx_state),
      .m_replay_valid  (replay_valid),
      .m_replay_ready  (1'b1),
      .m_replay_slot   (replay_slot),
      .m_replay_ctx    (),
      .m_replay_leaf   (replay_leaf),
      .m_replay_chained(replay_chained),
      .m_fail_valid    (fail_valid),
      .m_fail_ready    (1'b1),
      .m_fail_slot     (fail_slot),
      .m_fail_ctx      (),
      .s_abort_valid   (1'b0),
      .s_abort_slot    ({SLOT_W{1'b0}}),
      .s_sweep_req     (sweep_req),
      .m_sweep_done    (sweep_done),
      .m_ctx_held      (mshrs_held),
      .m_ctx_quiet     (cache_quiet),
      .m_free_mshrs    (free_mshrs),
      .m_rd_valid      (rd_valid),
      .m_rd_ready      (rd_ready),
      .m_rd_id         (rd_id),
      .m_rd_ctx        (rd_ctx),
      .m_rd_addr       (rd_addr),
      .s_rd_room       (axi_room),
      .s_next_fill     (fill_next),
      .s_next_fill_id  (fill_next_id),
      .s_fill_valid    (fill_valid),
      .s_fill_id       (fill_id),
      .s_fill_data     (fill_data),
      .s_fill_error    (fill_error)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  jrt_axi_master u_axi (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_hold        (port_hold),
      .s_ctx_cap        (ctx_cap),
      .s_ctx_staged     (stack_staged),
      .s_crd_valid      (rd_valid),
      .s_crd_ready      (rd_ready),
      .s_crd_id         (rd_id),
      .s_crd_ctx        (rd_ctx),
      .s_crd_addr       (rd_addr),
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
      .m_cfill_next     (fill_next),
      .m_cfill_next_id  (fill_next_id),
      .m_cfill_valid    (fill_valid),
      .m_cfill_id       (fill_id),
      .m_cfill_data     (fill_data),
      .m_cfill_error    (fill_error),
      .m_sfill_valid    (sfill_valid),
      .m_sfill_id       (sfill_id),
      .m_sfill_data     (sfill_data),
      .m_sfill_error    (sfill_error),
      .m_wresp_valid    (wresp_valid),
      .m_wresp_slot     (wresp_slot),
      .m_wresp_error    (wresp_error),
      .m_err_valid      (err_valid),
      .m_err_ctx        (err_ctx),
      .m_err_kind       (err_kind),
      .m_err_write      (err_write),
      .m_err_addr       (err_addr),
      .m_ctx_room       (axi_room),
      .m_ctx_wroom      (axi_wroom),
      .m_ctx_idle       (axi_idle),
      .m_ctx_outstanding(axi_outstanding),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awuser     (m_axi_awuser),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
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
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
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

  // Box issue, box pipe and writeback
  wire [`JRT_LINE_W-1:0] box_pipe_node;
  wire [95:0] box_pipe_org;
  wire [95:0] box_pipe_inv;
  wire [31:0] box_pipe_tmin;
  wire [31:0] box_pipe_tcull;
  wire box_pipe_object;
  wire box_out_valid;
  wire [BOX_TAG_W-1:0] box_out_tag;
  wire [3:0] box_out_child_valid;
  wire [4*`JRT_CODE_W-1:0] box_out_child_code;
  wire [4*`JRT_OFFSET_W-1:0] box_out_child_offset;
  wire [4*`JRT_STK_DIST_W-1:0] box_out_child_dist;
  wire box_out_malformed;

  wire box_pop_valid;
  wire [SLOT_W-1:0] box_pop_slot;
  wire box_abort_valid;
  wire [SLOT_W-1:0] box_abort_slot;
  wire box_end_valid;
  wire [SLOT_W-1:0] box_end_slot;
  wire [STATUS_W-1:0] box_end_status;

  jrt_box_ctrl #(
      .TAG_W(BOX_TAG_W),
      .AGE_W(AGE_W)
  ) u_box_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_pick_valid      (box_pick_valid),
      .s_pick_ready      (box_pick_ready),
      .s_pick_escalated  (box_pick_esc),
      .s_pick_slot       (box_pick_slot),
      .s_pick_deep       (box_pick_deep),
      .s_pick_age        (box_pick_age),
      .s_oldest_valid    (box_oldest_valid),
      .s_oldest_age      (box_oldest_age),
      .s_esc_age         (esc_age_box),
      .m_charge_valid    (box_charge_valid),
      .m_charge_ctx      (box_charge_ctx),
      .m_esc_valid       (box_esc_valid),
      .m_esc_ctx         (box_esc_ctx),
      .m_ctl_rd_slot     (box_issue_rd_slot),
      .s_ctl_rd_data     (box_issue_ctl),
      .s_ctx_root        (ctx_root),
      .s_ctx_state       (ctx_state),
      .m_look_valid      (box_look_valid),
      .m_look_slot       (box_look_slot),
      .m_look_ctx        (box_look_ctx),
      .m_look_addr       (box_look_addr),
      .m_look_reissue    (box_look_reissue),
      .s_look_valid      (box_res_valid),
      .s_look_slot       (box_res_slot),
      .s_look_outcome    (box_res_outcome),
      .s_look_data       (box_res_data),
      .s_reissue_valid   (replay_valid && !replay_leaf && replay_chained),
      .s_reissue_slot    (replay_slot),
      .s_deep            (stack_deep),
      .s_deep_ok         (stack_deep_ok),
      .s_deep_waiting    (box_deep_waiting),
      .m_reserve_valid   (reserve_valid),
      .m_reserve_slot    (reserve_slot),
      .m_release_valid   (release_valid),
      .m_release_slot    (release_slot),
      .s_gap_valid       (stack_gap),
      .m_rec_valid       (box_rd_valid),
      .m_rec_object      (box_rd_object),
      .m_rec_slot        (box_rd_slot),
      .s_rec_data        (box_rd_data),
      .m_cull_slot       (cull_box_slot),
      .s_cull            (cull_box),
      .m_pipe_valid      (box_pipe_valid),
      .m_pipe_tag        (box_pipe_tag),
      .m_pipe_node       (box_pipe_node),
      .m_pipe_org        (box_pipe_org),
      .m_pipe_inv        (box_pipe_inv),
      .m_pipe_tmin       (box_pipe_tmin),
      .m_pipe_tcull      (box_pipe_tcull),
      .m_pipe_object     (box_pipe_object),
      .s_res_valid       (box_out_valid),
      .s_res_tag         (box_out_tag),
      .s_res_child_valid (box_out_child_valid),
      .s_res_child_code  (box_out_child_code),
      .s_res_child_offset(box_out_child_offset),
      .s_res_child_dist  (box_out_child_dist),
      .s_res_malformed   (box_out_malformed),
      .m_push_valid      (push_valid),
      .m_push_slot       (push_slot),
      .m_push_count      (push_count),
      .m_push_entries    (push_entries),
      .s_push_overflow   (push_overflow),
      .m_ctl_wr_valid    (box_ctl_valid),
      .m_ctl_wr_slot     (box_ctl_slot),
      .m_ctl_wr_fields   (box_ctl_fields),
      .m_ctl_wr_data     (box_ctl_data),
      .m_prio_valid      (box_prio_valid),
      .m_prio_slot       (box_prio_slot),
      .m_prio_ctx        (box_prio_ctx),
      .m_retry_valid     (box_retry_valid),
      .m_retry_slot      (box_retry_slot),
      .m_retry_age       (box_retry_age),
      .m_retry_front     (box_retry_front),
      .m_retry_ctx       (box_retry_ctx),
      .m_leaf_valid      (box_leaf_valid),
      .m_leaf_slot       (box_leaf_slot),
      .m_pop_valid       (box_pop_valid),
      .m_pop_slot        (box_pop_slot),
      .m_abort_valid     (box_abort_valid),
      .m_abort_slot      (box_abort_slot),
      .m_end_valid       (box_end_valid),
      .m_end_slot        (box_end_slot),
      .m_end_status      (box_end_status),
      .m_cnt_box         (cnt_box)
  );

  jrt_box_pipe #(
      .TAG_W(BOX_TAG_W)
  ) u_box_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (box_pipe_valid),
      .s_tag         (box_pipe_tag),
      .s_node        (box_pipe_node),
      .s_org         (box_pipe_org),
      .s_inv         (box_pipe_inv),
      .s_tmin        (box_pipe_tmin),
      .s_tcull       (box_pipe_tcull),
      .s_object      (box_pipe_object),
      .m_valid       (box_out_valid),
      .m_tag         (box_out_tag),
      .m_child_valid (box_out_child_valid),
      .m_child_code  (box_out_child_code),
      .m_child_offset(box_out_child_offset),
      .m_child_dist  (box_out_child_dist),
      .m_malformed   (box_out_malformed)
  );

  // Leaf issue, tri pipe and commit
  wire tri_pipe_valid;
  wire [TRI_TAG_W-1:0] tri_pipe_tag;
  wire [`JRT_LINE_W-1:0] tri_pipe_tri;
  wire [95:0] tri_pipe_org;
  wire [5:0] tri_pipe_axes;
  wire [95:0] tri_pipe_shear;
  wire [`JRT_RFLAG_W-1:0] tri_pipe_ray_flags;
  wire [7:0] tri_pipe_inst_flags;
  wire [TRI_TAG_W-1:0] tri_out_tag;
  wire tri_out_candidate;
  wire [31:0] tri_out_t;
  wire [31:0] tri_out_det;
  wire [31:0] tri_out_u;
  wire [31:0] tri_out_v;
  wire [31:0] tri_out_prim;
  wire tri_out_front;
  wire tri_out_opaque;

  wire com_tri_valid;
  wire [SLOT_W-1:0] com_tri_slot;
  wire com_tri_candidate;
  wire [31:0] com_tri_t;
  wire [31:0] com_tri_det;
  wire [31:0] com_tri_u;
  wire [31:0] com_tri_v;
  wire [31:0] com_tri_prim;
  wire [31:0] com_tri_inst;
  wire com_tri_front;
  wire com_tri_opaque;
  wire com_tri_best_empty;
  wire [31:0] com_tri_best_t;
  wire [31:0] com_tri_best_det;
  wire [31:0] com_tri_best_prim;
  wire [31:0] com_tri_best_inst;
  wire [31:0] com_tri_tmin;
  wire [31:0] com_tri_tmax;
  wire [31:0] com_tri_cull;
  wire [`JRT_RFLAG_W-1:0] com_tri_flags;
  wire com_tri_last;
  wire com_tri_improved;

  wire step_valid;
  wire [SLOT_W-1:0] step_slot;
  wire [`JRT_STEP_W-1:0] step_kind;
  wire step_improved;
  wire done_valid;
  wire done_ready;
  wire [SLOT_W-1:0] done_slot;
  wire [31:0] done_cull;

  wire step_pop_valid;
  wire [SLOT_W-1:0] step_pop_slot;
  wire done_pop_valid;
  wire [SLOT_W-1:0] done_pop_slot;
  wire leaf_abort_valid;
  wire [SLOT_W-1:0] leaf_abort_slot;
  wire inst_enter_valid;
  wire [SLOT_W-1:0] inst_enter_slot;

  wire [NUM_SLOTS-1:0] resumed;
  wire resume_take_valid;
  wire [SLOT_W-1:0] resume_take_slot;
  wire com_tri_resume;
  wire inst_valid;
  wire inst_ready;
  wire [SLOT_W-1:0] inst_slot;
  wire [7:0] inst_mask;
  wire [`JRT_LINE_W-1:0] inst_line;

  jrt_leaf_ctrl #(
      .AGE_W    (AGE_W),
      .TRI_TAG_W(TRI_TAG_W)
  ) u_leaf_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_pick_valid      (leaf_pick_valid),
      .s_pick_ready      (leaf_pick_ready),
      .s_pick_escalated  (leaf_pick_esc),
      .s_pick_slot       (leaf_pick_slot),
      .s_pick_age        (leaf_pick_age),
      .s_oldest_valid    (leaf_oldest_valid),
      .s_oldest_age      (leaf_oldest_age),
      .m_charge_valid    (leaf_charge_valid),
      .m_charge_ctx      (leaf_charge_ctx),
      .m_esc_valid       (leaf_esc_valid),
      .m_esc_ctx         (leaf_esc_ctx),
      .s_weight          (ctx_weight),
      .s_esc_age         (esc_age_leaf),
      .m_ctl_rd_slot     (leaf_issue_rd_slot),
      .s_ctl_rd_data     (leaf_issue_ctl),
      .s_ctx_root        (ctx_root),
      .s_ctx_state       (ctx_state),
      .m_look_valid      (leaf_look_valid),
      .m_look_slot       (leaf_look_slot),
      .m_look_ctx        (leaf_look_ctx),
      .m_look_addr       (leaf_look_addr),
      .m_look_reissue    (leaf_look_reissue),
      .s_look_valid      (leaf_res_valid),
      .s_look_slot       (leaf_res_slot),
      .s_look_outcome    (leaf_res_outcome),
      .s_look_data       (leaf_res_data),
      .s_reissue_valid   (replay_valid && replay_leaf && replay_chained),
      .s_reissue_slot    (replay_slot),
      .s_resumed         (resumed),
      .m_resume_take_valid(resume_take_valid),
      .m_resume_take_slot(resume_take_slot),
      .s_tmin_wr_valid   (tmin_wr_valid),
      .s_tmin_wr_slot    (tmin_wr_slot),
      .s_tmin_wr_data    (tmin_wr_data),
      .m_tri_rd_valid    (tri_rd_valid),
      .m_tri_rd_object   (tri_rd_object),
      .m_tri_rd_slot     (tri_rd_slot),
      .s_tri_rd_data     (tri_rd_data),
      .m_pipe_valid      (tri_pipe_valid),
      .m_pipe_tag        (tri_pipe_tag),
      .m_pipe_tri        (tri_pipe_tri),
      .m_pipe_org        (tri_pipe_org),
      .m_pipe_axes       (tri_pipe_axes),
      .m_pipe_shear      (tri_pipe_shear),
      .m_pipe_ray_flags  (tri_pipe_ray_flags),
      .m_pipe_inst_flags (tri_pipe_inst_flags),
      .s_res_valid       (tri_out_valid),
      .s_res_tag         (tri_out_tag),
      .s_res_candidate   (tri_out_candidate),
      .s_res_t           (tri_out_t),
      .s_res_det         (tri_out_det),
      .s_res_u           (tri_out_u),
      .s_res_v           (tri_out_v),
      .s_res_prim        (tri_out_prim),
      .s_res_front       (tri_out_front),
      .s_res_opaque      (tri_out_opaque),
      .m_hit_rd_valid    (hit_leaf_valid),
      .m_hit_rd_slot     (hit_leaf_slot),
      .s_hit_rd_data     (hit_rdata),
      .m_cull_slot       (cull_leaf_slot),
      .s_cull            (cull_leaf),
      .m_tri_valid       (com_tri_valid),
      .m_tri_slot        (com_tri_slot),
      .m_tri_candidate   (com_tri_candidate),
      .m_tri_t           (com_tri_t),
      .m_tri_det         (com_tri_det),
      .m_tri_u           (com_tri_u),
      .m_tri_v           (com_tri_v),
      .m_tri_prim        (com_tri_prim),
      .m_tri_inst        (com_tri_inst),
      .m_tri_front       (com_tri_front),
      .m_tri_opaque      (com_tri_opaque),
      .m_tri_best_empty  (com_tri_best_empty),
      .m_tri_best_t      (com_tri_best_t),
      .m_tri_best_det    (com_tri_best_det),
      .m_tri_best_prim   (com_tri_best_prim),
      .m_tri_best_inst   (com_tri_best_inst),
      .m_tri_tmin        (com_tri_tmin),
      .m_tri_tmax        (com_tri_tmax),
      .m_tri_cull        (com_tri_cull),
      .m_tri_flags       (com_tri_flags),
      .m_tri_last        (com_tri_last),
      .m_tri_improved    (com_tri_improved),
      .m_tri_resume      (com_tri_resume),
      .s_step_valid      (step_valid),
      .s_step_slot       (step_slot),
      .s_step_kind       (step_kind),
      .s_step_improved   (step_improved),
      .m_step_ctl_slot   (leaf_step_rd_slot),
      .s_step_ctl_data   (leaf_step_ctl),
      .s_done_valid      (done_valid),
      .s_done_ready      (done_ready),
      .s_done_slot       (done_slot),
      .s_done_cull       (done_cull),
      .m_cull_wr_valid   (cull_wr_valid),
      .m_cull_wr_slot    (cull_wr_slot),
      .m_cull_wr_data    (cull_wr_data),
      .m_prio_valid      (leaf_prio_valid),
      .m_prio_slot       (leaf_prio_slot),
      .m_prio_ctx        (leaf_prio_ctx),
      .m_ctl_wr_valid    (step_ctl_valid),
      .m_ctl_wr_slot     (step_ctl_slot),
      .m_ctl_wr_fields   (step_ctl_fields),
      .m_ctl_wr_data     (step_ctl_data),
      .m_retry_valid     (leaf_retry_valid),
      .m_retry_slot      (leaf_retry_slot),
      .m_retry_ctx       (leaf_retry_ctx),
      .m_retry_age       (leaf_retry_age),
      .m_pop_valid       (step_pop_valid),
      .m_pop_slot        (step_pop_slot),
      .m_done_pop_valid  (done_pop_valid),
      .m_done_pop_slot   (done_pop_slot),
      .m_abort_valid     (leaf_abort_valid),
      .m_abort_slot      (leaf_abort_slot),
      .m_inst_enter_valid(inst_enter_valid),
      .m_inst_enter_slot (inst_enter_slot),
      .m_inst_valid      (inst_valid),
      .m_inst_ready      (inst_ready),
      .m_inst_slot       (inst_slot),
      .m_inst_mask       (inst_mask),
      .m_inst_line       (inst_line),
      .m_cnt_leaf        (cnt_leaf)
  );

  jrt_tri_pipe #(
      .TAG_W(TRI_TAG_W)
  ) u_tri_pipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (tri_pipe_valid),
      .s_tag       (tri_pipe_tag),
      .s_tri       (tri_pipe_tri),
      .s_org       (tri_pipe_org),
      .s_axes      (tri_pipe_axes),
      .s_shear     (tri_pipe_shear),
      .s_ray_flags (tri_pipe_ray_flags),
      .s_inst_flags(tri_pipe_inst_flags),
      .m_valid     (tri_out_valid),
      .m_tag       (tri_out_tag),
      .m_candidate (tri_out_candidate),
      .m_t         (tri_out_t),
      .m_det       (tri_out_det),
      .m_u         (tri_out_u),
      .m_v         (tri_out_v),
      .m_prim      (tri_out_prim),
      .m_front     (tri_out_front),
      .m_opaque    (tri_out_opaque)
  );

  wire res_valid;
  wire res_ready;
  wire [SLOT_W-1:0] res_slot;
  wire [STATUS_W-1:0] res_status;
  wire [31:0] res_t;
  wire [31:0] res_u;
  wire [31:0] res_v;
  wire [31:0] res_prim;
  wire [31:0] res_inst;
  wire res_front;
  wire [1:0] com_tri_decision;

  jrt_hit_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tri_valid     (com_tri_valid),
      .s_tri_slot      (com_tri_slot),
      .s_tri_candidate (com_tri_candidate),
      .s_tri_t         (com_tri_t),
      .s_tri_det       (com_tri_det),
      .s_tri_u         (com_tri_u),
      .s_tri_v         (com_tri_v),
      .s_tri_prim      (com_tri_prim),
      .s_tri_inst      (com_tri_inst),
      .s_tri_front     (com_tri_front),
      .s_tri_opaque    (com_tri_opaque),
      .s_tri_best_empty(com_tri_best_empty),
      .s_tri_best_t    (com_tri_best_t),
      .s_tri_best_det  (com_tri_best_det),
      .s_tri_best_prim (com_tri_best_prim),
      .s_tri_best_inst (com_tri_best_inst),
      .s_tri_tmin      (com_tri_tmin),
      .s_tri_tmax      (com_tri_tmax),
      .s_tri_cull      (com_tri_cull),
      .s_tri_flags     (com_tri_flags),
      .s_tri_last      (com_tri_last),
      .s_tri_improved  (com_tri_improved),
      .s_tri_resume    (com_tri_resume),
      .s_tri_decision  (com_tri_decision),
      .s_fin_valid     (fin_set_valid),
      .s_fin_slot      (fin_set_slot),
      .m_hit_rd_valid  (hit_finish_valid),
      .m_hit_rd_ready  (1'b1),
      .m_hit_rd_slot   (hit_finish_slot),
      .s_hit_rd_empty  (hit_finish_empty),
      .s_hit_rd_valid  (hit_finish_rvalid),
      .s_hit_rd_data   (hit_finish_rdata),
      .m_cand_rd_valid (cand_rd_valid),
      .m_cand_rd_slot  (cand_rd_slot),
      .s_cand_rdata    (cand_rdata),
      .m_cand_job_rd_valid(cand_job_valid),
      .m_cand_job_rd_slot (cand_job_slot),
      .s_cand_job_rdata   (cand_job_rdata),
      .m_cand_valid    (cand_valid),
      .m_cand_slot     (cand_slot),
      .m_cand_record   (cand_record),
      .m_hit_valid     (hit_write),
      .m_park_valid    (park_valid),
      .m_rec_slot      (rec_slot),
      .m_rec_t         (rec_t),
      .m_rec_det       (rec_det),
      .m_rec_u         (rec_u),
      .m_rec_v         (rec_v),
      .m_rec_prim      (rec_prim),
      .m_rec_inst      (rec_inst),
      .m_rec_front     (rec_front),
      .m_step_valid    (step_valid),
      .m_step_slot     (step_slot),
      .m_step_kind     (step_kind),
      .m_step_improved (step_improved),
      .m_list_join_valid(list_join_valid),
      .m_list_take_valid(list_take_valid),
      .m_list_take_slot (list_take_slot),
      .m_div_valid     (commit_div_valid),
      .m_div_ready     (commit_div_ready),
      .m_div_a         (commit_div_a),
      .m_div_b         (commit_div_b),
      .m_div_tag       (commit_div_tag),
      .s_div_valid     (commit_q_valid),
      .s_div_q         (commit_q),
      .s_div_tag       (commit_q_tag),
      .m_done_valid    (done_valid),
      .m_done_ready    (done_ready),
      .m_done_slot     (done_slot),
      .m_done_cull     (done_cull),
      .m_res_valid     (res_valid),
      .m_res_ready     (res_ready),
      .m_res_slot      (res_slot),
      .m_res_status    (res_status),
      .m_res_t         (res_t),
      .m_res_u         (res_u),
      .m_res_v         (res_v),
      .m_res_prim      (res_prim),
      .m_res_inst      (res_inst),
      .m_res_front     (res_front)
  );

  // Best hit and parked candidate records
  wire [REC_W-1:0] commit_record = {
    62'h0, 1'b0, rec_front, rec_inst, rec_prim, rec_v, rec_u, rec_det, rec_t
  };

  assign hit_commit_valid = hit_write;
  assign hit_commit_data  = commit_record;
  assign cand_wdata       = {63'h0, cand_record};

  // Instance step
  wire xf_in_valid;
  wire xf_in_ready;
  wire [XF_TAG_W-1:0] xf_in_tag;
  wire [`JRT_LINE_W-1:0] xf_in_inst;
  wire [95:0] xf_in_org;
  wire [95:0] xf_in_dir;
  wire [7:0] xf_in_mask;
  wire xf_out_valid;
  wire [XF_TAG_W-1:0] xf_out_tag;
  wire [95:0] xf_out_org;
  wire [95:0] xf_out_dir;
  wire xf_out_skip;
  wire xf_out_malformed;
  wire [47:0] xf_out_blas;
  wire [31:0] xf_out_inst_id;
  wire [7:0] xf_out_inst_flags;
  wire inst_pop_valid;
  wire [SLOT_W-1:0] inst_pop_slot;
  wire inst_end_valid;
  wire [SLOT_W-1:0] inst_end_slot;

  jrt_inst_ctrl #(
      .XF_TAG_W(XF_TAG_W)
  ) u_inst_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_inst_valid    (inst_valid),
      .s_inst_ready    (inst_ready),
      .s_inst_slot     (inst_slot),
      .s_inst_mask     (inst_mask),
      .s_inst_line     (inst_line),
      .m_req_valid     (req_xform_valid),
      .m_req_ready     (req_xform_ready),
      .m_req_slot      (req_xform_slot),
      .s_req_valid     (req_xform_rvalid),
      .s_req_data      (req_rdata),
      .m_xf_valid      (xf_in_valid),
      .m_xf_ready      (xf_in_ready),
      .m_xf_tag        (xf_in_tag),
      .m_xf_inst       (xf_in_inst),
      .m_xf_org        (xf_in_org),
      .m_xf_dir        (xf_in_dir),
      .m_xf_mask       (xf_in_mask),
      .s_xf_valid      (xf_out_valid),
      .s_xf_tag        (xf_out_tag),
      .s_xf_org        (xf_out_org),
      .s_xf_dir        (xf_out_dir),
      .s_xf_skip       (xf_out_skip),
      .s_xf_malformed  (xf_out_malformed),
      .s_xf_blas_base  (xf_out_blas),
      .s_xf_inst_id    (xf_out_inst_id),
      .s_xf_inst_flags (xf_out_inst_flags),
      .m_ctl_wr_valid  (inst_ctl_valid),
      .m_ctl_wr_slot   (inst_ctl_slot),
      .m_ctl_wr_fields (inst_ctl_fields),
      .m_ctl_wr_data   (inst_ctl_data),
      .m_mark_valid    (mark_valid),
      .m_mark_slot     (mark_slot),
      .m_pop_valid     (inst_pop_valid),
      .m_pop_slot      (inst_pop_slot),
      .m_end_valid     (inst_end_valid),
      .m_end_slot      (inst_end_slot),
      .m_obj_valid     (obj_valid),
      .m_obj_ready     (obj_ready),
      .m_obj_slot      (obj_slot),
      .m_obj_org       (obj_org),
      .m_obj_dir       (obj_dir),
      .m_obj_tmin      (obj_tmin),
      .m_obj_inst_id   (obj_inst_id),
      .m_obj_inst_flags(obj_inst_flags)
  );

  // Instance path count of admission, from the return of the instance record
  // (held records included) to the object-space setup or the instance step's
  // exit. Admission counts each slot once, so a record that returns again
  // after a RETRY or a chained miss is not counted twice.
  assign path_enter_valid  = inst_enter_valid;
  assign path_enter_slot   = inst_enter_slot;
  assign path_exit_valid   = inst_pop_valid || inst_end_valid;
  assign path_exit_slot    = inst_pop_valid ? inst_pop_slot : inst_end_slot;
  assign path_object_valid = obj_valid && obj_ready;
  assign path_object_slot  = obj_slot;

  jrt_inst_xform #(
      .TAG_W(XF_TAG_W)
  ) u_inst_xform (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (xf_in_valid),
      .s_ready     (xf_in_ready),
      .s_tag       (xf_in_tag),
      .s_inst      (xf_in_inst),
      .s_org       (xf_in_org),
      .s_dir       (xf_in_dir),
      .s_ray_mask  (xf_in_mask),
      .m_valid     (xf_out_valid),
      .m_tag       (xf_out_tag),
      .m_org       (xf_out_org),
      .m_dir       (xf_out_dir),
      .m_skip      (xf_out_skip),
      .m_malformed (xf_out_malformed),
      .m_blas_base (xf_out_blas),
      .m_inst_id   (xf_out_inst_id),
      .m_inst_flags(xf_out_inst_flags)
  );

  // Pop step
  wire [NUM_SLOTS-1:0] pop_pending;

  jrt_pop_ctrl #(
      .NUM_SET(5)
  ) u_pop_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .s_set_valid({repop_valid, inst_pop_valid, done_pop_valid, step_pop_valid, box_pop_valid}),
      .s_set_slot({repop_slot, inst_pop_slot, done_pop_slot, step_pop_slot, box_pop_slot}),
      .m_pop_valid(pop_valid),
      .m_pop_ready(pop_ready),
      .m_pop_slot(pop_slot),
      .m_pop_cull(pop_cull),
      .m_cull_slot(cull_stack_slot),
      .s_cull(cull_stack),
      .s_res_valid(pop_rvalid),
      .s_res_slot(pop_rslot),
      .s_res_found(pop_found),
      .s_res_entry(pop_entry),
      .s_res_to_world(pop_to_world),
      .m_ctl_wr_valid(pop_ctl_valid),
      .m_ctl_wr_slot(pop_ctl_slot),
      .m_ctl_wr_fields(pop_ctl_fields),
      .m_ctl_wr_data(pop_ctl_data),
      .m_box_valid(pop_box_valid),
      .m_box_slot(pop_box_slot),
      .m_leaf_valid(pop_leaf_valid),
      .m_leaf_slot(pop_leaf_slot),
      .m_fin_valid(fin_set_valid),
      .m_fin_slot(fin_set_slot),
      .m_pending(pop_pending)
  );

  // Finish and results
  wire com_valid;
  wire com_ready;
  wire [SLOT_W-1:0] com_slot;
  wire [`JRT_PORT_W-1:0] com_port;
  wire [STATUS_W-1:0] com_status;
  wire [`JRT_TAG_W-1:0] com_tag;
  wire [CTX_W-1:0] com_ctx;
  wire [`JRT_SEQ_W-1:0] com_seq;
  wire com_front;
  wire [31:0] com_t;
  wire [31:0] com_prim;
  wire [31:0] com_u;
  wire [31:0] com_v;
  wire [31:0] com_inst;
  wire [NUM_SLOTS-1:0] end_pending;


  // Parked rays and resumes
  wire park_abort_valid;
  wire [SLOT_W-1:0] park_abort_slot;
  wire [NUM_SLOTS-1:0] parked;
  wire [NUM_SLOTS-1:0] rsm_pending;

  jrt_resume_ctrl u_resume_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_hold         (port_hold),
      .s_resume_valid    (s_resume_valid),
      .s_resume_ready    (s_resume_ready),
      .s_resume_data     (s_resume_data),
      .m_match_rd_slot   (match_rd_slot),
      .s_match_rd_data   (match_ctl),
      .s_park_valid      (park_valid),
      .s_park_slot       (rec_slot),
      .s_parked_valid    (com_valid && com_ready && com_status == `JRT_ST_ANYHIT),
      .s_parked_slot     (com_slot),
      .m_park_rd_slot    (park_rd_slot),
      .s_park_rd_data    (park_ctl),
      .s_ctx_state       (ctx_state),
      .m_drop            (rsm_drop),
      .m_abort_valid     (park_abort_valid),
      .m_abort_slot      (park_abort_slot),
      .m_rsm_valid       (rsm_enq_valid),
      .m_rsm_ready       (rsm_enq_ready),
      .m_rsm_slot        (rsm_enq_slot),
      .m_rsm_ctx         (rsm_enq_ctx),
      .m_rsm_age         (rsm_enq_age),
      .m_resumed         (resumed),
      .s_take_valid      (resume_take_valid),
      .s_take_slot       (resume_take_slot),
      .s_decision_rd_slot(com_tri_slot),
      .m_decision_rd_data(com_tri_decision),
      .m_parked          (parked),
      .m_pending         (rsm_pending)
  );

  jrt_finish_ctrl #(
      .NUM_END(NUM_END)
  ) u_finish_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .s_end_valid({
        stack_end_valid,
        park_abort_valid,
        fail_valid,
        inst_end_valid,
        leaf_abort_valid,
        box_end_valid,
        box_abort_valid
      }),
      .s_end_slot({
        stack_end_slot,
        park_abort_slot,
        fail_slot,
        inst_end_slot,
        leaf_abort_slot,
        box_end_slot,
        box_abort_slot
      }),
      .s_end_status({
        stack_end_status,
        ST_ABORTED,
        ST_MEM_ERROR,
        ST_BVH_ERROR,
        ST_ABORTED,
        box_end_status,
        ST_ABORTED
      }),
      .s_res_valid(res_valid),
      .s_res_ready(res_ready),
      .s_res_slot(res_slot),
      .s_res_status(res_status),
      .s_res_t(res_t),
      .s_res_u(res_u),
      .s_res_v(res_v),
      .s_res_prim(res_prim),
      .s_res_inst(res_inst),
      .s_res_front(res_front),
      .m_com_valid(com_valid),
      .m_com_ready(com_ready),
      .m_com_slot(com_slot),
      .m_com_port(com_port),
      .m_com_status(com_status),
      .m_com_tag(com_tag),
      .m_com_ctx(com_ctx),
      .m_com_seq(com_seq),
      .m_com_front(com_front),
      .m_com_t(com_t),
      .m_com_prim(com_prim),
      .m_com_u(com_u),
      .m_com_v(com_v),
      .m_com_inst(com_inst),
      .m_ctl_rd_slot(finish_rd_slot),
      .s_ctl_rd_data(finish_ctl),
      .m_end_pending(end_pending)
  );

  jrt_result u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .port_hold   (port_hold),
      .m_res_valid (m_res_valid),
      .m_res_ready (m_res_ready),
      .m_res_last  (m_res_last),
      .m_res_data  (m_res_data),
      .s_com_valid (com_valid),
      .s_com_ready (com_ready),
      .s_com_slot  (com_slot),
      .s_com_port  (com_port),
      .s_com_status(com_status),
      .s_com_tag   (com_tag),
      .s_com_ctx   (com_ctx),
      .s_com_seq   (com_seq),
      .s_com_front (com_front),
      .s_com_t     (com_t),
      .s_com_prim  (com_prim),
      .s_com_u     (com_u),
      .s_com_v     (com_v),
      .s_com_inst  (com_inst),
      .s_imm_valid (imm_valid),
      .s_imm_status(imm_status),
      .s_imm_tag   (imm_tag),
      .s_imm_ctx   (imm_ctx),
      .res_room    (res_room),
      .spill_busy  (spill_busy),
      .m_free_valid(free_valid),
      .m_free_slot (free_slot),
      .rays_done   (rays_done)
  );

  // The queue enqueues need only the context of the control state
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ctl = &{1'b0, box_q_ctl[CTL_W-1:8], box_q_ctl[3:0], leaf_q_ctl[CTL_W-1:8], leaf_q_ctl[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue and park sets are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sets = &{1'b0, parked, rsm_pending, box_q_pending, leaf_q_pending, pop_pending,
                       end_pending};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
