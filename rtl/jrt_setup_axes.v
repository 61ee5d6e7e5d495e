// Subnormal flush and the dominant axis with its winding swap
`include "jrt_defs.vh"

module jrt_setup_axes (
    input  [95:0] s_dir,
    output [95:0] m_dir,
    output [ 5:0] m_axes
);

  wire [31:0] dir_x = s_dir[31:0];
  wire [31:0] dir_y = s_dir[63:32];
  wire [31:0] dir_z = s_dir[95:64];

  // A subnormal component becomes a zero of the same sign
  wire [31:0] flush_x = (dir_x[30:23] == 8'd0) ? {dir_x[31], 31'd0} : dir_x;
  wire [31:0] flush_y = (dir_y[30:23] == 8'd0) ? {dir_y[31], 31'd0} : dir_y;
  wire [31:0] flush_z = (dir_z[30:23] == 8'd0) ? {dir_z[31], 31'd0} : dir_z;

  // Largest magnitude, lowest index on ties
  wire        x_ge_y = flush_x[30:0] >= flush_y[30:0];
  wire        x_ge_z = flush_x[30:0] >= flush_z[30:0];
  wire        y_ge_z = flush_y[30:0] >= flush_z[30:0];

  reg  [ 1:0] axis_z;
  reg  [ 1:0] axis_x;
  reg  [ 1:0] axis_y;
  reg         negative;

  always @(*) begin
    if (x_ge_y && x_ge_z) begin
      axis_z   = 2'd0;
      axis_x   = 2'd1;
      axis_y   = 2'd2;
      negative = flush_x[31];
    end else if (y_ge_z) begin
      axis_z   = 2'd1;
      axis_x   = 2'd2;
      axis_y   = 2'd0;
      negative = flush_y[31];
    end else begin
      axis_z   = 2'd2;
      axis_x   = 2'd0;
      axis_y   = 2'd1;
      negative = flush_z[31];
    end
  end

  assign m_dir  = {flush_z, flush_y, flush_x};
  assign m_axes = negative ? {axis_z, axis_x, axis_y} : {axis_z, axis_y, axis_x};

endmodule
