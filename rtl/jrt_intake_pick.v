// Lowest set bit of a 256-bit vector through a four-way priority tree
module jrt_intake_pick (
    input  [255:0] s_bits,
    output         m_any,
    output [  7:0] m_index
);

  reg [63:0] any_l0;
  reg [ 1:0] index_l0 [0:63];
  reg [15:0] any_l1;
  reg [ 3:0] index_l1 [0:15];
  reg [ 3:0] any_l2;
  reg [ 5:0] index_l2 [ 0:3];
  reg        any_l3;
  reg [ 7:0] index_l3;

  // The fourth bit is implied, as a group is only chosen when it has a bit set
  function [1:0] first_of_four;
    input [2:0] bits;
    begin
      if (bits[0]) first_of_four = 2'd0;
      else if (bits[1]) first_of_four = 2'd1;
      else if (bits[2]) first_of_four = 2'd2;
      else first_of_four = 2'd3;
    end
  endfunction

  integer g;
  reg [5:0] child_l1;
  reg [3:0] child_l2;
  reg [1:0] choice;

  always @(*) begin
    // Groups of four bits
    for (g = 0; g < 64; g = g + 1) begin
      any_l0[g]   = |s_bits[4*g+:4];
      index_l0[g] = first_of_four(s_bits[4*g+:3]);
    end

    // Groups of sixteen
    for (g = 0; g < 16; g = g + 1) begin
      any_l1[g]   = |any_l0[4*g+:4];
      choice      = first_of_four(any_l0[4*g+:3]);
      child_l1    = {g[3:0], choice};
      index_l1[g] = {choice, index_l0[child_l1]};
    end

    // Groups of sixty-four
    for (g = 0; g < 4; g = g + 1) begin
      any_l2[g]   = |any_l1[4*g+:4];
      choice      = first_of_four(any_l1[4*g+:3]);
      child_l2    = {g[1:0], choice};
      index_l2[g] = {choice, index_l1[child_l2]};
    end

    any_l3   = |any_l2;
    choice   = first_of_four(any_l2[2:0]);
    index_l3 = {choice, index_l2[choice]};
  end

  assign m_any   = any_l3;
  assign m_index = index_l3;

endmodule
