// =============================================================================
// dtq_gate_top.sv : synthesized netlist in the testbench's place of dtq_top
// =============================================================================

// The testbench reads lane signals through dut.g_lane[l].u_lane, and the
// flattened netlist has no such scopes, so this module takes the name dtq_top
// and holds those probes idle. The port list is repeated because the netlist
// is a second module (the build renames it dtq_top_netlist) and Verilog has
// no way to borrow its ports. The probes feed only the testbench's
// measurements.

module dtq_top
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptors from mode decision
    input  logic      desc_valid_i,
    output logic      desc_ready_o,
    input  dtq_desc_t desc_i,

    // Cancels
    input  logic            cancel_valid_i,
    output logic            cancel_ready_o,
    input  logic [TagW-1:0] cancel_tag_i,

    // Coefficients from the forward transform
    input  logic             coef_tvalid_i,
    output logic             coef_tready_o,
    input  logic [AxisW-1:0] coef_tdata_i,
    input  logic [ TagW-1:0] coef_tid_i,
    input  logic             coef_tlast_i,
    input  logic             coef_tuser_i,

    // Levels to the residual coder
    output logic             lvl_tvalid_o,
    input  logic             lvl_tready_i,
    output logic [AxisW-1:0] lvl_tdata_o,
    output logic [ TagW-1:0] lvl_tid_o,
    output logic             lvl_tlast_o,

    // Reconstruction to the inverse transform
    output logic             rec_tvalid_o,
    input  logic             rec_tready_i,
    output logic [AxisW-1:0] rec_tdata_o,
    output logic [ TagW-1:0] rec_tid_o,
    output logic             rec_tlast_o,

    // Metrics to mode decision
    output logic             met_tvalid_o,
    input  logic             met_tready_i,
    output logic [AxisW-1:0] met_tdata_o,
    output logic [ TagW-1:0] met_tid_o,
    output logic             met_tlast_o,

    // APB4 register port
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // AXI4 read master for table images
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,

    // Interrupt
    output logic irq_o
);

  dtq_top_netlist u_netlist (.*);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    dtq_gate_lane_probe u_lane ();
  end

endmodule

module dtq_gate_lane_probe
  import dtq_pkg::*;
();

  logic                             issue;
  dtq_cand_in_t                     cg_in;
  logic                             tb_job_valid;
  logic                             tb_job_ready;
  dtq_tb_job_t                      tb_job;
  logic         [NumSlots-1:0][1:0] entry_busy;
  logic         [  StageW-1:0]      slot_left_o  [NumSlots];

  assign issue        = 1'b0;
  assign cg_in        = '0;
  assign tb_job_valid = 1'b0;
  assign tb_job_ready = 1'b0;
  assign tb_job       = '0;
  assign entry_busy   = '0;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign slot_left_o[s] = '0;
  end

endmodule
