// =============================================================================
// dtq_ram_1rw.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

`include "dtq_assert.svh"

module dtq_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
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
  localparam bit UseMacro = (Depth * Width > 4096) && (Depth <= 256);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // 256 x 256 macros for tile-wide words, 256 x 32 slices otherwise
    localparam bit Wide = (Width % 256 == 0);
    localparam int unsigned SliceW = Wide ? 256 : 32;
    localparam int unsigned Slices = (Width + SliceW - 1) / SliceW;
    localparam int unsigned PaddedW = Slices * SliceW;

    logic [PaddedW-1:0] wdata_padded;
    logic [PaddedW-1:0] rdata_padded;
    logic [        7:0] addr_ext;

    assign wdata_padded = PaddedW'(wdata_i);
    assign addr_ext     = 8'(addr_i);
    assign rdata_o      = rdata_padded[Width-1:0];

    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
`ifdef DTQ_FAKERAM
      if (Wide) begin : g_wide
        fakeram7_256x256 u_macro (
            .rd_out (rdata_padded[slice*SliceW+:SliceW]),
            .addr_in(addr_ext),
            .we_in  (we_i),
            .wd_in  (wdata_padded[slice*SliceW+:SliceW]),
            .clk    (clk_i),
            .ce_in  (req_i)
        );
      end else begin : g_narrow
        fakeram7_256x32 u_macro (
            .rd_out (rdata_padded[slice*SliceW+:SliceW]),
            .addr_in(addr_ext),
            .we_in  (we_i),
            .wd_in  (wdata_padded[slice*SliceW+:SliceW]),
            .clk    (clk_i),
            .ce_in  (req_i)
        );
      end
`endif
    end
  end else begin : g_model
    logic [Width-1:0] mem_q   [Depth];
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
