// =============================================================================
// dtq_fifo.sv : synchronous flop FIFO with valid/ready ports
// =============================================================================

`include "dtq_assert.svh"

module dtq_fifo #(
    parameter  int unsigned Depth = 4,
    parameter  int unsigned Width = 8,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic [ CntW-1:0] count_o
);

  logic [Width-1:0] mem_q    [Depth];
  logic [ PtrW-1:0] rd_ptr_q;
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ CntW-1:0] count_q;
  logic             push;
  logic             pop;

  assign in_ready_o  = (count_q != CntW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CntW'(push) - CntW'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `DTQ_ASSERT(NoOverflow, in_valid_i && !in_ready_o |-> !push)
  `DTQ_ASSERT(CountInRange, 32'(count_q) <= Depth)
  `DTQ_ASSERT_HANDSHAKE(OutHandshake, out_valid_o, out_ready_i, out_data_o)

endmodule
