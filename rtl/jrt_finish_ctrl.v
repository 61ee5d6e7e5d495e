// Resumes and final results. A matched resume reads the parked candidate from
// CAND, the ray's best hit from HIT and its culling distance, and hands them to
// commit. The HIT read lane is shared with commit's finish jobs, taken in turn.
// Rays that end without commit (errors, overflow and aborts) wait in the end
// queue with their status. Commit's results and the end queue take turns into
// the result unit, with the owner fields and park sequence read from the
// control state.
`include "jrt_defs.vh"

module jrt_finish_ctrl #(
    parameter NUM_END = 6
) (
    input clk,
    input rst_n,

    // HIT read of a commit finish job
    input                    s_job_rd_valid,
    output                   s_job_rd_ready,
    input  [`JRT_SLOT_W-1:0] s_job_rd_slot,

    // Matched resumes
    input                    s_rsm_valid,
    output                   s_rsm_ready,
    input  [`JRT_SLOT_W-1:0] s_rsm_slot,
    input  [            1:0] s_rsm_decision,
    input                    s_rsm_last,
    input                    s_rsm_improved,
    input                    s_rsm_terminate,

    // Best hit read
    output                   m_hit_rd_valid,
    input                    m_hit_rd_ready,
    output [`JRT_SLOT_W-1:0] m_hit_rd_slot,
    input                    s_hit_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A resume needs only T and det of the best hit
    input  [ `JRT_REQ_W-1:0] s_hit_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parked candidate read, yielding to commit's CAND write and read
    output                   m_cand_rd_valid,
    output [`JRT_SLOT_W-1:0] m_cand_rd_slot,
    input                    s_cand_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above the front-facing flag are spare
    input  [ `JRT_REQ_W-1:0] s_cand_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Culling distance of a resumed ray, read while the port is free
    output [`JRT_SLOT_W-1:0] m_cull_slot,
    input                    s_cull_free,
    input  [  `JRT_FP_W-1:0] s_cull,

    // Resume to commit
    output                    m_rsm_valid,
    input                     m_rsm_ready,
    output [ `JRT_SLOT_W-1:0] m_rsm_slot,
    output [             1:0] m_rsm_decision,
    output [            31:0] m_rsm_t,
    output [            31:0] m_rsm_det,
    output [            31:0] m_rsm_u,
    output [            31:0] m_rsm_v,
    output [            31:0] m_rsm_prim,
    output [            31:0] m_rsm_inst,
    output                    m_rsm_front,
    output [            31:0] m_rsm_best_t,
    output [            31:0] m_rsm_best_det,
    output [            31:0] m_rsm_cull,
    output [`JRT_RFLAG_W-1:0] m_rsm_flags,
    output                    m_rsm_last,
    output                    m_rsm_improved,

    // Rays ending without commit
    input [              NUM_END-1:0] s_end_valid,
    input [  NUM_END*`JRT_SLOT_W-1:0] s_end_slot,
    input [NUM_END*`JRT_STATUS_W-1:0] s_end_status,

    // Commit's results
    input                      s_res_valid,
    output                     s_res_ready,
    input  [  `JRT_SLOT_W-1:0] s_res_slot,
    input  [`JRT_STATUS_W-1:0] s_res_status,
    input  [             31:0] s_res_t,
    input  [             31:0] s_res_u,
    input  [             31:0] s_res_v,
    input  [             31:0] s_res_prim,
    input  [             31:0] s_res_inst,
    input                      s_res_front,

    // Result unit
    output                     m_com_valid,
    input                      m_com_ready,
    output [  `JRT_SLOT_W-1:0] m_com_slot,
    output [  `JRT_PORT_W-1:0] m_com_port,
    output [`JRT_STATUS_W-1:0] m_com_status,
    output [   `JRT_TAG_W-1:0] m_com_tag,
    output [   `JRT_CTX_W-1:0] m_com_ctx,
    output [   `JRT_SEQ_W-1:0] m_com_seq,
    output                     m_com_front,
    output [    `JRT_FP_W-1:0] m_com_t,
    output [  `JRT_ID32_W-1:0] m_com_prim,
    output [    `JRT_FP_W-1:0] m_com_u,
    output [    `JRT_FP_W-1:0] m_com_v,
    output [  `JRT_ID32_W-1:0] m_com_inst,

    // Owner fields of the result's slot
    output [`JRT_SLOT_W-1:0] m_ctl_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the owner fields and the park sequence are used
    input  [ `JRT_CTL_W-1:0] s_ctl_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Waiting slots, for the checker
    output [`JRT_NUM_SLOTS-1:0] m_end_pending
);

  localparam SLOT_W = `JRT_SLOT_W;
  localparam STATUS_W = `JRT_STATUS_W;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;

  integer i;

  reg read_busy_reg;
  reg hold_valid_reg;
  reg hold_cull_ok_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [SLOT_W-1:0] hold_slot_reg;
  reg [63:0] hold_best_reg;
  reg [192:0] hold_cand_reg;
  reg [31:0] hold_cull_reg;
  reg favor_rsm_reg;

  // One resume at a time on the HIT read lane, alternating with commit's reads
  wire want_rsm = s_rsm_valid && !s_cand_busy && !read_busy_reg && !hold_valid_reg;
  wire pick_rsm = want_rsm && (!s_job_rd_valid || favor_rsm_reg);
  wire read_take = m_hit_rd_valid && m_hit_rd_ready;
  wire hold_take = m_rsm_valid && m_rsm_ready;

  assign m_hit_rd_valid  = s_job_rd_valid || want_rsm;
  assign m_hit_rd_slot   = pick_rsm ? s_rsm_slot : s_job_rd_slot;
  assign s_job_rd_ready  = read_take && !pick_rsm;
  assign s_rsm_ready     = read_take && pick_rsm;
  assign m_cand_rd_valid = s_rsm_ready;
  assign m_cand_rd_slot  = s_rsm_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg    <= 1'b0;
      hold_valid_reg   <= 1'b0;
      hold_cull_ok_reg <= 1'b0;
      favor_rsm_reg    <= 1'b0;
    end else begin
      read_busy_reg <= s_rsm_ready;
      if (read_take) begin
        favor_rsm_reg <= !pick_rsm;
      end
      if (s_hit_rd_valid && read_busy_reg) begin
        hold_valid_reg   <= 1'b1;
        hold_cull_ok_reg <= 1'b0;
      end else if (hold_take) begin
        hold_valid_reg <= 1'b0;
      end else if (hold_valid_reg && s_cull_free) begin
        hold_cull_ok_reg <= 1'b1;
      end
    end
    if (s_rsm_ready) begin
      read_slot_reg <= s_rsm_slot;
    end
    if (s_hit_rd_valid && read_busy_reg) begin
      hold_slot_reg <= read_slot_reg;
      hold_best_reg <= s_hit_rd_data[63:0];
      hold_cand_reg <= s_cand_rdata[192:0];
    end
    if (!hold_cull_ok_reg) begin
      hold_cull_reg <= s_cull;
    end
  end

  assign m_cull_slot = hold_slot_reg;

  // Resume decision and leaf flags, taken with the read
  reg [1:0] rsm_decision_reg;
  reg rsm_last_reg;
  reg rsm_improved_reg;
  reg rsm_terminate_reg;

  always @(posedge clk) begin
    if (s_rsm_ready) begin
      rsm_decision_reg  <= s_rsm_decision;
      rsm_last_reg      <= s_rsm_last;
      rsm_improved_reg  <= s_rsm_improved;
      rsm_terminate_reg <= s_rsm_terminate;
    end
  end

  assign m_rsm_valid    = hold_valid_reg && hold_cull_ok_reg;
  assign m_rsm_slot     = hold_slot_reg;
  assign m_rsm_decision = rsm_decision_reg;
  assign m_rsm_t        = hold_cand_reg[31:0];
  assign m_rsm_det      = hold_cand_reg[63:32];
  assign m_rsm_u        = hold_cand_reg[95:64];
  assign m_rsm_v        = hold_cand_reg[127:96];
  assign m_rsm_prim     = hold_cand_reg[159:128];
  assign m_rsm_inst     = hold_cand_reg[191:160];
  assign m_rsm_front    = hold_cand_reg[192];
  assign m_rsm_best_t   = hold_best_reg[31:0];
  assign m_rsm_best_det = hold_best_reg[63:32];
  assign m_rsm_cull     = hold_cull_reg;
  assign m_rsm_flags    = {5'b0, rsm_terminate_reg, 2'b0};
  assign m_rsm_last     = rsm_last_reg;
  assign m_rsm_improved = rsm_improved_reg;

  // End queue with the status of each waiting slot
  reg [STATUS_W-1:0] status_reg[0:NUM_SLOTS-1];
  wire end_q_valid;
  wire end_q_ready;
  wire [SLOT_W-1:0] end_q_slot;

  always @(posedge clk) begin
    for (i = 0; i < NUM_END; i = i + 1) begin
      if (s_end_valid[i]) begin
        status_reg[s_end_slot[i*SLOT_W+:SLOT_W]] <= s_end_status[i*STATUS_W+:STATUS_W];
      end
    end
  end

  jrt_slot_queue #(
      .NUM_SET(NUM_END)
  ) u_end_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_set_valid(s_end_valid),
      .s_set_slot (s_end_slot),
      .m_valid    (end_q_valid),
      .m_ready    (end_q_ready),
      .m_slot     (end_q_slot),
      .m_pending  (m_end_pending)
  );

  // Commit and the end queue take turns
  reg  favor_end_reg;
  wire pick_end = end_q_valid && (!s_res_valid || favor_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      favor_end_reg <= 1'b0;
    end else if (m_com_valid && m_com_ready) begin
      favor_end_reg <= !pick_end;
    end
  end

  assign end_q_ready   = pick_end && m_com_ready;
  assign s_res_ready   = !pick_end && m_com_ready;

  assign m_com_valid   = s_res_valid || end_q_valid;
  assign m_com_slot    = pick_end ? end_q_slot : s_res_slot;
  assign m_com_status  = pick_end ? status_reg[end_q_slot] : s_res_status;
  assign m_com_front   = !pick_end && s_res_front;
  assign m_com_t       = pick_end ? 32'h0 : s_res_t;
  assign m_com_prim    = pick_end ? 32'h0 : s_res_prim;
  assign m_com_u       = pick_end ? 32'h0 : s_res_u;
  assign m_com_v       = pick_end ? 32'h0 : s_res_v;
  assign m_com_inst    = pick_end ? 32'h0 : s_res_inst;

  assign m_ctl_rd_slot = m_com_slot;
  assign m_com_port    = s_ctl_rd_data[`JRT_CTL_PORT];
  assign m_com_tag     = s_ctl_rd_data[`JRT_CTL_TAG];
  assign m_com_ctx     = s_ctl_rd_data[`JRT_CTL_CTX];
  assign m_com_seq     = s_ctl_rd_data[`JRT_CTL_SEQ];

endmodule
