// =============================================================================
// dtq_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// =============================================================================

`include "dtq_assert.svh"

module dtq_ram_1r1w #(
    parameter  int unsigned Depth      = 64,
    parameter  int unsigned Width      = 64,
    parameter  bit          WriteStage = 1'b0,
    parameter  bit          ReadStage  = 1'b0,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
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

  // Tiles of 128 x 64 register-file macros
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned Cols = UseMacro ? (Width + TileWidth - 1) / TileWidth : 1;

  // ===========================================================================
  // Write port
  // ===========================================================================
  logic [ Cols-1:0]            col_we;
  logic [ Cols-1:0][AddrW-1:0] col_waddr;
  logic [Width-1:0]            col_wdata;

  if (WriteStage) begin : g_write_stage
    // The write lands one cycle late. Enable and address are held once per
    // macro column, so no register drives more than one macro's write pins.
    logic [Width-1:0] wdata_q;

    for (genvar col = 0; col < Cols; col++) begin : g_copy
      dtq_copy_reg #(
          .T(logic [AddrW-1:0])
      ) u_copy (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(we_i),
          .data_i (waddr_i),
          .valid_o(col_we[col]),
          .data_o (col_waddr[col])
      );
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        wdata_q <= wdata_i;
      end
    end

    assign col_wdata = wdata_q;
  end else begin : g_write_direct
    assign col_we    = {Cols{we_i}};
    assign col_waddr = {Cols{waddr_i}};
    assign col_wdata = wdata_i;
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  logic [Cols-1:0]            col_re;
  logic [Cols-1:0][AddrW-1:0] col_raddr;

  if (ReadStage) begin : g_read_stage
    // The read is taken one cycle late, so data follows re_i by two cycles.
    // Enable and address are held once per macro column.
    for (genvar col = 0; col < Cols; col++) begin : g_copy
      dtq_copy_reg #(
          .T(logic [AddrW-1:0])
      ) u_copy (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(re_i),
          .data_i (raddr_i),
          .valid_o(col_re[col]),
          .data_o (col_raddr[col])
      );
    end
  end else begin : g_read_direct
    assign col_re    = {Cols{re_i}};
    assign col_raddr = {Cols{raddr_i}};
  end

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [          Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0]                     wdata_padded;
    logic [Cols*TileWidth-1:0]                     rdata_padded;
    logic [          Cols-1:0][          RowW-1:0] rrow_q;

    assign wdata_padded = (Cols * TileWidth)'(col_wdata);

    // The row select is held once per column, so each copy drives the
    // multiplexer of one column's data only.
    for (genvar col = 0; col < Cols; col++) begin : g_rrow
      always_ff @(posedge clk_i) begin
        if (col_re[col]) begin
          rrow_q[col] <= RowW'(32'(col_raddr[col]) >> 7);
        end
      end

      assign rdata_padded[col*TileWidth+:TileWidth] = row_rdata[rrow_q[col]][col*TileWidth+:TileWidth];
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
`ifdef DTQ_FAKERAM
        logic [AddrW+7:0] raddr_ext;
        logic [AddrW+7:0] waddr_ext;

        assign raddr_ext = (AddrW + 8)'(col_raddr[col]);
        assign waddr_ext = (AddrW + 8)'(col_waddr[col]);

        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (col_re[col] && (32'(raddr_ext >> 7) == row)),
            .wen_in   (col_we[col] && (32'(waddr_ext >> 7) == row)),
            .raddr_in (raddr_ext[6:0]),
            .waddr_in (waddr_ext[6:0]),
            .wdata_in (wdata_padded[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rdata_out(row_rdata[row][col*TileWidth+:TileWidth])
        );
`endif
      end
    end

    assign rdata_o = Width'(rdata_padded);
  end else begin : g_model
    // A read of the address written in the same cycle returns the old word
    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (col_we[0]) begin
        mem_q[col_waddr[0]] <= col_wdata;
      end
      if (col_re[0]) begin
        rdata_q <= mem_q[col_raddr[0]];
      end
    end

    assign rdata_o = rdata_q;
  end

  `DTQ_ASSERT(WriteAddrInRange, we_i |-> (32'(waddr_i) < Depth))
  `DTQ_ASSERT(ReadAddrInRange, re_i |-> (32'(raddr_i) < Depth))
  `DTQ_ASSERT_KNOWN(ControlKnown, {we_i, re_i})

endmodule
