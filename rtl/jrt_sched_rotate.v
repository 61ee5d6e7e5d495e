// Round-robin choice: the first request at or after the pointer, wrapping around
module jrt_sched_rotate (
    input  [15:0] s_request,
    input  [ 3:0] s_pointer,
    output        m_valid,
    output [ 3:0] m_index
);

  // Requests at or above the pointer
  wire [15:0] at_or_above = ~((16'd1 << s_pointer) - 16'd1);
  wire [15:0] upper_request = s_request & at_or_above;

  wire        upper_valid;
  wire [ 3:0] upper_index;
  wire        any_valid;
  wire [ 3:0] any_index;

  jrt_sched_first u_upper (
      .s_request(upper_request),
      .m_valid  (upper_valid),
      .m_index  (upper_index)
  );

  jrt_sched_first u_any (
      .s_request(s_request),
      .m_valid  (any_valid),
      .m_index  (any_index)
  );

  assign m_valid = any_valid;
  assign m_index = upper_valid ? upper_index : any_index;

endmodule
