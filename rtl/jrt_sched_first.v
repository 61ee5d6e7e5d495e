// Lowest set bit of a sixteen-bit request vector, found as a two-level tree
module jrt_sched_first (
    input  [15:0] s_request,
    output        m_valid,
    output [ 3:0] m_index
);

  // The fourth bit is implied by the caller's group-valid
  function [1:0] first_of_four;
    input [2:0] bits;
    begin
      if (bits[0]) begin
        first_of_four = 2'd0;
      end else if (bits[1]) begin
        first_of_four = 2'd1;
      end else if (bits[2]) begin
        first_of_four = 2'd2;
      end else begin
        first_of_four = 2'd3;
      end
    end
  endfunction

  // Groups of four
  wire [3:0] group_any;
  wire [1:0] group_index0 = first_of_four(s_request[2:0]);
  wire [1:0] group_index1 = first_of_four(s_request[6:4]);
  wire [1:0] group_index2 = first_of_four(s_request[10:8]);
  wire [1:0] group_index3 = first_of_four(s_request[14:12]);

  assign group_any[0] = |s_request[3:0];
  assign group_any[1] = |s_request[7:4];
  assign group_any[2] = |s_request[11:8];
  assign group_any[3] = |s_request[15:12];

  // Group select
  wire [1:0] group = first_of_four(group_any[2:0]);
  reg  [1:0] low;

  always @(*) begin
    case (group)
      2'd0:    low = group_index0;
      2'd1:    low = group_index1;
      2'd2:    low = group_index2;
      default: low = group_index3;
    endcase
  end

  assign m_valid = |group_any;
  assign m_index = {group, low};

endmodule
