// =============================================================================
// dtq_regs.sv : APB4 register file, interrupts and counters
// =============================================================================

`include "dtq_assert.svh"

module dtq_regs
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    // Byte offset bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbAddrW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ApbDataW-1:0] pwdata_i,
    // Every write updates the whole register at any privilege
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Table loader
    output logic             load_cmd_valid_o,
    output dtq_load_cmd_t    load_cmd_o,
    input  logic             load_busy_i,
    input  logic             load_waiting_i,
    input  logic             load_refused_i,
    input  logic             load_finish_i,
    input  dtq_load_result_e load_result_i,

    // Banks
    input dtq_bank_state_t bank_state_i [NumBanks],
    input logic            active_bank_i,
    input logic            swap_i,

    // Dead-zone offsets
    output logic [8:0] dz_intra_o,
    output logic [8:0] dz_inter_o,

    // Event pulses, and a count of the jobs that took an error status
    input logic                      job_done_i,
    input logic [JobErrorCountW-1:0] job_error_i,
    input logic                      cancel_done_i,
    input logic                      cancel_drop_i,
    input logic                      tid_mismatch_i,
    input logic                      len_error_i,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqRaw = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrLoadAddrLo = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrLoadAddrHi = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrLoadLength = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrLoadCmd = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrDzOffset = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrImageInfo = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrCounterBase = 12'h040;

  // ---------------------------------------------------------------------------
  // Fixed values and field positions
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IdValue = 32'h4454_5100;
  localparam logic [15:0] RegsVersion = 16'h0001;
  localparam int unsigned NumIrqs = 5;
  localparam int unsigned NumCounters = 6;
  localparam int unsigned CounterW = 32;
  localparam int unsigned DzW = 9;
  localparam logic [DzW-1:0] DzIntraReset = 9'd171;
  localparam logic [DzW-1:0] DzInterReset = 9'd85;
  localparam logic [DzW-1:0] DzMax = 9'd256;
  localparam int unsigned AddrHiW = AxiAddrW - 32;
  localparam int unsigned StartBit = 31;
  localparam int unsigned SwapSeenBit = 19;
  localparam int unsigned DzInterLsb = 16;

  // Interrupt bits
  localparam int unsigned IrqLoadDone = 0;
  localparam int unsigned IrqLoadError = 1;
  localparam int unsigned IrqLoadRefused = 2;
  localparam int unsigned IrqBankSwap = 3;
  localparam int unsigned IrqJobError = 4;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic                ready_q;
  logic                access;
  logic                wr;
  logic [ApbAddrW-1:0] addr;
  logic                mapped;
  logic                counter_sel;
  logic [         2:0] counter_idx;

  assign access = psel_i && penable_i && ready_q;
  assign wr = access && pwrite_i;
  assign addr = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign counter_sel = (addr >= AddrCounterBase)
                    && (addr < AddrCounterBase + ApbAddrW'(4 * NumCounters));
  assign counter_idx = 3'(addr[4:2] - AddrCounterBase[4:2]);

  always_comb begin
    unique case (addr)
      AddrId, AddrVersion, AddrCtrl, AddrStatus, AddrIrqStatus, AddrIrqEnable, AddrIrqRaw,
      AddrLoadAddrLo, AddrLoadAddrHi, AddrLoadLength, AddrLoadCmd, AddrDzOffset,
      AddrImageInfo: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = counter_sel;
      end
    endcase
  end

  // Out of reset every transfer completes without wait states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o  = ready_q;
  assign pslverr_o = access && !mapped;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic             [ NumIrqs-1:0] irq_enable_q;
  logic             [ NumIrqs-1:0] irq_pending_q;
  logic             [ NumIrqs-1:0] irq_events;
  logic             [ NumIrqs-1:0] irq_clear;
  logic                            swap_seen_q;
  dtq_load_result_e                load_result_q;
  logic             [        31:0] load_addr_lo_q;
  logic             [ AddrHiW-1:0] load_addr_hi_q;
  logic             [LoadLenW-1:0] load_length_q;
  logic             [  SetIdW-1:0] load_set_id_q;
  logic             [     DzW-1:0] dz_intra_q;
  logic             [     DzW-1:0] dz_inter_q;
  logic             [     DzW-1:0] dz_intra_wr;
  logic             [     DzW-1:0] dz_inter_wr;
  logic                            counter_clear;

  // Offsets above one half are stored as one half
  assign dz_intra_wr = (pwdata_i[DzW-1:0] > DzMax) ? DzMax : pwdata_i[DzW-1:0];
  assign dz_inter_wr = (pwdata_i[DzInterLsb+:DzW] > DzMax) ? DzMax : pwdata_i[DzInterLsb+:DzW];

  assign irq_clear   = (wr && addr == AddrIrqStatus) ? pwdata_i[NumIrqs-1:0] : '0;

  always_comb begin
    irq_events                 = '0;
    irq_events[IrqLoadDone]    = load_finish_i && (load_result_i == LoadOk);
    irq_events[IrqLoadError]   = load_finish_i && (load_result_i != LoadOk);
    irq_events[IrqLoadRefused] = load_refused_i;
    irq_events[IrqBankSwap]    = swap_i;
    irq_events[IrqJobError]    = (job_error_i != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q   <= '0;
      irq_pending_q  <= '0;
      swap_seen_q    <= 1'b0;
      load_result_q  <= LoadNone;
      load_addr_lo_q <= '0;
      load_addr_hi_q <= '0;
      load_length_q  <= '0;
      load_set_id_q  <= '0;
      dz_intra_q     <= DzIntraReset;
      dz_inter_q     <= DzInterReset;
    end else begin
      irq_pending_q <= (irq_pending_q & ~irq_clear) | irq_events;

      if (swap_i) begin
        swap_seen_q <= 1'b1;
      end else if (wr && addr == AddrStatus && pwdata_i[SwapSeenBit]) begin
        swap_seen_q <= 1'b0;
      end

      if (load_finish_i) begin
        load_result_q <= load_result_i;
      end

      if (wr) begin
        unique case (addr)
          AddrIrqEnable: begin
            irq_enable_q <= pwdata_i[NumIrqs-1:0];
          end
          AddrLoadAddrLo: begin
            load_addr_lo_q <= pwdata_i;
          end
          AddrLoadAddrHi: begin
            load_addr_hi_q <= pwdata_i[AddrHiW-1:0];
          end
          AddrLoadLength: begin
            load_length_q <= pwdata_i[LoadLenW-1:0];
          end
          AddrLoadCmd: begin
            load_set_id_q <= pwdata_i[SetIdW-1:0];
          end
          AddrDzOffset: begin
            dz_intra_q <= dz_intra_wr;
            dz_inter_q <= dz_inter_wr;
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign dz_intra_o        = dz_intra_q;
  assign dz_inter_o        = dz_inter_q;
  assign irq_o             = |(irq_pending_q & irq_enable_q);

  // LOAD command, issued in the access phase
  assign load_cmd_valid_o  = wr && (addr == AddrLoadCmd) && pwdata_i[StartBit];
  assign load_cmd_o.addr   = {load_addr_hi_q, load_addr_lo_q};
  assign load_cmd_o.length = load_length_q;
  assign load_cmd_o.set_id = pwdata_i[SetIdW-1:0];

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  logic [CounterW-1:0] counter_q   [NumCounters];
  logic [CounterW-1:0] counter_incr[NumCounters];

  assign counter_clear = wr && (addr == AddrCtrl) && pwdata_i[0];

  // Increments in register order, two for two jobs in error in one cycle
  always_comb begin
    counter_incr[0] = CounterW'(job_done_i);
    counter_incr[1] = CounterW'(job_error_i);
    counter_incr[2] = CounterW'(cancel_done_i);
    counter_incr[3] = CounterW'(cancel_drop_i);
    counter_incr[4] = CounterW'(tid_mismatch_i);
    counter_incr[5] = CounterW'(len_error_i);
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[i] <= '0;
      end else if (counter_clear || (wr && counter_sel && counter_idx == 3'(i))) begin
        counter_q[i] <= '0;
      end else if (counter_incr[i] != '0) begin
        counter_q[i] <= counter_q[i] + counter_incr[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] rdata;

  always_comb begin
    status        = '0;
    status[0]     = bank_state_i[0].ready;
    status[1]     = bank_state_i[0].loading;
    status[2]     = bank_state_i[0].joint;
    status[7:4]   = bank_state_i[0].set_id;
    status[8]     = bank_state_i[1].ready;
    status[9]     = bank_state_i[1].loading;
    status[10]    = bank_state_i[1].joint;
    status[15:12] = bank_state_i[1].set_id;
    status[16]    = active_bank_i;
    status[17]    = load_busy_i;
    status[18]    = load_waiting_i;
    status[19]    = swap_seen_q;
    status[22:20] = load_result_q;
  end

  always_comb begin
    rdata = '0;
    unique case (addr)
      AddrId:         rdata = IdValue;
      AddrVersion:    rdata = {8'd0, 8'(ImageVersion), RegsVersion};
      AddrStatus:     rdata = status;
      AddrIrqStatus:  rdata = 32'(irq_pending_q & irq_enable_q);
      AddrIrqEnable:  rdata = 32'(irq_enable_q);
      AddrIrqRaw:     rdata = 32'(irq_pending_q);
      AddrLoadAddrLo: rdata = load_addr_lo_q;
      AddrLoadAddrHi: rdata = 32'(load_addr_hi_q);
      AddrLoadLength: rdata = 32'(load_length_q);
      AddrLoadCmd:    rdata = 32'(load_set_id_q);
      AddrDzOffset:   rdata = {7'd0, dz_inter_q, 7'd0, dz_intra_q};
      AddrImageInfo:  rdata = {8'(MaxRateRows), 8'(RateRowBeats), 16'(RateRowW)};
      default: begin
        if (counter_sel) begin
          rdata = counter_q[counter_idx];
        end
      end
    endcase
  end

  assign prdata_o = (access && !pwrite_i) ? rdata : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(EnableBeforeAccess, psel_i && penable_i |-> $past(psel_i))
  `DTQ_ASSERT(DzIntraBounded, dz_intra_q <= DzMax)
  `DTQ_ASSERT(DzInterBounded, dz_inter_q <= DzMax)
  `DTQ_ASSERT_KNOWN(IrqKnown, irq_o)
  `DTQ_ASSERT_KNOWN(ReadyKnown, pready_o)
  `DTQ_ASSERT_KNOWN(LoadValidKnown, load_cmd_valid_o)
  `DTQ_COVER(UnmappedAccess, pslverr_o)
  `DTQ_COVER(EventOnClear, |(irq_clear & irq_events))

endmodule
