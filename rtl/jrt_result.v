// Result ports. Commit records are linked onto per-port lists in a record array
// (two entries per slot, for an ANYHIT record and the final result), so a
// backed-up port holds up neither commit nor other ports. One list head per
// cycle moves to its two-entry port queue, and the refusals from intake have a
// queue of their own per port. A final result frees its slot once it is queued
// and the slot has no spill write outstanding.
`include "jrt_defs.vh"

module jrt_result (
    input clk,
    input rst_n,
    // !rst_n for the port gates alone, ahead of the reset tree to the flops
    input port_hold,

    // Result ports
    output [           `JRT_NUM_PORTS-1:0] m_res_valid,
    input  [           `JRT_NUM_PORTS-1:0] m_res_ready,
    output [           `JRT_NUM_PORTS-1:0] m_res_last,
    output [`JRT_NUM_PORTS*`JRT_RES_W-1:0] m_res_data,

    // Records from hit commit
    input                      s_com_valid,
    output                     s_com_ready,
    input  [  `JRT_SLOT_W-1:0] s_com_slot,
    input  [  `JRT_PORT_W-1:0] s_com_port,
    input  [`JRT_STATUS_W-1:0] s_com_status,
    input  [   `JRT_TAG_W-1:0] s_com_tag,
    input  [   `JRT_CTX_W-1:0] s_com_ctx,
    input  [   `JRT_SEQ_W-1:0] s_com_seq,
    input                      s_com_front,
    input  [    `JRT_FP_W-1:0] s_com_t,
    input  [  `JRT_ID32_W-1:0] s_com_prim,
    input  [    `JRT_FP_W-1:0] s_com_u,
    input  [    `JRT_FP_W-1:0] s_com_v,
    input  [  `JRT_ID32_W-1:0] s_com_inst,

    // Immediate results from intake, one lane per port
    input  [              `JRT_NUM_PORTS-1:0] s_imm_valid,
    input  [`JRT_NUM_PORTS*`JRT_STATUS_W-1:0] s_imm_status,
    input  [   `JRT_NUM_PORTS*`JRT_TAG_W-1:0] s_imm_tag,
    input  [   `JRT_NUM_PORTS*`JRT_CTX_W-1:0] s_imm_ctx,
    output [              `JRT_NUM_PORTS-1:0] res_room,

    // Slot release
    input  [`JRT_NUM_SLOTS-1:0] spill_busy,
    output                      m_free_valid,
    output [   `JRT_SLOT_W-1:0] m_free_slot,

    // One pulse per final result of an admitted ray
    output [`JRT_NUM_CTX-1:0] rays_done
);

  localparam PORTS = `JRT_NUM_PORTS;
  localparam SLOTS = `JRT_NUM_SLOTS;
  localparam SLOT_W = `JRT_SLOT_W;
  localparam ENTRY_W = SLOT_W + 1;
  localparam ENTRIES = 2 * SLOTS;
  localparam LIST_W = ENTRY_W + 1;
  localparam REC_W = 2 * `JRT_RES_W;
  localparam IMM_W = `JRT_TAG_W + `JRT_STATUS_W + `JRT_CTX_W;
  localparam IMM_DEPTH = 8;
  localparam IMM_SLACK = 4;
  localparam LIST_LIMIT = 8;
  localparam MAIN_DEPTH = 2;

  // Stored record fields
  localparam F_TAG = 0;
  localparam F_STATUS = F_TAG + `JRT_TAG_W;
  localparam F_CTX = F_STATUS + `JRT_STATUS_W;
  localparam F_FRONT = F_CTX + `JRT_CTX_W;
  localparam F_SEQ = F_FRONT + 1;
  localparam F_T = F_SEQ + `JRT_SEQ_W;
  localparam F_PRIM = F_T + `JRT_FP_W;
  localparam F_U = F_PRIM + `JRT_ID32_W;
  localparam F_V = F_U + `JRT_FP_W;
  localparam F_INST = F_V + `JRT_FP_W;
  localparam STORE_W = F_INST + `JRT_ID32_W;

  integer p;

  reg alive_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alive_reg <= 1'b0;
    end else begin
      alive_reg <= 1'b1;
    end
  end

  // Record array
  wire take = s_com_valid & s_com_ready;
  wire [STORE_W-1:0] store_word = {
    s_com_inst,
    s_com_v,
    s_com_u,
    s_com_prim,
    s_com_t,
    s_com_seq,
    s_com_front,
    s_com_ctx,
    s_com_status,
    s_com_tag
  };
  reg pop_valid;
  reg [ENTRY_W-1:0] pop_entry;
  wire [STORE_W-1:0] read_word;

  wire com_anyhit = s_com_status == `JRT_ST_ANYHIT;
  wire [ENTRY_W-1:0] com_entry = {!com_anyhit, s_com_slot};

  // A second ANYHIT record of a slot can only follow a resume that guessed a
  // handle not yet delivered. While the first record is still listed, the new
  // one replaces it in place, so no core can pile up records or stall commit.
  // In the cycle in which that entry is popped, the first record leaves and
  // the new one is appended instead. Commit is never held back, so no input
  // reaches s_com_ready.
  reg [SLOTS-1:0] anyhit_listed_reg;
  wire replace = com_anyhit & anyhit_listed_reg[s_com_slot] & !(pop_valid & (pop_entry == com_entry));
  wire append = take & !replace;

  assign s_com_ready = alive_reg & rst_n;

  // A record is registered before the macro is written, because the port's
  // input budget leaves too little of the cycle for the macro's data setup. A
  // pop of the entry being written reads the register instead.
  reg record_we_reg;
  reg [ENTRY_W-1:0] record_entry_reg;
  reg [STORE_W-1:0] record_word_reg;
  reg bypass_reg;
  reg [STORE_W-1:0] bypass_word_reg;
  wire [STORE_W-1:0] stored_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_we_reg <= 1'b0;
      bypass_reg    <= 1'b0;
    end else begin
      record_we_reg <= take;
      bypass_reg    <= pop_valid && record_we_reg && pop_entry == record_entry_reg;
    end
    if (take) begin
      record_entry_reg <= com_entry;
      record_word_reg  <= store_word;
    end
    bypass_word_reg <= record_word_reg;
  end

  jrt_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (STORE_W),
      .ADDR_W(ENTRY_W)
  ) u_records (
      .clk    (clk),
      .s_we   (record_we_reg),
      .s_waddr(record_entry_reg),
      .s_wdata(record_word_reg),
      .s_re   (pop_valid),
      .s_raddr(pop_entry),
      .m_rdata(stored_word)
  );

  assign read_word = bypass_reg ? bypass_word_reg : stored_word;

  // Port lists, linked through one array by entry
  reg  [    ENTRY_W-1:0] link_reg       [0:ENTRIES-1];
  reg  [    ENTRY_W-1:0] head_reg       [  0:PORTS-1];
  reg  [    ENTRY_W-1:0] tail_reg       [  0:PORTS-1];
  reg  [     LIST_W-1:0] count_reg      [  0:PORTS-1];

  // Port queues
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is reserved before a record is read or a decision is made, so only the checker looks
  wire [      PORTS-1:0] main_ready;
  wire [      PORTS-1:0] imm_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      PORTS-1:0] main_valid;
  wire [PORTS*REC_W-1:0] main_data;
  wire [    PORTS*2-1:0] main_count;
  wire [      PORTS-1:0] imm_valid;
  wire [PORTS*IMM_W-1:0] imm_data;
  wire [    PORTS*4-1:0] imm_count;
  reg  [      PORTS-1:0] main_take;
  reg  [      PORTS-1:0] imm_take;

  reg                    read_valid_reg;
  reg  [`JRT_PORT_W-1:0] read_port_reg;
  reg  [     SLOT_W-1:0] read_slot_reg;

  // List pop, round-robin over ports whose queue has room for one more record
  reg  [`JRT_PORT_W-1:0] pop_rr_reg;
  reg  [`JRT_PORT_W-1:0] pop_port;
  reg  [`JRT_PORT_W-1:0] candidate;
  reg  [      PORTS-1:0] pop_ok;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      pop_ok[p] = (count_reg[p] != {LIST_W{1'b0}}) &&
                  ({1'b0, main_count[2*p+:2]} + {2'd0, read_valid_reg && read_port_reg == p[`JRT_PORT_W-1:0]} < MAIN_DEPTH);
    end
    pop_valid = 1'b0;
    pop_port  = pop_rr_reg;
    for (p = PORTS; p >= 1; p = p - 1) begin
      candidate = pop_rr_reg + p[`JRT_PORT_W-1:0];
      if (pop_ok[candidate]) begin
        pop_valid = 1'b1;
        pop_port  = candidate;
      end
    end
    pop_entry = head_reg[pop_port];
  end

  // List counts
  always @(posedge clk) begin
    if (!rst_n) begin
      pop_rr_reg <= {`JRT_PORT_W{1'b0}};
      for (p = 0; p < PORTS; p = p + 1) begin
        count_reg[p] <= {LIST_W{1'b0}};
      end
    end else begin
      if (pop_valid) begin
        pop_rr_reg <= pop_port;
      end
      for (p = 0; p < PORTS; p = p + 1) begin
        count_reg[p] <= count_reg[p] + {{(LIST_W - 1) {1'b0}}, append && s_com_port == p[`JRT_PORT_W-1:0]} -
                        {{(LIST_W - 1) {1'b0}}, pop_valid && pop_port == p[`JRT_PORT_W-1:0]};
      end
    end
  end

  // A record appended to a list that this cycle's pop empties becomes the new head
  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (pop_valid && pop_port == p[`JRT_PORT_W-1:0]) begin
        head_reg[p] <= link_reg[head_reg[p]];
      end
      if (append && s_com_port == p[`JRT_PORT_W-1:0]) begin
        tail_reg[p] <= com_entry;
        if (count_reg[p] == {LIST_W{1'b0}} ||
            (count_reg[p] == {{(LIST_W - 1) {1'b0}}, 1'b1} && pop_valid && pop_port == p[`JRT_PORT_W-1:0])) begin
          head_reg[p] <= com_entry;
        end
      end
    end
    if (append && count_reg[s_com_port] != {LIST_W{1'b0}}) begin
      link_reg[tail_reg[s_com_port]] <= com_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      anyhit_listed_reg <= {SLOTS{1'b0}};
    end else begin
      if (pop_valid && !pop_entry[SLOT_W]) begin
        anyhit_listed_reg[pop_entry[SLOT_W-1:0]] <= 1'b0;
      end
      if (append && com_anyhit) begin
        anyhit_listed_reg[s_com_slot] <= 1'b1;
      end
    end
  end

  // Read stage, formats the record for its port queue
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= pop_valid;
    end
  end

  always @(posedge clk) begin
    read_port_reg <= pop_port;
    read_slot_reg <= pop_entry[SLOT_W-1:0];
  end

  wire [`JRT_STATUS_W-1:0] read_status = read_word[F_STATUS+:`JRT_STATUS_W];
  wire [`JRT_CTX_W-1:0] read_ctx = read_word[F_CTX+:`JRT_CTX_W];
  wire read_hit = (read_status == `JRT_ST_HIT) | (read_status == `JRT_ST_ANYHIT);
  wire read_anyhit = (read_status == `JRT_ST_ANYHIT);
  wire read_final = read_valid_reg & !read_anyhit;
  wire [REC_W-1:0] read_record = {
    32'd0,
    read_hit ? read_word[F_INST+:`JRT_ID32_W] : 32'd0,
    read_hit ? read_word[F_V+:`JRT_FP_W] : 32'd0,
    read_hit ? read_word[F_U+:`JRT_FP_W] : 32'd0,
    read_hit ? read_word[F_PRIM+:`JRT_ID32_W] : 32'd0,
    read_hit ? read_word[F_T+:`JRT_FP_W] : 32'd0,
    read_anyhit ? read_word[F_SEQ+:`JRT_SEQ_W] : 8'd0,
    read_anyhit ? read_slot_reg : 8'd0,
    7'd0,
    read_hit & read_word[F_FRONT],
    read_ctx,
    read_status,
    read_word[F_TAG+:`JRT_TAG_W]
  };

  // Port queues and output stages
  reg [PORTS-1:0] out_valid_reg;
  reg [PORTS-1:0] out_beat_reg;
  reg [REC_W-1:0] out_record_reg[0:PORTS-1];
  reg [PORTS-1:0] prefer_imm_reg;
  wire [PORTS-1:0] out_done = out_valid_reg & m_res_ready & out_beat_reg;
  wire [PORTS-1:0] out_load = ~out_valid_reg | out_done;

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      jrt_fifo #(
          .WIDTH  (REC_W),
          .DEPTH  (MAIN_DEPTH),
          .PTR_W  (1),
          .COUNT_W(2)
      ) u_main (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(read_valid_reg && read_port_reg == gp),
          .s_ready(main_ready[gp]),
          .s_data (read_record),
          .m_valid(main_valid[gp]),
          .m_ready(main_take[gp]),
          .m_data (main_data[gp*REC_W+:REC_W]),
          .m_count(main_count[2*gp+:2])
      );

      jrt_fifo #(
          .WIDTH  (IMM_W),
          .DEPTH  (IMM_DEPTH),
          .PTR_W  (3),
          .COUNT_W(4)
      ) u_imm (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_imm_valid[gp] && alive_reg),
          .s_ready(imm_ready[gp]),
          .s_data({
            s_imm_ctx[gp*`JRT_CTX_W+:`JRT_CTX_W],
            s_imm_status[gp*`JRT_STATUS_W+:`JRT_STATUS_W],
            s_imm_tag[gp*`JRT_TAG_W+:`JRT_TAG_W]
          }),
          .m_valid(imm_valid[gp]),
          .m_ready(imm_take[gp]),
          .m_data(imm_data[gp*IMM_W+:IMM_W]),
          .m_count(imm_count[4*gp+:4])
      );

      // Room for every immediate result that intake may already have decided. A
      // port with a long list also closes, so a core that stops taking results
      // stops getting new rays admitted and cannot take every slot.
      assign res_room[gp] = (imm_count[4*gp+:4] <= IMM_DEPTH - IMM_SLACK) &&
                            (count_reg[gp] < LIST_LIMIT);

      assign m_res_valid[gp] = out_valid_reg[gp] & !port_hold;
      assign m_res_last[gp] = out_beat_reg[gp];
      assign m_res_data[gp*`JRT_RES_W+:`JRT_RES_W] = out_beat_reg[gp] ?
          out_record_reg[gp][REC_W-1:`JRT_RES_W] : out_record_reg[gp][`JRT_RES_W-1:0];
    end
  endgenerate

  // The two sources take turns when both have a result waiting
  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      imm_take[p]  = out_load[p] & imm_valid[p] & (prefer_imm_reg[p] | !main_valid[p]);
      main_take[p] = out_load[p] & main_valid[p] & !imm_take[p];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= {PORTS{1'b0}};
      out_beat_reg   <= {PORTS{1'b0}};
      prefer_imm_reg <= {PORTS{1'b0}};
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (out_load[p]) begin
          out_valid_reg[p] <= imm_take[p] | main_take[p];
          out_beat_reg[p]  <= 1'b0;
        end else if (m_res_ready[p]) begin
          out_beat_reg[p] <= 1'b1;
        end
        if (imm_take[p] || main_take[p]) begin
          prefer_imm_reg[p] <= main_take[p];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (!rst_n) begin
        out_record_reg[p] <= {REC_W{1'b0}};
      end else if (imm_take[p]) begin
        out_record_reg[p] <= {{(REC_W - IMM_W) {1'b0}}, imm_data[p*IMM_W+:IMM_W]};
      end else if (main_take[p]) begin
        out_record_reg[p] <= main_data[p*REC_W+:REC_W];
      end
    end
  end

  // Slot release
  reg  [ SLOTS-1:0] release_reg;
  reg               free_valid_reg;
  reg  [SLOT_W-1:0] free_slot_reg;
  wire              release_any;
  wire [SLOT_W-1:0] release_pick;

  jrt_intake_pick u_release_pick (
      .s_bits (release_reg & ~spill_busy),
      .m_any  (release_any),
      .m_index(release_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg    <= {SLOTS{1'b0}};
      free_valid_reg <= 1'b0;
    end else begin
      if (read_final) begin
        release_reg[read_slot_reg] <= 1'b1;
      end
      if (release_any) begin
        release_reg[release_pick] <= 1'b0;
      end
      free_valid_reg <= release_any;
    end
  end

  always @(posedge clk) begin
    free_slot_reg <= release_pick;
  end

  assign m_free_valid = free_valid_reg & rst_n;
  assign m_free_slot  = free_slot_reg;

  // Ray count pulses
  reg [`JRT_NUM_CTX-1:0] done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {`JRT_NUM_CTX{1'b0}};
    end else begin
      done_reg <= {`JRT_NUM_CTX{1'b0}};
      if (read_final) begin
        done_reg[read_ctx] <= 1'b1;
      end
    end
  end

  assign rays_done = done_reg & {`JRT_NUM_CTX{rst_n}};

endmodule
