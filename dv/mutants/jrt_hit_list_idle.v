// Stand-ins for jrt_hit_list inside jrt_hit_commit, for the consumer proof of
// mutant M68. Both hold the real list as u_core, so their netlists match by name.
`include "jrt_defs.vh"

// The list as it is
module jrt_hit_list_kept (
    input                      clk,
    input                      rst_n,
    input  [              1:0] s_join_valid,
    input  [2*`JRT_SLOT_W-1:0] s_join_slot,
    input  [              1:0] s_join_kind,
    output                     m_valid,
    input                      m_ready,
    output [  `JRT_SLOT_W-1:0] m_slot,
    output                     m_kind
);

  // Left undriven on this side too, so both sides get the same free inputs
  (* keep *) wire [`JRT_SLOT_W-1:0] idle_slot;
  (* keep *) wire                   idle_kind;

  jrt_hit_list u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid(s_join_valid),
      .s_join_slot (s_join_slot),
      .s_join_kind (s_join_kind),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_slot      (m_slot),
      .m_kind      (m_kind)
  );

endmodule

// The list with any head at all while it is empty
module jrt_hit_list_idle (
    input                      clk,
    input                      rst_n,
    input  [              1:0] s_join_valid,
    input  [2*`JRT_SLOT_W-1:0] s_join_slot,
    input  [              1:0] s_join_kind,
    output                     m_valid,
    input                      m_ready,
    output [  `JRT_SLOT_W-1:0] m_slot,
    output                     m_kind
);

  // Undriven, and made free inputs by the proof script
  (* keep *) wire [`JRT_SLOT_W-1:0] idle_slot;
  (* keep *) wire                   idle_kind;

  wire [`JRT_SLOT_W-1:0] head_slot;
  wire                   head_kind;

  jrt_hit_list u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_join_valid(s_join_valid),
      .s_join_slot (s_join_slot),
      .s_join_kind (s_join_kind),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_slot      (head_slot),
      .m_kind      (head_kind)
  );

  assign m_slot = m_valid ? head_slot : idle_slot;
  assign m_kind = m_valid ? head_kind : idle_kind;

endmodule
