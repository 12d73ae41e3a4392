// =============================================================================
// dtq_surv_check.sv : survivor page ownership checks
// =============================================================================

`ifndef SYNTHESIS

module dtq_surv_check
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlots-1:0][1:0]                                 alloc_req_i,
    input logic [NumSlots-1:0][1:0][  BlkPagesW-1:0]                alloc_count_i,
    input logic [NumSlots-1:0][1:0]                                 alloc_gnt_o,
    input logic [NumSlots-1:0][1:0][MaxJobPages-1:0][SurvPageW-1:0] entry_pages_o,

    input logic wr_valid_i,
    input logic wr_slot_i,
    input logic wr_parity_i,

    input logic [NumSlots-1:0][1:0] entry_release_i,
    input logic [NumSlots-1:0][1:0] entry_abandon_i,

    input logic                 rd_valid_i,
    input logic [SurvPageW-1:0] rd_page_i,

    input logic                 free_valid_i,
    input logic [SurvPages-1:0] free_mask_i,
    input logic [SurvPages-1:0] free_pages_o
);

  localparam int unsigned NumEntries = NumSlots * 2;
  localparam int unsigned FreeCountW = $clog2(SurvPages + 1);
  localparam int unsigned EntryW = $clog2(NumEntries);

  // ===========================================================================
  // Page owners
  // ===========================================================================
  // Every page is free, written by one entry, or owed to the traceback. The
  // pages of a grant show on entry_pages_o from the cycle after it.
  logic [NumEntries-1:0]                gnt_q;
  logic [NumEntries-1:0][BlkPagesW-1:0] gnt_count_q;
  logic [ SurvPages-1:0]                free_q;
  logic [ SurvPages-1:0]                owed_q;
  logic [NumEntries-1:0][SurvPages-1:0] writing_q;

  logic [NumEntries-1:0]                req;
  logic [NumEntries-1:0]                gnt;
  logic [NumEntries-1:0]                release_now;
  logic [NumEntries-1:0]                abandon_now;
  logic [NumEntries-1:0][SurvPages-1:0] new_pages;
  logic [NumEntries-1:0]                new_distinct;
  logic [NumEntries-1:0][SurvPages-1:0] writing;
  logic [ SurvPages-1:0]                taken;
  logic [ SurvPages-1:0]                free_now;
  logic [ SurvPages-1:0]                writing_any;
  logic                                 writing_overlap;
  logic [FreeCountW-1:0]                free_count;
  logic                                 gnt_multi;

  assign req         = alloc_req_i;
  assign gnt         = alloc_gnt_o;
  assign release_now = entry_release_i;
  assign abandon_now = entry_abandon_i;

  always_comb begin
    taken           = '0;
    writing_any     = '0;
    writing_overlap = 1'b0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      new_pages[e]    = '0;
      new_distinct[e] = 1'b1;
      if (gnt_q[e]) begin
        for (int unsigned k = 0; k < MaxJobPages; k++) begin
          if (k < 32'(gnt_count_q[e])) begin
            if (32'(entry_pages_o[e/2][e%2][k]) >= SurvPages) begin
              new_distinct[e] = 1'b0;
            end else begin
              if (new_pages[e][entry_pages_o[e/2][e%2][k]]) begin
                new_distinct[e] = 1'b0;
              end
              new_pages[e][entry_pages_o[e/2][e%2][k]] = 1'b1;
            end
          end
        end
      end
      writing[e]      = writing_q[e] | new_pages[e];
      taken           = taken | new_pages[e];
      writing_overlap = writing_overlap || ((writing_any & writing[e]) != '0);
      writing_any     = writing_any | writing[e];
    end
    free_now = free_q & ~taken;
  end

  always_comb begin
    free_count = '0;
    for (int unsigned p = 0; p < SurvPages; p++) begin
      free_count = free_count + FreeCountW'(free_pages_o[p]);
    end
    gnt_multi = (gnt & (gnt - 1'b1)) != '0;
  end

  // Next owners: a traceback free returns owed pages, a release hands an
  // entry's pages to the traceback and an abandon returns them
  logic [ SurvPages-1:0]                free_d;
  logic [ SurvPages-1:0]                owed_d;
  logic [NumEntries-1:0][SurvPages-1:0] writing_d;

  always_comb begin
    free_d = free_now;
    owed_d = owed_q;
    if (free_valid_i) begin
      free_d = free_d | (free_mask_i & owed_q);
      owed_d = owed_d & ~free_mask_i;
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      writing_d[e] = writing[e];
      if (abandon_now[e]) begin
        free_d       = free_d | writing[e];
        writing_d[e] = '0;
      end else if (release_now[e]) begin
        owed_d       = owed_d | writing[e];
        writing_d[e] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q       <= '0;
      gnt_count_q <= '0;
      free_q      <= '1;
      owed_q      <= '0;
      writing_q   <= '0;
    end else begin
      gnt_q       <= gnt;
      gnt_count_q <= alloc_count_i;
      free_q      <= free_d;
      owed_q      <= owed_d;
      writing_q   <= writing_d;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  // A read is decided on the ports and taken into the memory's address
  // registers in the next cycle. Its page is owed to the traceback, or handed
  // over, when the read is decided, and still owed when it is taken.
  logic [SurvPages-1:0] released;
  logic                 rd_take_q;
  logic [SurvPageW-1:0] rd_take_page_q;
  logic                 rd_owed;
  logic                 rd_take_owed;

  always_comb begin
    released = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (release_now[e]) begin
        released = released | writing[e];
      end
    end
    rd_owed      = (32'(rd_page_i) < SurvPages) && (owed_q[rd_page_i] || released[rd_page_i]);
    rd_take_owed = (32'(rd_take_page_q) < SurvPages) && owed_q[rd_take_page_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_take_q      <= 1'b0;
      rd_take_page_q <= '0;
    end else begin
      rd_take_q      <= rd_valid_i;
      rd_take_page_q <= rd_page_i;
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  // A write lands in the macros in the cycle after it is presented. The
  // entry is not released in a cycle it writes, so its pages are not yet owed
  // when the write lands, and no other entry holds them then. An abandon may
  // return them in the cycle of the write, and they can be granted again
  // from the cycle the write lands.
  logic [   EntryW-1:0] wr_entry;
  logic                 land_q;
  logic [   EntryW-1:0] land_entry_q;
  logic [SurvPages-1:0] land_pages_q;
  logic [SurvPages-1:0] land_others;

  assign wr_entry = {wr_slot_i, wr_parity_i};

  always_comb begin
    land_others = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (e != 32'(land_entry_q)) begin
        land_others = land_others | writing[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q       <= 1'b0;
      land_entry_q <= '0;
      land_pages_q <= '0;
    end else begin
      land_q       <= wr_valid_i;
      land_entry_q <= wr_entry;
      land_pages_q <= writing[wr_entry];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  SurvGrantOne :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_multi);
  SurvGrantRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req) == '0);
  SurvGrantPagesFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (taken & ~free_q) == '0);
  SurvGrantPagesDistinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &new_distinct);
  SurvOneOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !writing_overlap && ((writing_any & owed_q) == '0));
  SurvFreeShown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_pages_o == free_now);
  SurvReadOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_i || rd_owed);
  SurvReadTakenOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_take_q || rd_take_owed);
  SurvWriteNotReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_valid_i || !release_now[wr_entry]);
  SurvWriteLandsUnowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !land_q || ((land_pages_q & (owed_q | land_others)) == '0));
  SurvGrantWhenFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(|req) || (32'(free_count) < MaxJobPages) || (|gnt));

endmodule

`endif
