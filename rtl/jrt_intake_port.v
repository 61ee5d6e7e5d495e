// One request port: assembles the two beats of a ray, checks its validity and
// queues it for the admission decision. Beat 0 waits in a holding register, and
// the validity bit is computed from it when beat 1 arrives, so the decision
// pipeline never looks at the floating-point fields.
`include "jrt_defs.vh"

module jrt_intake_port (
    input clk,
    input rst_n,
    input enable,

    // Request beats
    input                   s_ray_valid,
    output                  s_ray_ready,
    input  [`JRT_REQ_W-1:0] s_ray_data,

    // Assembled ray
    output                    m_ray_valid,
    input                     m_ray_ready,
    output [  `JRT_REQ_W-1:0] m_ray_beat0,
    output [  `JRT_TAG_W-1:0] m_ray_tag,
    output [  `JRT_CTX_W-1:0] m_ray_ctx,
    output [`JRT_RFLAG_W-1:0] m_ray_flags,
    output [   `JRT_WAYS-1:0] m_ray_mask,
    output                    m_ray_invalid
);

  localparam ENTRY_W = `JRT_REQ_W + `JRT_TAG_W + `JRT_CTX_W + `JRT_RFLAG_W + `JRT_WAYS + 1;

  // FP32 field checks
  function is_special;
    input [`JRT_FP_EXP_W-1:0] exponent;
    begin
      is_special = &exponent;
    end
  endfunction

  function is_nan;
    input [`JRT_FP_W-2:0] magnitude;
    begin
      is_nan = (&magnitude[30:23]) & (|magnitude[22:0]);
    end
  endfunction

  // Exponent field 27 is 2^-100
  function is_tiny;
    input [`JRT_FP_EXP_W-1:0] exponent;
    begin
      is_tiny = exponent < 8'd27;
    end
  endfunction

  // Ordered a > b for operands that are not NaN
  function greater;
    input [`JRT_FP_W-1:0] a;
    input [`JRT_FP_W-1:0] b;
    begin
      if (a[30:0] == 31'd0 && b[30:0] == 31'd0) greater = 1'b0;
      else if (!a[31] && b[31]) greater = 1'b1;
      else if (a[31] && !b[31]) greater = 1'b0;
      else if (!a[31]) greater = a[30:0] > b[30:0];
      else greater = a[30:0] < b[30:0];
    end
  endfunction

  reg                         beat_reg;
  reg     [   `JRT_REQ_W-1:0] beat0_reg;

  wire                        queue_ready;
  wire                        take_beat;
  wire                        take_last;
  wire    [      ENTRY_W-1:0] entry;
  wire    [      ENTRY_W-1:0] head;

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is only looked at by the checker
  wire    [              1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Exponent fields of origin x, y, z and direction x, y, z
  reg     [`JRT_FP_EXP_W-1:0] exponent    [0:5];
  integer                     i;

  always @(*) begin
    for (i = 0; i < 6; i = i + 1) begin
      exponent[i] = beat0_reg[32*i+23+:`JRT_FP_EXP_W];
    end
  end

  wire [`JRT_FP_W-1:0] tmin = beat0_reg[`JRT_REQ0_TMIN];
  wire [`JRT_FP_W-1:0] tmax = beat0_reg[`JRT_REQ0_TMAX];
  wire [`JRT_RFLAG_W-1:0] flags = s_ray_data[`JRT_REQ1_FLAGS];

  wire bad_special = is_special(
      exponent[0]
  ) | is_special(
      exponent[1]
  ) | is_special(
      exponent[2]
  ) | is_special(
      exponent[3]
  ) | is_special(
      exponent[4]
  ) | is_special(
      exponent[5]
  );
  wire bad_range = is_nan(
      tmin[30:0]
  ) | is_nan(
      tmax[30:0]
  ) | (tmin[31] & (|tmin[30:0])) | greater(
      tmin, tmax
  );
  wire bad_dir = is_tiny(exponent[3]) & is_tiny(exponent[4]) & is_tiny(exponent[5]);
  wire bad_flags = (flags[`JRT_RF_FORCE_OPAQUE] & flags[`JRT_RF_FORCE_NONOPQ]) | flags[7];
  wire invalid = bad_special | bad_range | bad_dir | bad_flags;

  // Beat 1 needs queue room, beat 0 only the holding register
  assign s_ray_ready = enable & (beat_reg ? queue_ready : 1'b1);
  assign take_beat   = s_ray_valid & s_ray_ready;
  assign take_last   = take_beat & beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 1'b0;
    end else if (take_beat) begin
      beat_reg <= ~beat_reg;
    end
  end

  always @(posedge clk) begin
    if (take_beat && !beat_reg) begin
      beat0_reg <= s_ray_data;
    end
  end

  assign entry = {
    invalid,
    s_ray_data[`JRT_REQ1_MASK],
    flags,
    s_ray_data[`JRT_REQ1_CTX],
    s_ray_data[`JRT_REQ1_TAG],
    beat0_reg
  };

  jrt_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (2),
      .PTR_W  (1),
      .COUNT_W(2)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take_last),
      .s_ready(queue_ready),
      .s_data (entry),
      .m_valid(m_ray_valid),
      .m_ready(m_ray_ready),
      .m_data (head),
      .m_count(queue_count)
  );

  assign m_ray_beat0   = head[`JRT_REQ_W-1:0];
  assign m_ray_tag     = head[`JRT_REQ_W+:`JRT_TAG_W];
  assign m_ray_ctx     = head[`JRT_REQ_W+`JRT_TAG_W+:`JRT_CTX_W];
  assign m_ray_flags   = head[`JRT_REQ_W+`JRT_TAG_W+`JRT_CTX_W+:`JRT_RFLAG_W];
  assign m_ray_mask    = head[`JRT_REQ_W+`JRT_TAG_W+`JRT_CTX_W+`JRT_RFLAG_W+:`JRT_WAYS];
  assign m_ray_invalid = head[ENTRY_W-1];

endmodule
