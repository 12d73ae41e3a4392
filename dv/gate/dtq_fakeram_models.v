// =============================================================================
// dtq_fakeram_models.v : simulation models of the ASAP7 fakeram macros
// =============================================================================

// Port names follow the platform's Liberty files. Read data holds its value
// on cycles without a read, as the RAM wrappers' behavioural models do, and a
// read of the word written in the same cycle returns the old word.

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem [0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

// -----------------------------------------------------------------------------
// One-port fakeram, shared by both sizes
// -----------------------------------------------------------------------------
module dtq_fakeram_core #(
    parameter integer Words = 256,
    parameter integer Width = 32,
    parameter integer AddrW = $clog2(Words)
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [AddrW-1:0] addr_in,
    input  wire [Width-1:0] wd_in,
    output reg  [Width-1:0] rd_out
);

  reg [Width-1:0] mem [0:Words-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  dtq_fakeram_core #(
      .Words(256),
      .Width(256)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  dtq_fakeram_core #(
      .Words(256),
      .Width(32)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
