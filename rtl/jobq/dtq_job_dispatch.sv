// =============================================================================
// dtq_job_dispatch.sv : slot choice, ring reservation and dispatch offer
// =============================================================================

`include "dtq_assert.svh"

module dtq_job_dispatch
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Candidate at the dispatch pointer
    input  logic                       cand_valid_i,
    input  logic          [JobIdW-1:0] cand_job_i,
    input  logic          [  CgIdxW:0] cand_tiles_i,
    input  logic                       cand_reported_i,
    input  dtq_blk_info_t              cand_info_i,
    output logic                       choose_o,

    // Offer register
    output logic                 busy_o,
    output logic                 fire_o,
    output logic [   JobIdW-1:0] offer_job_o,
    output logic [    LaneW-1:0] offer_lane_o,
    output logic [RingAddrW-1:0] offer_base_o,

    // Job parameters and scaling-list ids
    input logic                   qp_resp_valid_i,
    input logic     [ JobIdW-1:0] qp_resp_job_i,
    input dtq_job_t               qp_resp_i,
    input logic                   admit_i,
    input logic     [ JobIdW-1:0] admit_job_i,
    input logic                   admit_ts_i,
    input logic     [        4:0] admit_list_id_i,
    input logic     [NumJobs-1:0] job_bank_i,

    // Lane slots
    output logic              [NumLaneSlots-1:0] disp_valid_o,
    input  logic              [NumLaneSlots-1:0] disp_ready_i,
    output dtq_dispatch_t                        disp_o,
    output logic                                 disp_reported_o,
    output dtq_scaling_list_t                    disp_list_o,
    input  logic              [      StageW-1:0] slot_left_i    [NumLaneSlots],

    // Scaling list read
    output logic                    sl_rd_en_o,
    output logic                    sl_rd_bank_o,
    output logic              [4:0] sl_rd_id_o,
    input  dtq_scaling_list_t       sl_rd_list_i,

    // Result-ring reservation
    input  logic [RingCountW-1:0] ring_free_i         [NumLanes],
    input  logic [ RingAddrW-1:0] ring_base_i         [NumLanes],
    output logic                  ring_reserve_valid_o,
    output logic [     LaneW-1:0] ring_reserve_lane_o,
    output logic [RingCountW-1:0] ring_reserve_tiles_o
);

  localparam int unsigned TilesW = CgIdxW + 1;
  localparam int unsigned JobW = $bits(dtq_job_t);
  localparam int unsigned KeyW = StageW + RingCountW;

  // ===========================================================================
  // State
  // ===========================================================================
  logic          [NumLaneSlots-1:0] disp_valid_q;
  logic          [      JobIdW-1:0] disp_job_q;
  logic                             disp_reported_q;
  dtq_blk_info_t                    disp_info_q;
  logic          [   RingAddrW-1:0] disp_base_q;
  logic          [       LaneW-1:0] disp_lane_q;
  logic          [      TilesW-1:0] disp_tiles_q;
  logic                             reserve_valid_q;
  logic          [       LaneW-1:0] reserve_lane_q;
  logic          [      TilesW-1:0] reserve_tiles_q;
  logic          [  RingCountW-1:0] pend_tiles_q    [    NumLanes];
  logic          [     NumJobs-1:0] list_flat_q;
  logic          [             4:0] list_id_q       [     NumJobs];
  logic                             list_flat_rd_q;

  // ===========================================================================
  // Offer status
  // ===========================================================================
  logic                             disp_busy;
  logic                             disp_fire;
  logic                             disp_open;
  logic                             disp_choose;
  logic          [  RingCountW-1:0] lane_free       [    NumLanes];
  logic          [   RingAddrW-1:0] lane_base       [    NumLanes];
  logic          [  RingCountW-1:0] pend_base       [    NumLanes];
  logic          [  RingCountW-1:0] pend_tiles_d    [    NumLanes];
  logic          [        KeyW-1:0] slot_key        [NumLaneSlots];
  logic          [NumLaneSlots-1:0] slot_beaten     [NumLaneSlots];
  logic          [NumLaneSlots-1:0] slot_ok;
  logic          [NumLaneSlots-1:0] slot_sel;
  logic                             slot_found;
  logic          [    NumLanes-1:0] lane_hot;
  logic          [       LaneW-1:0] lane_sel;
  logic          [   RingAddrW-1:0] base_sel;
  logic          [      JobIdW-1:0] params_raddr;
  logic          [        JobW-1:0] params_rdata;

  assign disp_busy = |disp_valid_q;
  assign disp_fire = |(disp_valid_q & disp_ready_i);
  assign disp_open = !disp_busy || disp_fire;

  // ===========================================================================
  // Ring space
  // ===========================================================================
  // A reservation shows in ring_free_i and ring_base_i only from the cycle after
  // its pulse, so the tiles of jobs chosen but not yet shown are held per lane
  // and taken off here.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_free[l] = ring_free_i[l] - pend_tiles_q[l];
      lane_base[l] = ring_base_i[l] + RingAddrW'(pend_tiles_q[l]);
    end
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================
  // Eligible slots, the slot taking the offer of this cycle excluded
  always_comb begin
    for (int unsigned s = 0; s < NumLaneSlots; s++) begin
      slot_ok[s]  = disp_ready_i[s] && !disp_valid_q[s]
                 && (lane_free[s/NumSlots] >= RingCountW'(cand_tiles_i));
      slot_key[s] = {slot_left_i[s], ~lane_free[s/NumSlots]};
    end
  end

  // Fewest positions left, then the most ring space, then the lower index. Every
  // pair of slots is compared at once, so the path is one compare deep.
  always_comb begin
    logic lower_wins;
    for (int unsigned a = 0; a < NumLaneSlots; a++) begin
      slot_beaten[a] = '0;
    end
    for (int unsigned a = 0; a < NumLaneSlots; a++) begin
      for (int unsigned b = a + 1; b < NumLaneSlots; b++) begin
        lower_wins        = (slot_key[a] <= slot_key[b]);
        slot_beaten[b][a] = slot_ok[a] && lower_wins;
        slot_beaten[a][b] = slot_ok[b] && !lower_wins;
      end
    end
    for (int unsigned a = 0; a < NumLaneSlots; a++) begin
      slot_sel[a] = slot_ok[a] && !(|slot_beaten[a]);
    end
  end

  assign slot_found = |slot_ok;

  always_comb begin
    lane_sel = '0;
    base_sel = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_hot[l] = |slot_sel[l*NumSlots+:NumSlots];
      lane_sel    = lane_sel | (lane_hot[l] ? LaneW'(l) : '0);
      base_sel    = base_sel | (lane_hot[l] ? lane_base[l] : '0);
    end
  end

  // The next job is chosen in the cycle the offer register empties
  assign disp_choose = cand_valid_i && disp_open && slot_found;

  // Pending reservations: added at the choice, dropped in the cycle of the pulse
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pend_base[l] = pend_tiles_q[l];
      if (reserve_valid_q && (reserve_lane_q == LaneW'(l))) begin
        pend_base[l] = pend_tiles_q[l] - RingCountW'(reserve_tiles_q);
      end
      pend_tiles_d[l] = (disp_choose && lane_hot[l]) ? pend_base[l] + RingCountW'(cand_tiles_i)
                                                      : pend_base[l];
    end
  end

  // ===========================================================================
  // Parameter store and offer register
  // ===========================================================================
  // Read in the cycle of the choice. While an offer waits, the offered job is
  // read again, so disp_o stays stable.
  assign params_raddr = (disp_busy && !disp_fire) ? disp_job_q : cand_job_i;

  dtq_ram_1r1w #(
      .Depth(NumJobs),
      .Width(JobW)
  ) u_params (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (qp_resp_valid_i),
      .waddr_i(qp_resp_job_i),
      .wdata_i(qp_resp_i),
      .re_i   (1'b1),
      .raddr_i(params_raddr),
      .rdata_o(params_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q    <= '0;
      disp_job_q      <= '0;
      disp_reported_q <= 1'b0;
      disp_info_q     <= '0;
      disp_base_q     <= '0;
      disp_lane_q     <= '0;
      disp_tiles_q    <= '0;
      reserve_valid_q <= 1'b0;
      reserve_lane_q  <= '0;
      reserve_tiles_q <= '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pend_tiles_q[l] <= '0;
      end
    end else begin
      reserve_valid_q <= disp_fire;
      if (disp_fire) begin
        reserve_lane_q  <= disp_lane_q;
        reserve_tiles_q <= disp_tiles_q;
      end
      if (disp_choose) begin
        disp_valid_q    <= slot_sel;
        disp_job_q      <= cand_job_i;
        disp_reported_q <= cand_reported_i;
        disp_info_q     <= cand_reported_i ? cand_info_i : '0;
        disp_base_q     <= base_sel;
        disp_lane_q     <= lane_sel;
        disp_tiles_q    <= cand_tiles_i;
      end else if (disp_fire) begin
        disp_valid_q <= '0;
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        pend_tiles_q[l] <= pend_tiles_d[l];
      end
    end
  end

  always_comb begin
    disp_o           = '0;
    disp_o.job       = disp_job_q;
    disp_o.params    = params_rdata;
    disp_o.info      = disp_info_q;
    disp_o.ring_base = disp_base_q;
  end

  // ===========================================================================
  // Scaling lists
  // ===========================================================================
  // List of each entry, flat for transform skip and the ids above 27
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_flat_q <= '1;
      for (int unsigned j = 0; j < NumJobs; j++) begin
        list_id_q[j] <= '0;
      end
    end else if (admit_i) begin
      list_flat_q[admit_job_i] <= admit_ts_i || (32'(admit_list_id_i) >= NumScalingLists);
      list_id_q[admit_job_i]   <= admit_list_id_i;
    end
  end

  // Read beside the parameters and held the same way. A flat job reads nothing
  // and is sent weights of 16. The job's bank stays busy until it retires, so
  // the loader cannot change the list under an offer.
  dtq_scaling_list_t flat_list;

  assign sl_rd_en_o   = !list_flat_q[params_raddr];
  assign sl_rd_bank_o = job_bank_i[params_raddr];
  assign sl_rd_id_o   = list_id_q[params_raddr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_flat_rd_q <= 1'b1;
    end else begin
      list_flat_rd_q <= list_flat_q[params_raddr];
    end
  end

  always_comb begin
    flat_list.dc     = WeightW'(16);
    flat_list.weight = {ListEntries{WeightW'(16)}};
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign disp_list_o          = list_flat_rd_q ? flat_list : sl_rd_list_i;
  assign disp_valid_o         = disp_valid_q;
  assign disp_reported_o      = disp_reported_q;
  assign ring_reserve_valid_o = reserve_valid_q;
  assign ring_reserve_lane_o  = reserve_lane_q;
  assign ring_reserve_tiles_o = RingCountW'(reserve_tiles_q);

  assign choose_o             = disp_choose;
  assign busy_o               = disp_busy;
  assign fire_o               = disp_fire;
  assign offer_job_o          = disp_job_q;
  assign offer_lane_o         = disp_lane_q;
  assign offer_base_o         = disp_base_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [RingAddrW-1:0] reserve_base_q;
  logic [ NumLanes-1:0] pend_nonzero;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pend_nonzero[l] = (pend_tiles_q[l] != '0);
    end
  end

  // Base of the reservation raised in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_base_q <= '0;
    end else if (disp_fire) begin
      reserve_base_q <= disp_base_q;
    end
  end
`endif

  // Handshakes
  for (genvar s = 0; s < NumLaneSlots; s++) begin : g_disp_assert
    `DTQ_ASSERT_HANDSHAKE(DispHandshake, disp_valid_o[s], disp_ready_i[s], disp_o)
    `DTQ_ASSERT_HANDSHAKE(DispReportedHandshake, disp_valid_o[s], disp_ready_i[s], disp_reported_o)
  end
  `DTQ_ASSERT(DispOneSlot, $onehot0(disp_valid_o))
  for (genvar s = 0; s < NumLaneSlots; s++) begin : g_list_assert
    `DTQ_ASSERT_HANDSHAKE(DispListHandshake, disp_valid_o[s], disp_ready_i[s], disp_list_o)
  end

  // One list per dispatch: the offered job's list is read while its offer waits
  `DTQ_ASSERT(
      ListReadOfOffer,
      disp_busy && !disp_fire |-> (sl_rd_en_o == !list_flat_q[disp_job_q]) && (!sl_rd_en_o || ((sl_rd_id_o == list_id_q[disp_job_q]) && (sl_rd_bank_o == job_bank_i[disp_job_q]))))
  `DTQ_ASSERT(
      ListReadOfChoice,
      disp_choose |-> (sl_rd_en_o == !list_flat_q[cand_job_i]) && (!sl_rd_en_o || (sl_rd_id_o == list_id_q[cand_job_i])))
  `DTQ_ASSERT(ListFlatOfOffer, disp_busy |-> (list_flat_rd_q == list_flat_q[disp_job_q]))
  `DTQ_ASSERT(ListIdInRange, sl_rd_en_o |-> (32'(sl_rd_id_o) < NumScalingLists))
  `DTQ_ASSERT_KNOWN(ListReadKnown, sl_rd_en_o)

  // Slot choice and rate
  `DTQ_ASSERT(DispOnePerCycle, $onehot0(disp_valid_o & disp_ready_i))
  `DTQ_ASSERT(DispChoiceOneSlot, disp_choose |-> $onehot(slot_sel) && ((slot_sel & ~slot_ok) == '0))
  `DTQ_ASSERT(DispNotToOfferedSlot, disp_choose |-> ((slot_sel & disp_valid_q) == '0))

  // Result-ring reservations: at the ring's base, never beyond its free space
  // even with several jobs chosen for one lane in a row
  `DTQ_ASSERT(ReserveFits,
              ring_reserve_valid_o |-> ring_reserve_tiles_o <= ring_free_i[ring_reserve_lane_o])
  `DTQ_ASSERT(ReserveAtBase,
              ring_reserve_valid_o |-> ring_base_i[ring_reserve_lane_o] == reserve_base_q)
  for (genvar l = 0; l < NumLanes; l++) begin : g_ring_assert
    `DTQ_ASSERT(PendingFits, pend_tiles_q[l] <= ring_free_i[l])
  end

  // Cover points
  `DTQ_COVER(CoverDispBackToBack, disp_fire && disp_choose)
  `DTQ_COVER(CoverDispOfferHeld, disp_busy && !disp_fire)
  `DTQ_COVER(CoverPendingSameLane, disp_choose && |(lane_hot & pend_nonzero))

endmodule
