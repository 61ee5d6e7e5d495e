// Per-ray traversal stack, eight entries per slot in eight RAM banks. Entry i
// of a slot's stack sits in bank i mod 8 at the slot's address, so a push of up
// to three entries writes three banks and a pop reads all eight at once. The pop
// drops every entry above the culling distance in the same step and returns the
// topmost one left, and reports when it crossed the slot's instance boundary.
`include "jrt_defs.vh"

module jrt_stack (
    input clk,
    input rst_n,

    // Slot allocation, empties the stack
    input                   s_init_valid,
    input [`JRT_SLOT_W-1:0] s_init_slot,

    // Push, entry 0 deepest
    input                           s_push_valid,
    input  [       `JRT_SLOT_W-1:0] s_push_slot,
    input  [                   1:0] s_push_count,
    input  [3*`JRT_STK_ENTRY_W-1:0] s_push_entries,
    output                          m_push_overflow,

    // Instance boundary at the current depth
    input                   s_mark_valid,
    input [`JRT_SLOT_W-1:0] s_mark_slot,

    // Pop with culling
    input                   s_pop_valid,
    input [`JRT_SLOT_W-1:0] s_pop_slot,
    input [  `JRT_FP_W-1:0] s_pop_cull,

    // Pop result, two cycles after the request
    output                        m_pop_valid,
    output [     `JRT_SLOT_W-1:0] m_pop_slot,
    output                        m_pop_found,
    output [`JRT_STK_ENTRY_W-1:0] m_pop_entry,
    output                        m_pop_to_world
);

  localparam NUM_SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam RING = `JRT_STACK_RING;
  localparam BANK_W = 3;
  localparam DEPTH_W = 4;
  localparam ENTRY_W = `JRT_STK_ENTRY_W;
  localparam FP_W = `JRT_FP_W;

  integer i;

  // Per-slot depth and instance boundary
  reg [DEPTH_W-1:0] depth_reg[0:NUM_SLOTS-1];
  reg [DEPTH_W-1:0] boundary_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] boundary_active_reg;

  // Push
  // With no spill the ring holds the whole stack, so a push past eight
  // entries is refused and the ray ends with STACK_OVERFLOW.
  wire [DEPTH_W-1:0] push_depth = depth_reg[s_push_slot];
  wire [DEPTH_W-1:0] push_new_depth = push_depth + {{(DEPTH_W - 2) {1'b0}}, s_push_count};
  wire push_overflow = push_new_depth > RING[DEPTH_W-1:0];
  wire push_ok = s_push_valid & ~push_overflow;

  assign m_push_overflow = s_push_valid & push_overflow;

  // Bank writes
  reg [RING-1:0] bank_we;
  reg [ENTRY_W-1:0] bank_wdata[0:RING-1];
  reg [BANK_W-1:0] bank_offset;

  always @(*) begin
    for (i = 0; i < RING; i = i + 1) begin
      bank_offset = i[BANK_W-1:0] - push_depth[BANK_W-1:0];
      bank_we[i]  = push_ok & ({1'b0, bank_offset} < {2'b0, s_push_count});
      case (bank_offset)
        3'd0:    bank_wdata[i] = s_push_entries[0+:ENTRY_W];
        3'd1:    bank_wdata[i] = s_push_entries[ENTRY_W+:ENTRY_W];
        default: bank_wdata[i] = s_push_entries[2*ENTRY_W+:ENTRY_W];
      endcase
    end
  end

  // Banks
  wire [ENTRY_W-1:0] bank_rdata[0:RING-1];

  genvar g;
  generate
    for (g = 0; g < RING; g = g + 1) begin : g_bank
      jrt_ram_1r1w #(
          .DEPTH (NUM_SLOTS),
          .WIDTH (ENTRY_W),
          .ADDR_W(SLOT_W)
      ) u_bank (
          .clk    (clk),
          .s_we   (bank_we[g]),
          .s_waddr(s_push_slot),
          .s_wdata(bank_wdata[g]),
          .s_re   (s_pop_valid),
          .s_raddr(s_pop_slot),
          .m_rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Pop, stage 1: slot state beside the bank read
  reg               read_valid_reg;
  reg [ SLOT_W-1:0] read_slot_reg;
  reg [   FP_W-1:0] read_cull_reg;
  reg [DEPTH_W-1:0] read_depth_reg;
  reg [DEPTH_W-1:0] read_boundary_reg;
  reg               read_boundary_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_pop_valid;
    end
  end

  always @(posedge clk) begin
    if (s_pop_valid) begin
      read_slot_reg            <= s_pop_slot;
      read_cull_reg            <= s_pop_cull;
      read_depth_reg           <= depth_reg[s_pop_slot];
      read_boundary_reg        <= boundary_reg[s_pop_slot];
      read_boundary_active_reg <= boundary_active_reg[s_pop_slot];
    end
  end

  // Pop, stage 2: cull every entry and take the topmost one kept
  // An entry is dropped only when its distance is above the culling distance,
  // so a NaN on either side keeps it.
  wire [RING-1:0] beyond;
  reg  [RING-1:0] keep;

  generate
    for (g = 0; g < RING; g = g + 1) begin : g_cull
      wire [FP_W-1:0] distance = {bank_rdata[g][`JRT_STK_DIST], {(FP_W - `JRT_STK_DIST_W) {1'b0}}};
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the ordered less-than is used
      jrt_fp_cmp u_cmp (
          .s_a        (read_cull_reg),
          .s_b        (distance),
          .m_lt       (beyond[g]),
          .m_eq       (),
          .m_le       (),
          .m_unordered()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < RING; i = i + 1) begin
      keep[i] = (i[DEPTH_W-1:0] < read_depth_reg) & ~beyond[i];
    end
  end

  // Topmost kept entry
  reg [BANK_W-1:0] top_index;
  reg top_found;

  always @(*) begin
    top_found = 1'b0;
    top_index = {BANK_W{1'b0}};
    for (i = 0; i < RING; i = i + 1) begin
      if (keep[i]) begin
        top_found = 1'b1;
        top_index = i[BANK_W-1:0];
      end
    end
  end

  wire [DEPTH_W-1:0] pop_new_depth = top_found ? {1'b0, top_index} : {DEPTH_W{1'b0}};
  wire pop_to_world = read_boundary_active_reg &
      (~top_found | ({1'b0, top_index} < read_boundary_reg));

  // Pop result
  reg result_valid_reg;
  reg [SLOT_W-1:0] result_slot_reg;
  reg result_found_reg;
  reg [ENTRY_W-1:0] result_entry_reg;
  reg result_to_world_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      result_slot_reg     <= read_slot_reg;
      result_found_reg    <= top_found;
      result_entry_reg    <= bank_rdata[top_index];
      result_to_world_reg <= pop_to_world;
    end
  end

  assign m_pop_valid    = result_valid_reg;
  assign m_pop_slot     = result_slot_reg;
  assign m_pop_found    = result_found_reg;
  assign m_pop_entry    = result_entry_reg;
  assign m_pop_to_world = result_to_world_reg;

  // Slot state updates
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        depth_reg[i]    <= {DEPTH_W{1'b0}};
        boundary_reg[i] <= {DEPTH_W{1'b0}};
      end
      boundary_active_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (push_ok) begin
        depth_reg[s_push_slot] <= push_new_depth;
      end
      if (read_valid_reg) begin
        depth_reg[read_slot_reg] <= pop_new_depth;
        if (pop_to_world) begin
          boundary_active_reg[read_slot_reg] <= 1'b0;
        end
      end
      if (s_mark_valid) begin
        boundary_reg[s_mark_slot]        <= depth_reg[s_mark_slot];
        boundary_active_reg[s_mark_slot] <= 1'b1;
      end
      if (s_init_valid) begin
        depth_reg[s_init_slot]           <= {DEPTH_W{1'b0}};
        boundary_active_reg[s_init_slot] <= 1'b0;
      end
    end
  end

endmodule
