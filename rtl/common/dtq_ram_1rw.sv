// =============================================================================
// dtq_ram_1rw.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

`include "dtq_assert.svh"

module dtq_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef DTQ_FAKERAM
  localparam bit UseMacro = (Depth == 256) && (Width == 256);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef DTQ_FAKERAM
    fakeram7_256x256 u_macro (
        .rd_out (rdata_o),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (req_i)
    );
`endif
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `DTQ_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth))
  `DTQ_ASSERT_KNOWN(ControlKnown, {req_i, req_i ? we_i : 1'b0})

endmodule
