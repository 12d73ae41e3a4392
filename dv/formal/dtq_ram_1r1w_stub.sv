// =============================================================================
// dtq_ram_1r1w_stub.sv : data-free RAM for the ownership proofs
// =============================================================================

// The survivor proof checks page ownership only, so the stored records are
// left out and reads return zero.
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

  assign rdata_o = '0;

endmodule
