// Flop-based FIFO with valid/ready on both sides
module jrt_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter COUNT_W = 3
) (
    input                clk,
    input                rst_n,
    input                s_valid,
    output               s_ready,
    input  [  WIDTH-1:0] s_data,
    output               m_valid,
    input                m_ready,
    output [  WIDTH-1:0] m_data,
    output [COUNT_W-1:0] m_count
);

  reg  [  WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_next;

  wire               push;
  wire               pop;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign m_count = count_reg;
  assign push    = s_valid & s_ready;
  assign pop     = m_valid & m_ready;

  // Pointers wrap at DEPTH
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // Storage needs no reset
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
