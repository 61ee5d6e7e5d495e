// Two copies of jrt_leaf_pick, the design's (gold) and the mutant's (gate), on
// the same inputs from a reset onwards, for the proof of mutant M80
`include "jrt_defs.vh"

module jrt_leaf_pick_miter (
    input                                  clk,
    input                                  rst_n,
    input  [`JRT_NUM_CTX*`JRT_WEIGHT_W-1:0] s_weight,
    input  [            `JRT_ESC_AGE_W-1:0] s_esc_age,
    input                                  s_pick_valid,
    input  [               `JRT_SLOT_W-1:0] s_pick_slot,
    input  [                          10:0] s_pick_age,
    input                                  s_oldest_valid,
    input  [                          10:0] s_oldest_age,
    input                                  s_reissue_valid,
    input  [               `JRT_SLOT_W-1:0] s_reissue_slot,
    input                                  s_hold_valid,
    input  [               `JRT_SLOT_W-1:0] s_hold_slot,
    input  [                `JRT_CTX_W-1:0] s_hold_ctx,
    input                                  s_room,
    input                                  s_inst_room
);

  localparam AGE_W = 11;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam NUM_SLOTS = `JRT_NUM_SLOTS;

  wire              gold_pick_ready, gate_pick_ready;
  wire              gold_hold_any, gate_hold_any;
  wire              gold_valid, gate_valid;
  wire [SLOT_W-1:0] gold_slot, gate_slot;
  wire              gold_reissue, gate_reissue;
  wire              gold_hold, gate_hold;
  wire              gold_escalated, gate_escalated;
  wire [ AGE_W-1:0] gold_age, gate_age;

  jrt_leaf_pick u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_weight         (s_weight),
      .s_esc_age        (s_esc_age),
      .s_pick_valid     (s_pick_valid),
      .s_pick_ready     (gold_pick_ready),
      .s_pick_slot      (s_pick_slot),
      .s_pick_age       (s_pick_age),
      .s_oldest_valid   (s_oldest_valid),
      .s_oldest_age     (s_oldest_age),
      .s_reissue_valid  (s_reissue_valid),
      .s_reissue_slot   (s_reissue_slot),
      .s_hold_valid     (s_hold_valid),
      .s_hold_slot      (s_hold_slot),
      .s_hold_ctx       (s_hold_ctx),
      .m_hold_any       (gold_hold_any),
      .s_room           (s_room),
      .s_inst_room      (s_inst_room),
      .m_issue_valid    (gold_valid),
      .m_issue_slot     (gold_slot),
      .m_issue_reissue  (gold_reissue),
      .m_issue_hold     (gold_hold),
      .m_issue_escalated(gold_escalated),
      .m_issue_age      (gold_age)
  );

  jrt_leaf_pick_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_weight         (s_weight),
      .s_esc_age        (s_esc_age),
      .s_pick_valid     (s_pick_valid),
      .s_pick_ready     (gate_pick_ready),
      .s_pick_slot      (s_pick_slot),
      .s_pick_age       (s_pick_age),
      .s_oldest_valid   (s_oldest_valid),
      .s_oldest_age     (s_oldest_age),
      .s_reissue_valid  (s_reissue_valid),
      .s_reissue_slot   (s_reissue_slot),
      .s_hold_valid     (s_hold_valid),
      .s_hold_slot      (s_hold_slot),
      .s_hold_ctx       (s_hold_ctx),
      .m_hold_any       (gate_hold_any),
      .s_room           (s_room),
      .s_inst_room      (s_inst_room),
      .m_issue_valid    (gate_valid),
      .m_issue_slot     (gate_slot),
      .m_issue_reissue  (gate_reissue),
      .m_issue_hold     (gate_hold),
      .m_issue_escalated(gate_escalated),
      .m_issue_age      (gate_age)
  );

  // Reset in the first cycle, then every output the same
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) begin
      assert (gold_pick_ready == gate_pick_ready);
      assert (gold_hold_any == gate_hold_any);
      assert (gold_valid == gate_valid);
      assert (gold_slot == gate_slot);
      assert (gold_reissue == gate_reissue);
      assert (gold_hold == gate_hold);
      assert (gold_escalated == gate_escalated);
      assert (gold_age == gate_age);
    end
  end

  // The cut-out hold lists and scheduler see the same inputs in both copies
  always @(*) begin
    if (!first_cycle) begin
      assert (u_gate.hold_take == u_gold.hold_take);
    end
  end

  // The queue RAM of both copies is cut out by the proof script and replaced by
  // one RAM that holds the gold copy's words. The gate copy reads them with
  // the stamp one lower, which is what its own RAM would hold, because the
  // miter asserts that it writes the same words with the stamp one lower and
  // reads only words written since the reset.
  function automatic [SLOT_W+AGE_W-1:0] behind;
    input [SLOT_W+AGE_W-1:0] entry;
    begin
      behind = {entry[SLOT_W+:AGE_W] - 1'b1, entry[SLOT_W-1:0]};
    end
  endfunction

  reg [SLOT_W+AGE_W-1:0] queue_reg[0:NUM_SLOTS-1];
  reg [SLOT_W+AGE_W-1:0] queue_rdata;
  wire [SLOT_W+AGE_W-1:0] gate_rdata = behind(queue_rdata);

  // One word of the RAM, any one, is watched for a write since the reset. The
  // register has no reset and keeps its start value, so the proof holds for
  // every word.
  reg [SLOT_W-1:0] watched_reg;
  reg written_reg;

  always @(posedge clk) begin
    watched_reg <= watched_reg;
  end

  always @(posedge clk) begin
    if (u_gold.reissue_read) begin
      queue_rdata <= queue_reg[u_gold.reissue_rd_ptr_reg];
    end
    if (u_gold.reissue_store) begin
      queue_reg[u_gold.reissue_wr_ptr_reg] <= u_gold.reissue_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 1'b0;
    end else if (u_gold.reissue_store && u_gold.reissue_wr_ptr_reg == watched_reg) begin
      written_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!first_cycle) begin
      assert (u_gate.reissue_store == u_gold.reissue_store);
      assert (u_gate.reissue_read == u_gold.reissue_read);
      if (u_gold.reissue_store) begin
        assert (u_gate.reissue_entry == behind(u_gold.reissue_entry));
      end
      if (u_gold.reissue_read && u_gold.reissue_rd_ptr_reg == watched_reg) begin
        assert (written_reg);
      end
    end
  end

  // Invariants for the induction. The gate copy's timestamp runs one behind,
  // and so does the head register while it holds the head. Every word between
  // the read and write pointers has been written since the reset.
  wire [SLOT_W-1:0] read_ptr = u_gold.reissue_rd_ptr_reg;
  wire [SLOT_W:0] stored = u_gold.reissue_stored_reg;

  always @(*) begin
    if (!first_cycle) begin
      assert (u_gate.now_reg == u_gold.now_reg - 1'b1);
      assert (u_gate.reissue_wr_ptr_reg == u_gold.reissue_wr_ptr_reg);
      assert (u_gate.reissue_rd_ptr_reg == read_ptr);
      assert (u_gate.reissue_stored_reg == stored);
      assert (u_gate.reissue_read_reg == u_gold.reissue_read_reg);
      assert (u_gate.reissue_held_reg == u_gold.reissue_held_reg);
      assert (u_gate.last_path_reg == u_gold.last_path_reg);
      assert (u_gold.reissue_wr_ptr_reg == read_ptr + stored[SLOT_W-1:0]);
      if (u_gold.reissue_held_reg) begin
        assert (u_gate.reissue_held_entry_reg == behind(u_gold.reissue_held_entry_reg));
      end
    end
  end

  wire [SLOT_W:0] distance = {1'b0, watched_reg - read_ptr};

  always @(*) begin
    if (!first_cycle && distance < stored) begin
      assert (written_reg);
    end
  end

endmodule
