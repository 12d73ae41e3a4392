// =============================================================================
// dtq_survivor_mem.sv : survivor page pool, free list and RAM
// =============================================================================

`include "dtq_assert.svh"

module dtq_survivor_mem
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Page allocation per block entry, one grant per cycle
    input  logic [NumSlots-1:0][1:0]                                 alloc_req_i,
    input  logic [NumSlots-1:0][1:0][  BlkPagesW-1:0]                alloc_count_i,
    output logic [NumSlots-1:0][1:0]                                 alloc_gnt_o,
    output logic [NumSlots-1:0][1:0][MaxJobPages-1:0][SurvPageW-1:0] entry_pages_o,

    // Stage writes from the loop, in order within a block
    input logic          wr_valid_i,
    input logic          wr_slot_i,
    input logic          wr_parity_i,
    input logic          wr_last_i,
    input dtq_surv_rec_t wr_rec_i,

    // Block pushed to traceback, or abandoned with nothing in flight
    input logic [NumSlots-1:0][1:0] entry_release_i,
    input logic [NumSlots-1:0][1:0] entry_abandon_i,

    // Traceback reads, one row pair of a page, taken a cycle later
    input  logic                            rd_valid_i,
    input  logic          [  SurvPageW-1:0] rd_page_i,
    input  logic          [   SurvRowW-2:0] rd_pair_i,
    output dtq_surv_rec_t [TbBeatItems-1:0] rd_data_o,

    // Pages returned by traceback
    input logic                 free_valid_i,
    input logic [SurvPages-1:0] free_mask_i,

    // Lane idle, for the leak check
    input  logic                 idle_i,
    output logic [SurvPages-1:0] free_pages_o
);

  localparam int unsigned FreeCountW = $clog2(SurvPages + 1);
  localparam int unsigned NumEntries = NumSlots * 2;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned PagePairs = SurvPageRows / 2;
  localparam int unsigned BankDepth = SurvPages * PagePairs;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  // ---------------------------------------------------------------------------
  // Page ownership
  // ---------------------------------------------------------------------------
  // Entry e is slot e / 2, parity e % 2. A page is free, written by exactly
  // one entry, or owed to the traceback.
  logic [  SurvPages-1:0]                                 free_q;
  logic [  SurvPages-1:0]                                 free_d;
  logic [ NumEntries-1:0][  SurvPages-1:0]                writing_q;
  logic [  SurvPages-1:0]                                 owed_q;
  logic [  SurvPages-1:0]                                 owed_d;
  logic [ NumEntries-1:0][MaxJobPages-1:0][SurvPageW-1:0] pages_q;
  logic [ FreeCountW-1:0]                                 free_count;
  logic [     EntryW-1:0]                                 rr_q;
  logic [     EntryW-1:0]                                 gnt_entry;
  logic                                                   gnt_slot;
  logic                                                   gnt_par;
  logic [  BlkPagesW-1:0]                                 gnt_count;
  logic                                                   gnt_valid;
  logic [MaxJobPages-1:0][  SurvPageW-1:0]                pick;
  logic [  SurvPages-1:0]                                 pick_mask;

  always_comb begin
    free_count = '0;
    for (int p = 0; p < SurvPages; p++) begin
      free_count = free_count + FreeCountW'(free_q[p]);
    end
  end

  // Round robin from the entry after the last grant; the chosen entry waits
  // for enough free pages, so a large block is not passed over for ever
  always_comb begin
    logic found;
    found     = 1'b0;
    gnt_entry = rr_q;
    for (int k = 0; k < NumEntries; k++) begin
      logic [EntryW-1:0] e;
      e = rr_q + EntryW'(k);
      if (!found && alloc_req_i[e[EntryW-1:1]][e[0]]) begin
        found     = 1'b1;
        gnt_entry = e;
      end
    end
    gnt_slot  = gnt_entry[EntryW-1:1];
    gnt_par   = gnt_entry[0];
    gnt_count = alloc_count_i[gnt_slot][gnt_par];
    gnt_valid = found && (free_count >= FreeCountW'(gnt_count));
  end

  // Lowest free pages, one priority encoder per page of the block
  always_comb begin
    logic [SurvPages-1:0] avail;
    avail     = free_q;
    pick      = '0;
    pick_mask = '0;
    for (int i = 0; i < MaxJobPages; i++) begin
      logic found;
      found = 1'b0;
      for (int p = 0; p < SurvPages; p++) begin
        if (!found && avail[p]) begin
          found   = 1'b1;
          pick[i] = SurvPageW'(p);
        end
      end
      if (found && (i < 32'(gnt_count))) begin
        avail[pick[i]]     = 1'b0;
        pick_mask[pick[i]] = 1'b1;
      end
    end
  end

  // Pages returned, by traceback or by an abandon, pages owed, and pages taken
  always_comb begin
    free_d = free_q;
    owed_d = owed_q;
    if (free_valid_i) begin
      free_d = free_d | free_mask_i;
      owed_d = owed_d & ~free_mask_i;
    end
    for (int e = 0; e < NumEntries; e++) begin
      if (entry_abandon_i[e/2][e%2]) begin
        free_d = free_d | writing_q[e];
      end else if (entry_release_i[e/2][e%2]) begin
        owed_d = owed_d | writing_q[e];
      end
    end
    if (gnt_valid) begin
      free_d = free_d & ~pick_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q    <= '1;
      writing_q <= '0;
      owed_q    <= '0;
      pages_q   <= '0;
      rr_q      <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (entry_abandon_i[e/2][e%2] || entry_release_i[e/2][e%2]) begin
          writing_q[e] <= '0;
        end
      end
      if (gnt_valid) begin
        writing_q[gnt_entry] <= pick_mask;
        pages_q[gnt_entry]   <= pick;
        rr_q                 <= gnt_entry + 1'b1;
      end
      free_q <= free_d;
      owed_q <= owed_d;
    end
  end

  always_comb begin
    logic [NumEntries-1:0] gnt;
    gnt            = '0;
    gnt[gnt_entry] = gnt_valid;
    alloc_gnt_o    = gnt;
  end

  assign entry_pages_o = pages_q;
  assign free_pages_o  = free_q;

  // ---------------------------------------------------------------------------
  // Stage packing, four stages per row
  // ---------------------------------------------------------------------------
  // The blocks of a slot write in turn, so the packing row is per slot while
  // the stage count is per entry. A grant restarts the count, because an
  // abandoned block can stop in mid-row.
  logic          [   NumEntries-1:0][       StageW-1:0] stage_q;
  dtq_surv_rec_t [     NumSlots-1:0][SurvRowStages-2:0] pack_q;
  logic          [       EntryW-1:0]                    wr_entry;
  logic          [       StageW-1:0]                    wr_stage;
  logic          [              1:0]                    wr_lane;
  logic          [    SurvPageW-1:0]                    wr_page;
  logic                                                 row_done;
  logic          [    BankAddrW-1:0]                    ram_waddr;
  logic          [    BankAddrW-1:0]                    ram_raddr;
  logic          [              1:0]                    ram_we;
  dtq_surv_rec_t [SurvRowStages-1:0]                    ram_wdata;

  assign wr_entry  = {wr_slot_i, wr_parity_i};
  assign wr_stage  = stage_q[wr_entry];
  assign wr_lane   = wr_stage[1:0];
  assign wr_page   = pages_q[wr_entry][wr_stage[9:8]];
  assign row_done  = wr_valid_i && (wr_lane == 2'd3 || wr_last_i);
  assign ram_waddr = BankAddrW'(wr_page) * BankAddrW'(PagePairs) + BankAddrW'(wr_stage[7:3]);
  assign ram_raddr = BankAddrW'(rd_page_i) * BankAddrW'(PagePairs) + BankAddrW'(rd_pair_i);

  // Even rows in bank 0, odd rows in bank 1
  assign ram_we[0] = row_done && !wr_stage[2];
  assign ram_we[1] = row_done && wr_stage[2];

  always_comb begin
    for (int j = 0; j < SurvRowStages - 1; j++) begin
      ram_wdata[j] = pack_q[wr_slot_i][j];
    end
    ram_wdata[SurvRowStages-1] = wr_rec_i;
    ram_wdata[wr_lane]         = wr_rec_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      if (wr_valid_i) begin
        stage_q[wr_entry] <= wr_last_i ? '0 : wr_stage + 1'b1;
      end
      if (gnt_valid) begin
        stage_q[gnt_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_lane != 2'd3) begin
      pack_q[wr_slot_i][wr_lane] <= wr_rec_i;
    end
  end

  // Both banks read the same pair, so one read returns eight stages. Read
  // and write are each held once per macro column before they reach the
  // macros, because one gate could not drive the address pins of every macro.
  // Both ports are late by the same cycle, so a row pair written before the
  // cycle a read is decided is in the macro when the read is taken.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    dtq_ram_1r1w #(
        .Depth     (BankDepth),
        .Width     (SurvWordW),
        .WriteStage(1'b1),
        .ReadStage (1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we[bank]),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata),
        .re_i   (rd_valid_i),
        .raddr_i(ram_raddr),
        .rdata_o(rd_data_o[bank*SurvRowStages+:SurvRowStages])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [SurvPages-1:0] writing_any;
  logic                 writing_overlap;
  logic [SurvPages-1:0] released;
  logic                 land_valid_q;
  logic [   EntryW-1:0] land_entry_q;
  logic [SurvPageW-1:0] land_page_q;

  // A traceback may read a block's pages in the cycle they are handed over
  always_comb begin
    released = '0;
    for (int e = 0; e < NumEntries; e++) begin
      if (entry_release_i[e/2][e%2]) begin
        released = released | writing_q[e];
      end
    end
  end

  always_comb begin
    writing_any     = '0;
    writing_overlap = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      writing_overlap = writing_overlap || ((writing_any & writing_q[e]) != '0);
      writing_any     = writing_any | writing_q[e];
    end
  end

  // Row write in the write stage, landing in the macros this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_entry_q <= '0;
      land_page_q  <= '0;
    end else begin
      land_valid_q <= row_done;
      land_entry_q <= wr_entry;
      land_page_q  <= wr_page;
    end
  end

  // An entry is never released in a cycle it writes, so its last row lands
  // before the traceback's first read is taken. An abandoned entry's last
  // row may land while its page is free, but not after the page is granted.
  `DTQ_ASSERT(WriteOwnPage, wr_valid_i |-> writing_q[wr_entry][wr_page])
  `DTQ_ASSERT(WriteNotOwed, row_done |-> !owed_q[wr_page] && !free_q[wr_page])
  `DTQ_ASSERT(WriteNotReleased, wr_valid_i |-> !entry_release_i[wr_slot_i][wr_parity_i])
  `DTQ_ASSERT(
      LandInOwnPage,
      land_valid_q |-> !owed_q[land_page_q] && (writing_q[land_entry_q][land_page_q] || free_q[land_page_q]))
  `DTQ_ASSERT(ReadOwedPage, rd_valid_i |-> owed_q[rd_page_i] || released[rd_page_i])
  `DTQ_ASSERT(ReadPageKept, rd_valid_i && free_valid_i |-> !free_mask_i[rd_page_i])
  `DTQ_ASSERT(ReadNotBeingWritten,
              row_done && rd_valid_i |-> (wr_page != rd_page_i) || (wr_stage[7:3] != rd_pair_i))
  `DTQ_ASSERT(FreeOwedPage, free_valid_i |-> ((free_mask_i & ~owed_q) == '0))
  `DTQ_ASSERT(
      OwnersDisjoint,
      !writing_overlap && ((writing_any & owed_q) == '0) && (((writing_any | owed_q) & free_q) == '0))
  `DTQ_ASSERT(NoPageLost, (free_q | owed_q | writing_any) == '1)
  `DTQ_ASSERT(AllFreeWhenIdle, idle_i |-> free_q == '1)
  `DTQ_ASSERT(
      AllocInRange,
      alloc_req_i[gnt_slot][gnt_par] |-> (gnt_count != '0) && (32'(gnt_count) <= MaxJobPages))
  `DTQ_ASSERT(NoRequestWhileWriting, alloc_req_i[gnt_slot][gnt_par] |-> writing_q[gnt_entry] == '0)
  `DTQ_ASSERT(ReleaseOrAbandon, (entry_release_i & entry_abandon_i) == '0)
  `DTQ_ASSERT(
      NoGrantToLeaving,
      gnt_valid |-> !entry_release_i[gnt_slot][gnt_par] && !entry_abandon_i[gnt_slot][gnt_par])
  `DTQ_ASSERT_KNOWN(GrantKnown, alloc_gnt_o)

endmodule
