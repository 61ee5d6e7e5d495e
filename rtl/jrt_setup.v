// Ray setup. A ray takes a free entry, where its direction is flushed and its
// axes are chosen, then its three reciprocals go to the divider pool one per
// cycle. Quotients return out of order into the entry, and a complete entry
// forms the shear constants with two multiplies and leaves in order of
// completion, so several rays overlap and the divider never waits on setup.
`include "jrt_defs.vh"

module jrt_setup #(
    parameter TAG_W   = 9,
    parameter ENTRIES = 8,
    parameter ENTRY_W = 3
) (
    input clk,
    input rst_n,

    // Ray in (origin, direction)
    input              s_valid,
    output             s_ready,
    input  [TAG_W-1:0] s_tag,
    input  [     95:0] s_org,
    input  [     95:0] s_dir,

    // Divider pool, setup requester
    output                      m_div_valid,
    input                       m_div_ready,
    output [              31:0] m_div_a,
    output [              31:0] m_div_b,
    output [`JRT_DIV_TAG_W-1:0] m_div_tag,
    input                       s_div_valid,
    input  [              31:0] s_div_q,
    input  [`JRT_DIV_TAG_W-1:0] s_div_tag,

    // Records out
    output             m_valid,
    input              m_ready,
    output [TAG_W-1:0] m_tag,
    output [     95:0] m_org,
    output [     95:0] m_dir,
    output [     95:0] m_inv,
    output [      5:0] m_axes,
    output [     95:0] m_shear
);

  localparam MUL_LATENCY = 2;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam VEC_W = `JRT_VEC_W;
  localparam AXES_W = 6;

  // Output record: shear constants, axes, reciprocals, direction, origin, tag
  localparam OUT_AXES = VEC_W;
  localparam OUT_INV = OUT_AXES + AXES_W;
  localparam OUT_DIR = OUT_INV + VEC_W;
  localparam OUT_ORG = OUT_DIR + VEC_W;
  localparam OUT_TAG = OUT_ORG + VEC_W;
  localparam RECORD_W = OUT_TAG + TAG_W;
  localparam ENTRY_CNT_W = ENTRY_W + 1;

  // Entry storage
  reg  [    ENTRIES-1:0] busy_reg;
  reg  [    ENTRIES-1:0] busy_next;
  reg  [      TAG_W-1:0] tag_mem          [    0:ENTRIES-1];
  reg  [           95:0] org_mem          [    0:ENTRIES-1];
  reg  [           95:0] dir_mem          [    0:ENTRIES-1];
  reg  [            5:0] axes_mem         [    0:ENTRIES-1];
  reg  [           95:0] inv_mem          [    0:ENTRIES-1];
  reg  [            1:0] got_reg          [    0:ENTRIES-1];

  // Input register stage
  reg                    in_valid_reg;
  reg  [      TAG_W-1:0] in_tag_reg;
  reg  [           95:0] in_org_reg;
  reg  [           95:0] in_dir_reg;
  reg  [    ENTRY_W-1:0] in_entry_reg;

  // Multiply stage
  reg  [MUL_LATENCY-1:0] mul_valid_reg;
  reg  [      TAG_W-1:0] mul_tag_reg      [0:MUL_LATENCY-1];
  reg  [           95:0] mul_org_reg      [0:MUL_LATENCY-1];
  reg  [           95:0] mul_dir_reg      [0:MUL_LATENCY-1];
  reg  [           95:0] mul_inv_reg      [0:MUL_LATENCY-1];
  reg  [            5:0] mul_axes_reg     [0:MUL_LATENCY-1];
  reg  [           31:0] mul_sz_reg       [0:MUL_LATENCY-1];

  // Divide issue
  reg  [            1:0] issue_axis_reg;

  wire [    ENTRY_W-1:0] free_entry;
  wire                   free_found;
  wire                   accept;
  wire [           95:0] flushed_dir;
  wire [            5:0] chosen_axes;

  wire                   issue_fifo_valid;
  wire [    ENTRY_W-1:0] issue_entry;
  wire                   issue_fifo_ready;
  wire                   issue_fire;
  wire                   issue_last;

  wire                   div_return;
  wire [    ENTRY_W-1:0] return_entry;
  wire [            1:0] return_axis;
  wire                   entry_complete;

  wire                   done_fifo_valid;
  wire [    ENTRY_W-1:0] done_entry;
  wire                   done_fifo_ready;
  wire                   mul_start;
  wire                   out_fifo_ready;

  wire [OUT_COUNT_W-1:0] out_count;
  wire                   out_push_ready;
  wire [           31:0] sx_value;
  wire [           31:0] sy_value;
  wire [   RECORD_W-1:0] out_record;
  wire [   RECORD_W-1:0] out_head;
  wire [OUT_COUNT_W-1:0] in_flight_muls;
  wire [ENTRY_CNT_W-1:0] issue_count;
  wire [ENTRY_CNT_W-1:0] done_count;

  // Free entry search
  jrt_setup_pick #(
      .WIDTH  (ENTRIES),
      .INDEX_W(ENTRY_W)
  ) u_free_pick (
      .s_request(~busy_reg),
      .m_index  (free_entry),
      .m_found  (free_found)
  );

  assign s_ready = free_found & rst_n;
  assign accept  = s_valid & s_ready;

  // Flush and axes
  jrt_setup_axes u_axes (
      .s_dir (in_dir_reg),
      .m_dir (flushed_dir),
      .m_axes(chosen_axes)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_tag_reg   <= s_tag;
      in_org_reg   <= s_org;
      in_dir_reg   <= s_dir;
      in_entry_reg <= free_entry;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      tag_mem[in_entry_reg]  <= in_tag_reg;
      org_mem[in_entry_reg]  <= in_org_reg;
      dir_mem[in_entry_reg]  <= flushed_dir;
      axes_mem[in_entry_reg] <= chosen_axes;
    end
  end

  // Entries waiting to send their divides, in arrival order
  jrt_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (ENTRIES),
      .PTR_W  (ENTRY_W),
      .COUNT_W(ENTRY_CNT_W)
  ) u_issue_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(in_valid_reg),
      .s_ready(issue_fifo_ready),
      .s_data (in_entry_reg),
      .m_valid(issue_fifo_valid),
      .m_ready(issue_last),
      .m_data (issue_entry),
      .m_count(issue_count)
  );

  assign m_div_valid = issue_fifo_valid;
  assign m_div_a     = `JRT_FP_ONE;
  assign m_div_b     = dir_mem[issue_entry][32*issue_axis_reg+:32];
  assign m_div_tag   = {{(`JRT_DIV_TAG_W - ENTRY_W - 2) {1'b0}}, issue_entry, issue_axis_reg};
  assign issue_fire  = m_div_valid & m_div_ready;
  assign issue_last  = issue_fire & (issue_axis_reg == 2'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_axis_reg <= 2'd0;
    end else if (issue_last) begin
      issue_axis_reg <= 2'd0;
    end else if (issue_fire) begin
      issue_axis_reg <= issue_axis_reg + 2'd1;
    end
  end

  // Quotients return out of order
  assign div_return     = s_div_valid;
  assign return_entry   = s_div_tag[ENTRY_W+1:2];
  assign return_axis    = s_div_tag[1:0];
  assign entry_complete = div_return & (got_reg[return_entry] == 2'd2);

  always @(posedge clk) begin
    if (div_return) begin
      inv_mem[return_entry][32*return_axis+:32] <= s_div_q;
    end
  end

  integer entry_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        got_reg[entry_index] <= 2'd0;
      end
    end else begin
      if (in_valid_reg) begin
        got_reg[in_entry_reg] <= 2'd0;
      end
      if (div_return) begin
        got_reg[return_entry] <= got_reg[return_entry] + 2'd1;
      end
    end
  end

  // Complete entries, in order of completion
  jrt_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (ENTRIES),
      .PTR_W  (ENTRY_W),
      .COUNT_W(ENTRY_CNT_W)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_complete),
      .s_ready(done_fifo_ready),
      .s_data (return_entry),
      .m_valid(done_fifo_valid),
      .m_ready(mul_start),
      .m_data (done_entry),
      .m_count(done_count)
  );

  // Room in the output queue for every multiply already started
  assign in_flight_muls = {{(OUT_COUNT_W - 1) {1'b0}}, mul_valid_reg[0]} +
      {{(OUT_COUNT_W - 1) {1'b0}}, mul_valid_reg[1]};
  assign out_push_ready = (out_count + in_flight_muls) < OUT_DEPTH[OUT_COUNT_W-1:0];
  assign mul_start = done_fifo_valid & out_push_ready;

  always @(*) begin
    busy_next = busy_reg;
    if (accept) begin
      busy_next[free_entry] = 1'b1;
    end
    if (mul_start) begin
      busy_next[done_entry] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= {ENTRIES{1'b0}};
      mul_valid_reg <= {MUL_LATENCY{1'b0}};
    end else begin
      busy_reg      <= busy_next;
      mul_valid_reg <= {mul_valid_reg[MUL_LATENCY-2:0], mul_start};
    end
  end

  // Shear constants
  wire [ 1:0] done_kx = axes_mem[done_entry][1:0];
  wire [ 1:0] done_ky = axes_mem[done_entry][3:2];
  wire [ 1:0] done_kz = axes_mem[done_entry][5:4];
  wire [31:0] done_sz = inv_mem[done_entry][32*done_kz+:32];

  jrt_fp_mul u_mul_sx (
      .clk (clk),
      .s_a (dir_mem[done_entry][32*done_kx+:32]),
      .s_b (done_sz),
      .s_rm(`JRT_RM_RNE),
      .m_y (sx_value)
  );

  jrt_fp_mul u_mul_sy (
      .clk (clk),
      .s_a (dir_mem[done_entry][32*done_ky+:32]),
      .s_b (done_sz),
      .s_rm(`JRT_RM_RNE),
      .m_y (sy_value)
  );

  integer stage;
  always @(posedge clk) begin
    mul_tag_reg[0]  <= tag_mem[done_entry];
    mul_org_reg[0]  <= org_mem[done_entry];
    mul_dir_reg[0]  <= dir_mem[done_entry];
    mul_inv_reg[0]  <= inv_mem[done_entry];
    mul_axes_reg[0] <= axes_mem[done_entry];
    mul_sz_reg[0]   <= done_sz;
    for (stage = 1; stage < MUL_LATENCY; stage = stage + 1) begin
      mul_tag_reg[stage]  <= mul_tag_reg[stage-1];
      mul_org_reg[stage]  <= mul_org_reg[stage-1];
      mul_dir_reg[stage]  <= mul_dir_reg[stage-1];
      mul_inv_reg[stage]  <= mul_inv_reg[stage-1];
      mul_axes_reg[stage] <= mul_axes_reg[stage-1];
      mul_sz_reg[stage]   <= mul_sz_reg[stage-1];
    end
  end

  // Output queue
  assign out_record = {
    mul_tag_reg[MUL_LATENCY-1],
    mul_org_reg[MUL_LATENCY-1],
    mul_dir_reg[MUL_LATENCY-1],
    mul_inv_reg[MUL_LATENCY-1],
    mul_axes_reg[MUL_LATENCY-1],
    mul_sz_reg[MUL_LATENCY-1],
    sy_value,
    sx_value
  };

  jrt_fifo #(
      .WIDTH  (RECORD_W),
      .DEPTH  (OUT_DEPTH),
      .PTR_W  (2),
      .COUNT_W(OUT_COUNT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mul_valid_reg[MUL_LATENCY-1]),
      .s_ready(out_fifo_ready),
      .s_data (out_record),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_head),
      .m_count(out_count)
  );

  assign m_shear = out_head[VEC_W-1:0];
  assign m_axes  = out_head[OUT_AXES+:AXES_W];
  assign m_inv   = out_head[OUT_INV+:VEC_W];
  assign m_dir   = out_head[OUT_DIR+:VEC_W];
  assign m_org   = out_head[OUT_ORG+:VEC_W];
  assign m_tag   = out_head[OUT_TAG+:TAG_W];

  // Status bits that only the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = &{1'b0, issue_fifo_ready, done_fifo_ready, out_fifo_ready, issue_count, done_count,
                         s_div_tag[`JRT_DIV_TAG_W-1:ENTRY_W+2]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
