// =============================================================================
// dtq_tb_if.sv : testbench signal bundle around dtq_top
// =============================================================================

interface dtq_tb_if
  import dtq_pkg::*;
(
    input logic clk
);

  logic                           rst_n;

  // Descriptors and cancels
  logic                           desc_valid;
  logic                           desc_ready;
  dtq_desc_t                      desc;
  logic                           cancel_valid;
  logic                           cancel_ready;
  logic            [    TagW-1:0] cancel_tag;

  // Coefficient stream
  logic                           coef_tvalid;
  logic                           coef_tready;
  logic            [   AxisW-1:0] coef_tdata;
  logic            [    TagW-1:0] coef_tid;
  logic                           coef_tlast;
  logic                           coef_tuser;

  // Output streams
  logic                           lvl_tvalid;
  logic                           lvl_tready;
  logic            [   AxisW-1:0] lvl_tdata;
  logic            [    TagW-1:0] lvl_tid;
  logic                           lvl_tlast;
  logic                           rec_tvalid;
  logic                           rec_tready;
  logic            [   AxisW-1:0] rec_tdata;
  logic            [    TagW-1:0] rec_tid;
  logic                           rec_tlast;
  logic                           met_tvalid;
  logic                           met_tready;
  logic            [   AxisW-1:0] met_tdata;
  logic            [    TagW-1:0] met_tid;
  logic                           met_tlast;

  // APB4
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic            [ApbAddrW-1:0] paddr;
  logic            [ApbDataW-1:0] pwdata;
  logic            [         3:0] pstrb;
  logic            [         2:0] pprot;
  logic                           pready;
  logic            [ApbDataW-1:0] prdata;
  logic                           pslverr;

  // AXI4 read
  logic                           arvalid;
  logic                           arready;
  logic            [AxiAddrW-1:0] araddr;
  logic            [ AxiLenW-1:0] arlen;
  logic            [         2:0] arsize;
  logic            [         1:0] arburst;
  logic            [  AxiIdW-1:0] arid;
  logic            [         3:0] arcache;
  logic            [         2:0] arprot;
  logic                           rvalid;
  logic                           rready;
  logic            [AxiDataW-1:0] rdata;
  logic            [         1:0] rresp;
  logic                           rlast;
  logic            [  AxiIdW-1:0] rid;

  logic                           irq;

  // Lane probes: loop entry and traceback hand-off of each lane
  logic                           lane_issue   [NumLanes];
  dtq_cand_in_t                   lane_cg_in   [NumLanes];
  logic                           lane_tb_valid[NumLanes];
  logic                           lane_tb_ready[NumLanes];
  dtq_tb_job_t                    lane_tb_job  [NumLanes];
  logic            [         1:0] lane_busy    [NumLanes] [NumSlots];
  logic            [  StageW-1:0] lane_left    [NumLanes] [NumSlots];

  // Cycle counter for time stamps
  longint unsigned                cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

endinterface
