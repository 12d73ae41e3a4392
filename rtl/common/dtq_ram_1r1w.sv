// =============================================================================
// dtq_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// =============================================================================

`include "dtq_assert.svh"

module dtq_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef DTQ_FAKERAM
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Tiles of 128 x 64 register-file macros
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0]           wdata_padded;
    logic [RowW-1:0]                     rrow_q;
    logic [AddrW+7:0]                    raddr_ext;
    logic [AddrW+7:0]                    waddr_ext;

    assign wdata_padded = (Cols * TileWidth)'(wdata_i);
    assign raddr_ext    = (AddrW + 8)'(raddr_i);
    assign waddr_ext    = (AddrW + 8)'(waddr_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= RowW'(raddr_ext >> 7);
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
`ifdef DTQ_FAKERAM
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (re_i && (32'(raddr_ext >> 7) == row)),
            .wen_in   (we_i && (32'(waddr_ext >> 7) == row)),
            .raddr_in (raddr_ext[6:0]),
            .waddr_in (waddr_ext[6:0]),
            .wdata_in (wdata_padded[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rdata_out(row_rdata[row][col*TileWidth+:TileWidth])
        );
`endif
      end
    end

    assign rdata_o = Width'(row_rdata[rrow_q]);
  end else begin : g_model
    // A read of the address written in the same cycle returns the old word
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `DTQ_ASSERT(WriteAddrInRange, we_i |-> (32'(waddr_i) < Depth))
  `DTQ_ASSERT(ReadAddrInRange, re_i |-> (32'(raddr_i) < Depth))
  `DTQ_ASSERT_KNOWN(ControlKnown, {we_i, re_i})

endmodule
