// =============================================================================
// dtq_jobq_tb.sv : unit testbench of the job queue and dispatcher
// =============================================================================

`timescale 1ns / 1ps

module dtq_jobq_tb;
  import dtq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int QpEarlyLatency = 3;
  localparam int QpFullGap = 4;
  localparam int RetireTimeout = 20000;

  // One transfer on the dispatch port
  typedef struct {
    int cycle;
    int slot;
    int job;
    int tag;
    int base;
  } disp_rec_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                   clk;
  logic                                   rst_n;

  logic                                   desc_valid;
  logic                                   desc_ready;
  dtq_desc_t                              desc;
  logic                                   cancel_valid;
  logic                                   cancel_ready;
  logic              [          TagW-1:0] cancel_tag;
  logic                                   qp_req_valid;
  logic              [        JobIdW-1:0] qp_req_job;
  dtq_desc_t                              qp_req_desc;
  logic                                   qp_req_bank;
  logic                                   qp_early_valid;
  logic              [        JobIdW-1:0] qp_early_job;
  dtq_qp_early_t                          qp_early;
  logic                                   qp_resp_valid;
  logic              [        JobIdW-1:0] qp_resp_job;
  dtq_job_t                               qp_resp;
  logic                                   blk_job_valid;
  dtq_blk_job_t                           blk_job;
  logic                                   blk_start_valid;
  logic              [        JobIdW-1:0] blk_start_job;
  logic                                   disp_reported;
  logic                                   blk_done_valid;
  logic              [        JobIdW-1:0] blk_done_job;
  logic                                   blk_done_len_err;
  dtq_blk_info_t                          blk_done_info;
  logic                                   pages_freed_valid;
  logic              [    PageCountW-1:0] pages_freed_count;
  logic                                   cancel_free_valid;
  logic              [        JobIdW-1:0] cancel_free_job;
  logic              [  NumLaneSlots-1:0] disp_valid;
  logic              [  NumLaneSlots-1:0] disp_ready;
  dtq_dispatch_t                          disp;
  dtq_scaling_list_t                      disp_list;
  logic                                   sl_rd_en;
  logic                                   sl_rd_bank;
  logic              [               4:0] sl_rd_id;
  dtq_scaling_list_t                      sl_rd_list;
  logic              [        StageW-1:0] slot_left          [NumLaneSlots];
  logic              [    RingCountW-1:0] ring_free          [    NumLanes];
  logic              [     RingAddrW-1:0] ring_base          [    NumLanes];
  logic                                   ring_reserve_valid;
  logic              [         LaneW-1:0] ring_reserve_lane;
  logic              [    RingCountW-1:0] ring_reserve_tiles;
  logic                                   abandon_valid;
  logic              [        JobIdW-1:0] abandon_job;
  logic                                   lane_abandon_valid [    NumLanes];
  logic              [        JobIdW-1:0] lane_abandon_job   [    NumLanes];
  logic              [       NumJobs-1:0] jobs_held;
  dtq_job_out_t                           job_info           [     NumJobs];
  logic              [        JobIdW-1:0] head;
  logic              [        JobIdW-1:0] tail;
  logic              [       NumJobs-1:0] commit;
  logic              [       NumJobs-1:0] stream_done        [           3];
  logic                                   retire_valid;
  logic              [        JobIdW-1:0] retire_job;
  dtq_bank_state_t                        bank_state         [    NumBanks];
  dtq_slice_params_t                      slice_params       [    NumBanks];
  logic                                   active_bank;
  logic                                   swap;
  logic              [      NumBanks-1:0] bank_busy;
  logic                                   cancel_done;
  logic                                   cancel_drop;
  logic              [JobErrorCountW-1:0] job_error;

  dtq_job_queue u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cancel_valid_i      (cancel_valid),
      .cancel_ready_o      (cancel_ready),
      .cancel_tag_i        (cancel_tag),
      .qp_req_valid_o      (qp_req_valid),
      .qp_req_job_o        (qp_req_job),
      .qp_req_desc_o       (qp_req_desc),
      .qp_req_bank_o       (qp_req_bank),
      .qp_early_valid_i    (qp_early_valid),
      .qp_early_job_i      (qp_early_job),
      .qp_early_i          (qp_early),
      .qp_resp_valid_i     (qp_resp_valid),
      .qp_resp_job_i       (qp_resp_job),
      .qp_resp_i           (qp_resp),
      .blk_job_valid_o     (blk_job_valid),
      .blk_job_o           (blk_job),
      .blk_start_valid_i   (blk_start_valid),
      .blk_start_job_i     (blk_start_job),
      .blk_done_valid_i    (blk_done_valid),
      .blk_done_job_i      (blk_done_job),
      .blk_done_len_err_i  (blk_done_len_err),
      .blk_done_info_i     (blk_done_info),
      .pages_freed_valid_i (pages_freed_valid),
      .pages_freed_count_i (pages_freed_count),
      .cancel_free_valid_o (cancel_free_valid),
      .cancel_free_job_o   (cancel_free_job),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        (disp_ready),
      .disp_o              (disp),
      .disp_reported_o     (disp_reported),
      .disp_list_o         (disp_list),
      .slot_left_i         (slot_left),
      .sl_rd_en_o          (sl_rd_en),
      .sl_rd_bank_o        (sl_rd_bank),
      .sl_rd_id_o          (sl_rd_id),
      .sl_rd_list_i        (sl_rd_list),
      .ring_free_i         (ring_free),
      .ring_base_i         (ring_base),
      .ring_reserve_valid_o(ring_reserve_valid),
      .ring_reserve_lane_o (ring_reserve_lane),
      .ring_reserve_tiles_o(ring_reserve_tiles),
      .abandon_valid_o     (abandon_valid),
      .abandon_job_o       (abandon_job),
      .lane_abandon_valid_o(lane_abandon_valid),
      .lane_abandon_job_o  (lane_abandon_job),
      .jobs_held_i         (jobs_held),
      .job_info_o          (job_info),
      .head_o              (head),
      .tail_o              (tail),
      .commit_i            (commit),
      .stream_done_i       (stream_done),
      .retire_valid_o      (retire_valid),
      .retire_job_o        (retire_job),
      .bank_state_i        (bank_state),
      .slice_params_i      (slice_params),
      .active_bank_o       (active_bank),
      .swap_o              (swap),
      .bank_busy_o         (bank_busy),
      .cancel_done_o       (cancel_done),
      .cancel_drop_o       (cancel_drop),
      .job_error_o         (job_error)
  );

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int passed;
  int failed;
  int cycle;

  task automatic check(input bit cond, input string msg);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [cycle %0d] %s", cycle, msg);
    end
  endtask

  // ===========================================================================
  // Reference view of the ring, written from the interface document
  // ===========================================================================
  bit                [   TagW-1:0] m_tag             [     NumJobs];
  bit                              m_valid           [     NumJobs];
  dtq_status_e                     m_status          [     NumJobs];
  bit                              m_bank            [     NumJobs];
  bit                              m_bound           [     NumJobs];
  int                              m_pages           [     NumJobs];
  int                              m_tiles           [     NumJobs];
  bit                              m_ann             [     NumJobs];
  bit                              m_handed          [     NumJobs];
  bit                              m_blkdone         [     NumJobs];
  bit                              m_started         [     NumJobs];
  bit                              m_disp            [     NumJobs];
  int                              m_lane            [     NumJobs];
  bit                              m_committed       [     NumJobs];
  bit                              m_abandon_exp     [     NumJobs];
  bit                              m_abandon_got     [     NumJobs];
  int                              m_status_at       [     NumJobs];
  int                              m_abandon_at      [     NumJobs];
  int                              m_owed_cycles     [     NumJobs];
  bit                              m_done            [     NumJobs];
  int                              m_done_at         [     NumJobs] [3];
  dtq_job_t                        m_params          [     NumJobs];
  dtq_qp_early_t                   m_early           [     NumJobs];
  bit                              m_early_seen      [     NumJobs];
  bit                              m_full            [     NumJobs];
  dtq_blk_info_t                   m_info            [     NumJobs];
  bit                [        1:0] m_ann_joint       [     NumJobs];
  dtq_desc_t                       m_desc            [     NumJobs];
  int                              m_head;
  int                              m_tail;
  int                              m_count;
  bit                              m_active;
  int                              m_credits;
  int                              m_bank_cnt        [    NumBanks];

  dtq_desc_t                       accepted_q        [           $];
  int                              issue_tags        [           $];
  int                              retire_tags       [           $];
  int                              want_src_q        [           $];
  int                              want_acc_q        [           $];
  int                              cancelled_seen;
  int                              drops_seen;
  int                              dones_seen;
  int                              abandons_seen;
  int                              self_returns;
  int                              cfree_seen;
  int                              base_cancelled;
  int                              base_drops;
  int                              base_abandons;
  int                              errors_seen;
  int                              joint_ok_seen;
  int                              joint_ann_seen;
  int                              joint_drop_seen;
  int                              joint_reuse_seen;

  // Values of the cycle in progress (s_) and of the cycle before (p_)
  bit                              s_valid           [     NumJobs];
  bit                [   TagW-1:0] s_tag             [     NumJobs];
  bit                              s_active;
  dtq_bank_state_t                 s_bank_state      [    NumBanks];
  dtq_slice_params_t               s_slice           [    NumBanks];
  int                              s_tail;
  bit                              s_swap;
  logic              [NumJobs-1:0] s_jobs_held;
  logic              [NumJobs-1:0] p_jobs_held;

  // Dispatcher model: pointer, offer on the port and reservations that do not
  // show in ring_free yet
  bit                              m_issued          [     NumJobs];
  int                              m_dptr;
  int                              m_offer_slot;
  int                              m_offer_job;
  int                              m_offer_base;
  bit                              m_offer_new;
  bit                              m_offer_rep;
  dtq_blk_info_t                   m_offer_info;
  bit                              offer_new_now;
  int                              m_pend            [    NumLanes];
  bit                              pulse_valid;
  int                              pulse_lane;
  int                              pulse_tiles;

  // Directed checks of the port rates
  disp_rec_t                       disp_log          [           $];
  int                              retire_cycle      [int];
  int                              adm_due_q         [           $];
  bit                              ready_script      [           $];
  bit                              admit_script      [           $];
  bit                              script_on;
  int                              script_step;
  int                              script_taken;
  int                              script_base;
  int                              accepts_total;

  // Registered pulses expected in the next cycle
  bit                              exp_done;
  bit                              exp_cfree;
  int                              exp_cfree_job;
  bit                              exp_drop;
  bit                              exp_len_error;
  bit                              exp_reserve;
  int                              exp_reserve_lane;
  int                              exp_reserve_tiles;

  // ===========================================================================
  // Neighbour stand-ins
  // ===========================================================================
  dtq_desc_t                       desc_src_q        [           $];
  int                              cancel_src_q      [           $];
  bit                              desc_enable;
  bit                              desc_taken;

  // QP unit: early answers in request order at a fixed latency, each full
  // answer qp_gap_max cycles or less after its early answer, in any order
  int                              qp_due            [           $];
  int                              qp_job_q          [           $];
  dtq_job_t                        qp_data_q         [           $];
  int                              full_due          [           $];
  int                              full_job_q        [           $];
  dtq_job_t                        full_data_q       [           $];
  int                              qp_gap_max;

  // Coefficient buffer, one block at a time in announcement order
  int                              ann_q             [           $];
  bit                              ann_drop          [     NumJobs];
  int                              owned             [     NumJobs];
  bit                              killed            [     NumJobs];
  bit                              blk_enable;
  int                              blk_active;
  int                              blk_count;
  int                              blk_extra;
  bit                              len_err_tag       [int];
  int                              ret_acc;

  // Lane slots
  bit                              slot_busy         [NumLaneSlots];
  int                              slot_job          [NumLaneSlots];
  int                              slot_timer        [NumLaneSlots];
  int                              slot_read_at      [NumLaneSlots];
  bit                              slot_enable       [NumLaneSlots];
  bit                              slot_abandon      [NumLaneSlots];
  int                              ann_cancel_tag;
  bit                              lane_done         [     NumJobs];
  int                              lane_min_time;
  int                              lane_max_time;

  // Output unit
  int                              l_free            [    NumLanes];
  int                              l_base            [    NumLanes];
  int                              l_bias            [    NumLanes];
  int                              left_val          [NumLaneSlots];
  int                              out_ptr;
  int                              out_hold          [     NumJobs];
  bit                              out_enable;
  int                              out_gap_max;
  bit                              fast_out;
  int                              stream_delay_max;
  int                              late_cancel_at;
  int                              race_tag;
  int                              race_mode;
  bit                              race_armed;
  bit                              race_cancel;
  int                              blk_cancel_tag;
  int                              blk_cancel_delay;
  int                              blk_cancel_at;
  int                              dc_mode;
  int                              dc_tag;
  int                              dc_job;
  int                              dc_phase;
  int                              dc_hold;
  int                              dc_cancel_at;
  int                              dc_choice_at;
  int                              dc_transfer_at;
  int                              dc_abandon_at;
  int                              dc_retire_at;
  bit                              dc_cancel_ready;
  int                              deferred_seen;
  int                              blocks_started;
  int                              blocks_done;
  int                              len_abandons;
  int                              len_error_events;
  int                              len_cancel_races;
  int                              double_errors;
  int                              done_cancel_tag;
  int                              pair_tag;
  dtq_desc_t                       pair_desc;
  int                              early_disp;
  int                              start_before_full;
  int                              choice_held_full;
  int                              full_out_of_order;
  int                              blocks_lost;

  // Table loader
  bit                              load_req;
  int                              load_set;
  int                              load_depth;
  int                              load_target;
  int                              load_phase;
  int                              load_count;
  bit                              load_joint;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int pages_of(input int tiles);
    return (tiles + 15) / 16;
  endfunction

  function automatic int clamp_log2(input int v);
    return (v > 5) ? 5 : ((v < 2) ? 2 : v);
  endfunction

  function automatic int tiles_of(input dtq_desc_t d);
    return (1 << (clamp_log2(int'(d.log2w)) - 2)) * (1 << (clamp_log2(int'(d.log2h)) - 2));
  endfunction

  function automatic bit bank_has(input int b, input int set_id);
    return s_bank_state[b].ready && !s_bank_state[b].loading
        && (int'(s_bank_state[b].set_id) == set_id);
  endfunction

  // Status by the rules of the interface document, in their priority order
  function automatic dtq_status_e expect_status(input dtq_desc_t d, output int bank);
    int bd;
    bank = int'(s_active);
    if (d.slice_start && !bank_has(
            bank, int'(d.table_set)
        ) && bank_has(
            1 - bank, int'(d.table_set)
        )) begin
      bank = 1 - bank;
    end
    if (!d.slice_start && !bank_has(int'(s_active), int'(d.table_set))) return StatusTableError;
    if (d.log2w < 2 || d.log2w > 6 || d.log2h < 2 || d.log2h > 6) return StatusSizeError;
    if ((d.comp == 1 || d.comp == 2 || d.ts) && (d.log2w > 5 || d.log2h > 5)) begin
      return StatusSizeError;
    end
    if (d.comp == 3 || d.method > 3 || (d.scaling_id >= 28 && d.scaling_id <= 30)) begin
      return StatusFieldError;
    end
    // Joint mode: modes 1 and 2 on Cb, mode 3 on Cr, inter with mode 2 only,
    // and the CbCr table in the bound bank
    if (d.joint != 0) begin
      if (d.comp == 0) return StatusFieldError;
      if ((d.joint == 1 || d.joint == 2) && d.comp != 1) return StatusFieldError;
      if (d.joint == 3 && d.comp != 2) return StatusFieldError;
      if ((d.joint == 1 || d.joint == 3) && !d.intra) return StatusFieldError;
      if (!s_bank_state[bank].joint) return StatusFieldError;
    end
    bd = int'(s_slice[bank].bit_depth);
    if (int'(d.qp) < -6 * (bd - 8)) return StatusQpError;
    for (int j = 0; j < NumJobs; j++) begin
      if (s_valid[j] && s_tag[j] == d.tag) return StatusDupTag;
    end
    return StatusOk;
  endfunction

  function automatic dtq_desc_t make_desc(input int tag, input int lw, input int lh, input int comp,
                                          input int qp, input int set_id, input bit slice_start);
    dtq_desc_t d;
    d             = '0;
    d.tag         = TagW'(tag);
    d.log2w       = 3'(lw);
    d.log2h       = 3'(lh);
    d.comp        = 2'(comp);
    d.qp          = 7'(qp);
    d.intra       = tag[0];
    d.ts          = 1'b0;
    d.scaling_id  = (tag % 3 == 0) ? ScalingFlat : 5'(tag % 28);
    d.method      = 3'(MethodDq);
    d.slice_start = slice_start;
    d.table_set   = SetIdW'(set_id);
    return d;
  endfunction

  function automatic dtq_desc_t make_joint(
      input int tag, input int lw, input int lh, input int comp, input int qp, input int set_id,
      input bit slice_start, input int joint, input bit intra, input bit csign);
    dtq_desc_t d;
    d       = make_desc(tag, lw, lh, comp, qp, set_id, slice_start);
    d.joint = 2'(joint);
    d.intra = intra;
    d.csign = csign;
    return d;
  endfunction

  // ===========================================================================
  // Scaling list store stand-in, one read per cycle, one cycle of latency
  // ===========================================================================
  function automatic dtq_scaling_list_t list_content(input bit bank, input int id);
    dtq_scaling_list_t l;
    for (int e = 0; e < ListEntries; e++) l.weight[e] = 8'(1 + id * 7 + e + (bank ? 90 : 0));
    l.dc = 8'(200 + id + (bank ? 30 : 0));
    return l;
  endfunction

  // Flat for transform skip and the ids above 27, weight and DC value 16
  function automatic dtq_scaling_list_t list_expected(input int j);
    dtq_scaling_list_t l;
    if (m_desc[j].ts || m_desc[j].scaling_id >= 28) begin
      l.weight = {ListEntries{8'd16}};
      l.dc     = 8'd16;
      return l;
    end
    return list_content(m_bank[j], int'(m_desc[j].scaling_id));
  endfunction

  always @(posedge clk) begin
    if (sl_rd_en) sl_rd_list <= list_content(sl_rd_bank, int'(sl_rd_id));
    else sl_rd_list <= 'x;
  end

  function automatic dtq_job_t make_params(input int job, input dtq_desc_t d, input bit bank);
    dtq_job_t p;
    p             = '0;
    p.hdr.tag     = d.tag;
    p.hdr.log2w   = d.log2w;
    p.hdr.log2h   = d.log2h;
    p.hdr.bank    = bank;
    p.hdr.joint   = dtq_joint_e'(d.joint);
    p.hdr.csign   = d.csign;
    p.q.zero_thr  = CoefW'(16'h1000 + d.tag * 3 + job);
    p.q.lambda    = LambdaW'(48'h123456789 + d.tag * 977);
    p.q.bit_depth = 4'(10);
    return p;
  endfunction

  // ===========================================================================
  // Reset of the reference view and the stand-ins
  // ===========================================================================
  task automatic clear_models();
    for (int j = 0; j < NumJobs; j++) begin
      m_valid[j]       = 0;
      m_tag[j]         = 0;
      m_status[j]      = StatusOk;
      m_bank[j]        = 0;
      m_bound[j]       = 0;
      m_pages[j]       = 0;
      m_tiles[j]       = 1;
      m_ann[j]         = 0;
      m_handed[j]      = 0;
      m_blkdone[j]     = 0;
      m_started[j]     = 0;
      m_early_seen[j]  = 0;
      m_full[j]        = 0;
      m_disp[j]        = 0;
      m_lane[j]        = 0;
      m_committed[j]   = 0;
      m_abandon_exp[j] = 0;
      m_abandon_got[j] = 0;
      m_status_at[j]   = 0;
      m_abandon_at[j]  = 0;
      m_owed_cycles[j] = 0;
      m_done[j]        = 0;
      ann_drop[j]      = 0;
      owned[j]         = 0;
      killed[j]        = 0;
      lane_done[j]     = 0;
      out_hold[j]      = 0;
      s_valid[j]       = 0;
      s_tag[j]         = 0;
      m_issued[j]      = 0;
      m_ann_joint[j]   = 0;
    end
    m_dptr       = 0;
    m_offer_slot = -1;
    m_offer_job  = 0;
    m_offer_base = 0;
    m_offer_new  = 0;
    pulse_valid  = 0;
    for (int l = 0; l < NumLanes; l++) m_pend[l] = 0;
    adm_due_q.delete();
    script_on     = 0;
    m_head        = 0;
    m_tail        = 0;
    m_count       = 0;
    m_active      = 0;
    m_credits     = NumPages;
    m_bank_cnt[0] = 0;
    m_bank_cnt[1] = 0;
    s_active      = 0;
    s_tail        = 0;
    s_swap        = 0;
    accepted_q.delete();
    desc_src_q.delete();
    want_src_q.delete();
    want_acc_q.delete();
    cancel_src_q.delete();
    qp_due.delete();
    qp_job_q.delete();
    qp_data_q.delete();
    full_due.delete();
    full_job_q.delete();
    full_data_q.delete();
    ann_q.delete();
    if (blk_active >= 0) blocks_lost++;
    blk_active = -1;
    blk_count  = 0;
    ret_acc    = 0;
    for (int s = 0; s < NumLaneSlots; s++) begin
      slot_busy[s]    = 0;
      slot_abandon[s] = 0;
      slot_job[s]     = 0;
      slot_timer[s]   = 0;
      slot_read_at[s] = 0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      l_free[l] = RingTiles;
      l_base[l] = 0;
    end
    out_ptr       = 0;
    race_armed    = 0;
    race_cancel   = 0;
    exp_done      = 0;
    exp_cfree     = 0;
    exp_drop      = 0;
    exp_len_error = 0;
    exp_reserve   = 0;
    s_jobs_held   = '0;
    p_jobs_held   = '0;
    desc_valid    = 1'b0;
    desc_taken    = 0;
    load_req      = 0;
    load_phase    = 0;
  endtask

  // ===========================================================================
  // Drive the inputs after the falling edge
  // ===========================================================================
  task automatic drive();
    // Descriptor, held until accepted
    if (desc_taken) desc_valid = 1'b0;
    desc_taken = 0;
    if (!desc_valid && desc_enable && desc_src_q.size() > 0) begin
      desc_valid = 1'b1;
      desc       = desc_src_q.pop_front();
    end

    // Cancel
    cancel_valid = 1'b0;
    race_cancel  = 0;
    if (cancel_src_q.size() > 0) begin
      cancel_valid = 1'b1;
      cancel_tag   = TagW'(cancel_src_q.pop_front());
    end

    // Cancel in the cycle of the job's announcement
    if (blk_job_valid && int'(blk_job.tag) == ann_cancel_tag && cancel_src_q.size() == 0) begin
      cancel_valid   = 1'b1;
      cancel_tag     = TagW'(ann_cancel_tag);
      ann_cancel_tag = -1;
    end

    // Cancel one cycle after a commit
    if (cycle == late_cancel_at) begin
      cancel_valid = 1'b1;
      cancel_tag   = TagW'(race_tag);
    end

    // Cancel timed from a block's match, to meet the dispatch choice
    if (cycle == blk_cancel_at && cancel_src_q.size() == 0) begin
      cancel_valid = 1'b1;
      cancel_tag   = TagW'(blk_cancel_tag);
    end

    // QP answers. A full answer is queued at its early answer, so it leaves in
    // a later cycle.
    qp_resp_valid = 1'b0;
    for (int k = 0; k < full_due.size(); k++) begin
      if (full_due[k] <= cycle) begin
        if (k != 0) full_out_of_order++;
        qp_resp_valid = 1'b1;
        qp_resp_job   = JobIdW'(full_job_q[k]);
        qp_resp       = full_data_q[k];
        full_due.delete(k);
        full_job_q.delete(k);
        full_data_q.delete(k);
        break;
      end
    end
    qp_early_valid = 1'b0;
    if (qp_due.size() > 0 && qp_due[0] <= cycle) begin
      dtq_job_t full;
      void'(qp_due.pop_front());
      full              = qp_data_q.pop_front();
      qp_early_valid    = 1'b1;
      qp_early_job      = JobIdW'(qp_job_q.pop_front());
      qp_early.zero_thr = full.q.zero_thr;
      qp_early.joint    = full.hdr.joint;
      qp_early.csign    = full.hdr.csign;
      full_due.push_back(cycle + ((qp_gap_max > QpFullGap) ? $urandom_range(qp_gap_max, 1
                         ) : QpFullGap));
      full_job_q.push_back(int'(qp_early_job));
      full_data_q.push_back(full);
    end

    // Page returns gathered in the cycle before
    pages_freed_valid = (ret_acc != 0);
    pages_freed_count = PageCountW'(ret_acc);
    m_credits += ret_acc;
    ret_acc         = 0;

    // Blocks
    blk_done_valid  = 1'b0;
    blk_start_valid = 1'b0;
    if (blk_active < 0 && blk_enable && ann_q.size() > 0) begin
      blk_active      = ann_q.pop_front();
      blk_count       = m_tiles[blk_active] + $urandom_range(blk_extra, 0);
      blk_start_valid = 1'b1;
      blk_start_job   = JobIdW'(blk_active);
      blocks_started++;
      if (int'(m_tag[blk_active]) == blk_cancel_tag) blk_cancel_at = cycle + blk_cancel_delay;
    end
    if (blk_active >= 0) begin
      if (blk_count == 0) begin
        blk_done_valid = 1'b1;
        blk_done_job = JobIdW'(blk_active);
        blk_done_len_err = !ann_drop[blk_active] && !killed[blk_active] &&
            len_err_tag.exists(int'(m_tag[blk_active]));
        blk_done_info = '0;
        blk_done_info.max_mag = MagW'(m_tag[blk_active] * 7 + 1);
        blk_done_info.any_sig = 1'b1;
        blk_done_info.last_cg = CgIdxW'(int'(m_tag[blk_active]) % m_tiles[blk_active]);
      end else begin
        // An error descriptor taken now is admitted with the block report
        if (blk_count == 1 && int'(m_tag[blk_active]) == pair_tag && !desc_valid
            && desc_src_q.size() == 0) begin
          desc_valid = 1'b1;
          desc       = pair_desc;
          want_src_q.push_back(-1);
          pair_tag = -1;
        end
        blk_count--;
      end
    end

    // Cancel in the cycle of the job's block report
    if (blk_done_valid && int'(m_tag[blk_active]) == done_cancel_tag && cancel_src_q.size() == 0)
        begin
      cancel_valid    = 1'b1;
      cancel_tag      = TagW'(done_cancel_tag);
      done_cancel_tag = -1;
    end

    // Cancel timed against one job's choice (mode 1), first offer cycle with
    // the slot not ready (mode 2) or transfer after a held offer (mode 3), on
    // slot 0 alone, from the cycle in which the job can be chosen
    if (dc_mode != 0) begin
      case (dc_phase)
        0: begin
          dc_job = -1;
          for (int k = 0; k < NumJobs; k++) begin
            if (m_valid[k] && int'(m_tag[k]) == dc_tag && m_status[k] == StatusOk) dc_job = k;
          end
          if (dc_job >= 0 && m_started[dc_job] && m_full[dc_job]) begin
            slot_enable[0] = 1;
            if (dc_mode == 1) begin
              cancel_valid = 1'b1;
              cancel_tag   = TagW'(dc_tag);
            end
            dc_phase = 1;
          end
        end
        1: begin
          if (dc_mode == 1) begin
            dc_phase = 3;
          end else begin
            slot_enable[0] = 0;
            if (dc_mode == 2) begin
              cancel_valid = 1'b1;
              cancel_tag   = TagW'(dc_tag);
            end
            dc_hold  = 3;
            dc_phase = 2;
          end
        end
        2: begin
          if (dc_hold > 0) begin
            dc_hold--;
          end else begin
            slot_enable[0] = 1;
            if (dc_mode == 3) begin
              cancel_valid = 1'b1;
              cancel_tag   = TagW'(dc_tag);
            end
            dc_phase = 3;
          end
        end
        default: ;
      endcase
    end

    // Lane slots and held records
    for (int s = 0; s < NumLaneSlots; s++) begin
      disp_ready[s] = !slot_busy[s] && slot_enable[s];
    end
    jobs_held = '0;
    for (int s = 0; s < NumLaneSlots; s++) begin
      if (slot_busy[s]) jobs_held[slot_job[s]] = 1'b1;
    end
    for (int j = 0; j < NumJobs; j++) begin
      if (out_hold[j] > 0) jobs_held[j] = 1'b1;
    end

    // Result rings
    for (int l = 0; l < NumLanes; l++) begin
      ring_free[l] = RingCountW'((l_free[l] > l_bias[l]) ? l_free[l] - l_bias[l] : 0);
      ring_base[l] = RingAddrW'(l_base[l]);
    end
    for (int s = 0; s < NumLaneSlots; s++) slot_left[s] = StageW'(left_val[s]);

    // Output walk: the next job in issue order commits once it is finished
    commit = '0;
    if (out_enable && m_valid[out_ptr] && !m_committed[out_ptr]
        && (m_status[out_ptr] != StatusOk || lane_done[out_ptr])
        && ($urandom_range(
            out_gap_max, 0
        ) == 0)) begin
      if (race_armed && int'(m_tag[out_ptr]) == race_tag && m_status[out_ptr] == StatusOk) begin
        // Mode 0: cancel with the first TVALID. Mode 1: cancel one cycle ahead.
        cancel_valid = 1'b1;
        cancel_tag   = TagW'(race_tag);
        race_cancel  = 1;
        if (race_mode != 1) commit[out_ptr] = 1'b1;
        if (race_mode == 2) begin
          cancel_valid   = 1'b0;
          late_cancel_at = cycle + 1;
        end
        race_armed = 0;
      end else begin
        commit[out_ptr] = 1'b1;
      end
    end
    // Each stream finishes a committed job after its own delay
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < NumJobs; j++) begin
        stream_done[k][j] = m_valid[j] && m_committed[j] && (cycle >= m_done_at[j][k]);
      end
    end
    // A fast output unit finishes every stream in the cycle of the commit
    if (fast_out) begin
      for (int j = 0; j < NumJobs; j++) begin
        if (commit[j]) begin
          for (int k = 0; k < 3; k++) stream_done[k][j] = 1'b1;
        end
      end
    end

    // Table loader: the target is the bank that is not active
    if (load_req && load_phase == 0) begin
      load_target                     = 1 - int'(m_active);
      bank_state[load_target].ready   = 1'b0;
      bank_state[load_target].loading = 1'b1;
      bank_state[load_target].joint   = 1'b0;
      bank_state[load_target].set_id  = SetIdW'(load_set);
      load_phase                      = 1;
      load_count                      = 0;
    end else if (load_phase == 1) begin
      if (!bank_busy[load_target]) begin
        load_count++;
        check(m_bank_cnt[load_target] == 0, "loader fetches only into an idle bank");
      end
      if (load_count == 6) begin
        bank_state[load_target].ready       = 1'b1;
        bank_state[load_target].loading     = 1'b0;
        bank_state[load_target].joint       = load_joint;
        slice_params[load_target].bit_depth = 4'(load_depth);
        load_phase                          = 0;
        load_req                            = 0;
      end
    end
  endtask

  // ===========================================================================
  // Observe the cycle in progress, just before the rising edge
  // ===========================================================================
  task automatic observe();
    int          bank;
    int          adm;
    int          j;
    bit          found;
    bit          adm_error;
    dtq_desc_t   d;
    dtq_status_e st;

    // ---- 1. Admission at the last edge -------------------------------------
    adm_error = 0;
    adm       = (int'(tail) - s_tail + NumJobs) % NumJobs;
    if (adm == 0 && m_count == NumJobs - 1 && job_info[s_tail].valid && !m_valid[s_tail]) adm = 1;
    check(adm <= 1, "at most one admission per cycle");
    if (adm == 1) begin
      j = s_tail;
      check(accepted_q.size() > 0, "admitted descriptor was accepted before");
      d  = accepted_q.pop_front();
      st = expect_status(d, bank);
      if (adm_due_q.size() > 0) begin
        int due;
        due = adm_due_q.pop_front();
        if (due >= 0) begin
          check(cycle == due, $sformatf(
                "tag %0d admitted in the cycle after it was taken (seen %0d, due %0d)",
                d.tag,
                cycle,
                due
                ));
        end
      end
      if (want_acc_q.size() > 0) begin
        int want;
        want = want_acc_q.pop_front();
        if (want >= 0) begin
          check(st == dtq_status_e'(want), $sformatf(
                "tag %0d reference status %0d, intended %0d", d.tag, st, want));
        end
      end
      if (st != StatusOk) errors_seen++;
      adm_error = (st != StatusOk);
      if (st == StatusOk && d.joint != 0) joint_ok_seen++;
      if (m_ann_joint[j] != 0) joint_reuse_seen++;
      m_ann_joint[j] = 0;
      check(m_count < NumJobs, "admission only into a free entry");
      if (st == StatusOk) begin
        check(m_credits >= pages_of(tiles_of(d)), $sformatf(
              "credits cover the admission of tag %0d", d.tag));
        m_credits -= pages_of(tiles_of(d));
        m_bank_cnt[bank]++;
      end
      check(s_swap == (d.slice_start && bank != int'(s_active)), $sformatf(
            "swap pulse matches the binding of tag %0d", d.tag));
      if (d.slice_start) m_active = bank[0];
      m_valid[j]       = 1;
      m_tag[j]         = d.tag;
      m_desc[j]        = d;
      m_status[j]      = st;
      m_bank[j]        = bank[0];
      m_bound[j]       = (st == StatusOk);
      m_tiles[j]       = tiles_of(d);
      m_pages[j]       = pages_of(m_tiles[j]);
      m_ann[j]         = 0;
      m_handed[j]      = 0;
      m_blkdone[j]     = 0;
      m_started[j]     = 0;
      m_early_seen[j]  = 0;
      m_full[j]        = 0;
      m_disp[j]        = 0;
      m_committed[j]   = 0;
      m_abandon_exp[j] = 0;
      m_status_at[j]   = 0;
      m_abandon_at[j]  = 0;
      m_owed_cycles[j] = 0;
      m_abandon_got[j] = 0;
      m_done[j]        = 0;
      m_issued[j]      = 0;
      lane_done[j]     = 0;
      owned[j]         = 0;
      killed[j]        = 0;
      m_tail           = (m_tail + 1) % NumJobs;
      m_count++;
      issue_tags.push_back(int'(d.tag));
      check(qp_req_valid == (st == StatusOk), "QP request follows a valid admission");
      if (st == StatusOk) begin
        check(qp_req_job == JobIdW'(j) && qp_req_desc == d && qp_req_bank == bank[0],
              "QP request carries job, descriptor and bank");
        qp_due.push_back(cycle + QpEarlyLatency);
        qp_job_q.push_back(j);
        qp_data_q.push_back(make_params(j, d, bank[0]));
      end
    end else begin
      check(!qp_req_valid, "no QP request without an admission");
      check(!s_swap, "no swap without an admission");
    end

    // ---- 2. Registered pulses from the cycle before ------------------------
    // One job error for an error admission and one for a length error
    check(int'(job_error) == int'(adm_error) + int'(exp_len_error), $sformatf(
          "job_error count %0d, expected %0d from an admission and %0d from a length error",
          job_error,
          adm_error,
          exp_len_error
          ));
    if (exp_len_error && int'(job_error) == int'(adm_error) + 1) len_error_events++;
    if (job_error == 2) double_errors++;
    check(cancel_drop == exp_drop, "cancel_drop pulse");
    check(cancel_done == exp_done, "cancel_done pulse only for an honoured cancel");
    if (cancel_done) dones_seen++;
    check(
        cancel_free_valid == exp_cfree && (!exp_cfree || cancel_free_job == JobIdW'(exp_cfree_job)),
        "cancel_free pulse and job");
    check(
        ring_reserve_valid == exp_reserve
          && (!exp_reserve || (ring_reserve_lane == LaneW'(exp_reserve_lane)
                              && ring_reserve_tiles == RingCountW'(exp_reserve_tiles))),
        "ring reservation after a dispatch");
    pulse_valid = exp_reserve;
    pulse_lane  = exp_reserve_lane;
    pulse_tiles = exp_reserve_tiles;
    if (ring_reserve_valid) begin
      check(int'(ring_reserve_tiles) <= int'(ring_free[ring_reserve_lane]),
            "reservation fits the free space shown by the ring");
      l_free[ring_reserve_lane] -= int'(ring_reserve_tiles);
      l_base[ring_reserve_lane] = (l_base[ring_reserve_lane] + int'(ring_reserve_tiles)) % RingTiles;
      check(l_free[ring_reserve_lane] >= l_bias[ring_reserve_lane],
            "reservation fits the result ring");
    end
    if (cancel_free_valid) begin
      j = int'(cancel_free_job);
      if (owned[j] > 0) begin
        if (!m_blkdone[j]) begin
          killed[j] = 1;
        end else begin
          ret_acc += owned[j];
          owned[j] = 0;
        end
      end
    end
    exp_done      = 0;
    exp_drop      = 0;
    exp_len_error = 0;
    exp_cfree     = 0;
    exp_reserve   = 0;

    // ---- 3. Ring state against the reference view --------------------------
    for (int k = 0; k < NumJobs; k++) begin
      if (job_info[k].valid != m_valid[k]
          || (m_valid[k] && (job_info[k].tag != m_tag[k] || job_info[k].status != 4'(m_status[k])
                             || job_info[k].dispatched != m_disp[k]))) begin
        check(0, $sformatf(
              "job_info[%0d] valid %0d tag %0d status %0d disp %0d, expected %0d %0d %0d %0d",
              k,
              job_info[k].valid,
              job_info[k].tag,
              job_info[k].status,
              job_info[k].dispatched,
              m_valid[k],
              m_tag[k],
              m_status[k],
              m_disp[k]
              ));
      end
    end
    for (int k = 0; k < NumJobs; k++) begin
      bit [1:0] mode;
      mode = m_bound[k] ? m_desc[k].joint : 2'd0;
      if (!m_valid[k]) begin
        if (job_info[k] != '0) check(0, $sformatf("job_info[%0d] zero while not valid", k));
      end else begin
        // The mode is valid from the block report and shows no other value before
        if ((m_blkdone[k] && job_info[k].joint != mode)
            || (job_info[k].joint != 2'd0 && job_info[k].joint != mode)) begin
          check(0, $sformatf(
                "job_info[%0d] joint mode %0d, expected %0d", k, job_info[k].joint, mode));
        end
      end
    end
    check(int'(head) == m_head && int'(tail) == m_tail, "ring pointers");
    check(active_bank == m_active, "active bank");
    check(bank_busy[0] == (m_bank_cnt[0] != 0) && bank_busy[1] == (m_bank_cnt[1] != 0),
          "bank in-flight flags");

    // ---- 4. Snapshot of the cycle in progress ------------------------------
    p_jobs_held = s_jobs_held;
    for (int k = 0; k < NumJobs; k++) begin
      s_valid[k] = m_valid[k];
      s_tag[k]   = m_tag[k];
    end
    s_active     = m_active;
    s_bank_state = bank_state;
    s_slice      = slice_params;
    s_tail       = int'(tail);
    s_swap       = swap;
    s_jobs_held  = jobs_held;

    // ---- 4b. Dispatcher model ------------------------------------------------
    // The offer made by the choice of the cycle before
    if (m_offer_slot >= 0) begin
      check(disp_valid == (NumLaneSlots'(1) << m_offer_slot), $sformatf(
            "offer of job %0d to slot %0d (disp_valid %b)", m_offer_job, m_offer_slot, disp_valid));
    end else begin
      check(disp_valid == '0, $sformatf("no offer on the dispatch port (disp_valid %b)", disp_valid
            ));
    end
    offer_new_now = (m_offer_slot >= 0) && m_offer_new;
    if (offer_new_now) begin
      check(int'(disp.job) == m_offer_job, $sformatf(
            "offered job %0d, expected %0d", disp.job, m_offer_job));
      check(int'(disp.ring_base) == m_offer_base, $sformatf(
            "ring base %0d of job %0d, expected %0d", disp.ring_base, m_offer_job, m_offer_base));
      check(disp_reported == m_offer_rep && disp.info == m_offer_info, $sformatf(
            "block report of offered job %0d: reported %0d, expected %0d",
            m_offer_job,
            disp_reported,
            m_offer_rep
            ));
    end

    // The choice of this cycle, or a pass over a job that is not dispatched
    begin
      bit fires;
      int best;
      int best_free;
      int free;
      int lane_of;
      fires = (m_offer_slot >= 0) && disp_ready[m_offer_slot];
      j     = m_dptr;
      best  = -1;
      if (m_valid[j] && !m_issued[j]) begin
        if (m_status[j] != StatusOk) begin
          m_issued[j] = 1;
          m_dptr      = (m_dptr + 1) % NumJobs;
        end else if (m_started[j] && !m_full[j] && (m_offer_slot < 0 || fires)) begin
          choice_held_full++;
        end else if (m_started[j] && (m_offer_slot < 0 || fires)) begin
          best_free = 0;
          for (int s = 0; s < NumLaneSlots; s++) begin
            lane_of = s / NumSlots;
            free    = int'(ring_free[lane_of]) - m_pend[lane_of];
            if (disp_ready[s] && s != m_offer_slot && free >= m_tiles[j]) begin
              if (best < 0 || int'(slot_left[s]) < int'(slot_left[best])
                  || (slot_left[s] == slot_left[best] && free > best_free)) begin
                best      = s;
                best_free = free;
              end
            end
          end
        end
      end
      if (best >= 0) begin
        if (dc_mode != 0 && j == dc_job) dc_choice_at = cycle;
        lane_of      = best / NumSlots;
        m_issued[j]  = 1;
        m_dptr       = (m_dptr + 1) % NumJobs;
        m_offer_slot = best;
        m_offer_job  = j;
        m_offer_base = (int'(ring_base[lane_of]) + m_pend[lane_of]) % RingTiles;
        m_offer_new  = 1;
        m_pend[lane_of] += m_tiles[j];
        // A report in the cycle of the choice goes into the offer
        if (blk_done_valid && blk_active == j) begin
          m_offer_rep  = !blk_done_len_err;
          m_offer_info = blk_done_len_err ? '0 : blk_done_info;
        end else begin
          m_offer_rep  = m_blkdone[j];
          m_offer_info = m_blkdone[j] ? m_info[j] : '0;
        end
      end else begin
        m_offer_new = 0;
        if (fires) m_offer_slot = -1;
      end
      // The reservation raised in this cycle shows in ring_free from the next
      if (pulse_valid) m_pend[pulse_lane] -= pulse_tiles;
    end

    // ---- 5a. Announcement ---------------------------------------------------
    if (blk_job_valid) begin
      j     = int'(blk_job.job);
      found = 0;
      for (int k = 0; k < m_count; k++) begin
        int e = (m_head + k) % NumJobs;
        if (!found && !m_ann[e]) begin
          found = 1;
          check(e == j, $sformatf("announcement in issue order (job %0d, expected %0d)", j, e));
        end
      end
      check(found, "announcement of a job in the ring");
      check(blk_job.tag == m_tag[j], "announcement tag");
      check(blk_job.drop == (m_status[j] != StatusOk), "announcement drop flag");
      check(int'(blk_job.cgs_w) * int'(blk_job.cgs_h) == m_tiles[j], "announcement region");
      if (m_bound[j]) begin
        check(m_early_seen[j], $sformatf("announcement of job %0d after its early answer", j));
        check(blk_job.zero_thr == m_early[j].zero_thr, "announcement zero threshold");
      end
      check(
          blk_job.joint == (blk_job.drop ? 2'd0 : m_desc[j].joint)
            && blk_job.csign == (!blk_job.drop && m_desc[j].csign),
          $sformatf(
          "announcement of tag %0d: joint %0d csign %0d", blk_job.tag, blk_job.joint, blk_job.csign
          ));
      if (blk_job.joint != 0) joint_ann_seen++;
      if (blk_job.drop && m_bound[j] && m_desc[j].joint != 0) joint_drop_seen++;
      m_ann_joint[j] = blk_job.joint;
      m_ann[j]       = 1;
      m_handed[j]    = !blk_job.drop;
      ann_drop[j]    = blk_job.drop;
      owned[j]       = blk_job.drop ? 0 : m_pages[j];
      ann_q.push_back(j);
    end

    // ---- 5b. QP answers and block match -------------------------------------
    if (qp_resp_valid) begin
      j = int'(qp_resp_job);
      check(m_valid[j] && m_bound[j] && m_early_seen[j] && !m_full[j], $sformatf(
            "full answer of job %0d after its early answer", j));
      m_params[j] = qp_resp;
      m_full[j]   = 1;
    end
    if (qp_early_valid) begin
      j = int'(qp_early_job);
      check(m_valid[j] && m_bound[j] && !m_early_seen[j], $sformatf(
            "early answer of job %0d once per request", j));
      m_early[j]      = qp_early;
      m_early_seen[j] = 1;
    end
    if (blk_start_valid) begin
      j = int'(blk_start_job);
      check(m_valid[j] && m_ann[j] && !m_started[j], $sformatf("match of announced job %0d", j));
      if (!m_full[j] && m_status[j] == StatusOk) start_before_full++;
      m_started[j] = 1;
    end

    // ---- 5c. Cancel, before a length error of the same cycle ---------------
    if (cancel_valid && cancel_ready) begin
      found = 0;
      for (int k = 0; k < NumJobs; k++) begin
        if (m_valid[k] && m_status[k] == StatusOk && m_tag[k] == cancel_tag && !m_committed[k]
            && !commit[k]) begin
          check(!found, "a cancel matches one job at most");
          found = 1;
          j     = k;
        end
      end
      if (found) begin
        m_status[j]      = StatusCancelled;
        m_status_at[j]   = cycle;
        m_abandon_exp[j] = 1;
        exp_done         = 1;
        if (dc_mode != 0 && j == dc_job) begin
          dc_cancel_at    = cycle;
          dc_cancel_ready = disp_ready[0];
        end
        if (m_handed[j]) begin
          exp_cfree     = 1;
          exp_cfree_job = j;
          cfree_seen++;
        end else begin
          m_credits += m_pages[j];
          self_returns++;
        end
      end else begin
        exp_drop = 1;
        drops_seen++;
      end
    end else begin
      check(!(cancel_valid && !cancel_ready && rst_n && cycle > 2),
            "cancel port ready out of reset");
    end

    // ---- 5d. Block consumed -------------------------------------------------
    if (blk_done_valid) begin
      j            = blk_active;
      m_blkdone[j] = 1;
      m_info[j]    = blk_done_info;
      if (blk_done_len_err && m_status[j] == StatusCancelled && m_status_at[j] == cycle) begin
        len_cancel_races++;
      end
      if (blk_done_len_err && m_status[j] == StatusOk) begin
        m_status[j]    = StatusLenError;
        m_status_at[j] = cycle;
        exp_len_error  = 1;
        // A job chosen before its block ended is abandoned
        if (m_issued[j]) begin
          m_abandon_exp[j] = 1;
          len_abandons++;
        end
      end
      blocks_done++;
      if ((ann_drop[j] || killed[j] || blk_done_len_err) && owned[j] > 0) begin
        ret_acc += owned[j];
        owned[j] = 0;
      end
      blk_active = -1;
    end

    // ---- 5e. Commit by the output unit --------------------------------------
    for (int k = 0; k < NumJobs; k++) begin
      if (commit[k]) begin
        m_committed[k] = 1;
        for (int t = 0; t < 3; t++)
        m_done_at[k][t] = fast_out ? cycle : cycle + 1 + $urandom_range(stream_delay_max, 0);
        out_hold[k] = fast_out ? 0 : $urandom_range(10, 1);
        check(job_info[k].status == 4'(m_status[k]), "status at commit");
        if (m_status[k] == StatusCancelled) cancelled_seen++;
        out_ptr = (out_ptr + 1) % NumJobs;
      end
    end

    // ---- 5f. Dispatch -------------------------------------------------------
    check($onehot0(disp_valid), "one dispatch slot at a time");
    if (offer_new_now && disp_valid != '0) begin
      j     = int'(disp.job);
      found = 0;
      for (int k = 0; k < m_count; k++) begin
        int e = (m_head + k) % NumJobs;
        if (e == j) break;
        if (!m_disp[e] && m_status[e] == StatusOk) found = 1;
      end
      check(!found, $sformatf("dispatch of job %0d in issue order", j));
      check(m_started[j] && m_bound[j], "dispatch of a valid job whose block is matched");
      check(m_full[j], $sformatf("dispatch of job %0d after its full answer", j));
      check(disp.params == m_params[j], "dispatch parameters from the store");
      check(disp_list == list_expected(j), $sformatf(
            "dispatch scaling list of job %0d, id %0d", j, m_desc[j].scaling_id));
      if (!m_blkdone[j]) early_disp++;
    end
    for (int s = 0; s < NumLaneSlots; s++) begin
      if (disp_valid[s] && disp_ready[s]) begin
        j = int'(disp.job);
        check(disp_list == list_expected(j), "scaling list at the transfer");
        if (m_abandon_exp[j] && !m_abandon_got[j]) deferred_seen++;
        if (dc_mode != 0 && j == dc_job) dc_transfer_at = cycle;
        m_disp[j]         = 1;
        m_lane[j]         = s / NumSlots;
        slot_busy[s]      = 1;
        slot_abandon[s]   = 0;
        slot_job[s]       = j;
        slot_timer[s]     = $urandom_range(lane_max_time, lane_min_time);
        slot_read_at[s]   = slot_timer[s] / 2;
        exp_reserve       = 1;
        exp_reserve_lane  = s / NumSlots;
        exp_reserve_tiles = m_tiles[j];
        disp_log.push_back('{cycle, s, j, int'(m_tag[j]), int'(disp.ring_base)});
      end
    end

    // ---- 5g. Abandon ----------------------------------------------------------
    begin
      bit copies_equal;
      copies_equal = 1;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_abandon_valid[l] != abandon_valid
            || (abandon_valid && lane_abandon_job[l] != abandon_job)) begin
          copies_equal = 0;
        end
      end
      check(copies_equal, "every lane copy of the abandon equals the main one");
    end
    if (abandon_valid) begin
      j = int'(abandon_job);
      check(m_abandon_exp[j] && !m_abandon_got[j], $sformatf("abandon of cancelled job %0d once", j
            ));
      check(!(disp_valid != '0 && disp.job == abandon_job), "no abandon while the job is offered");
      check(m_owed_cycles[j] <= 2 * NumJobs - 1, $sformatf(
            "abandon of job %0d pending for %0d cycles off the offer", j, m_owed_cycles[j]));
      check(cycle >= m_status_at[j] + 2, $sformatf(
            "abandon of job %0d in cycle %0d, status changed at the edge after cycle %0d",
            j,
            cycle,
            m_status_at[j]
            ));
      m_abandon_got[j] = 1;
      m_abandon_at[j]  = cycle;
      if (dc_mode != 0 && j == dc_job) dc_abandon_at = cycle;
      abandons_seen++;
      // The lane drains the abandoned job's records for a while
      for (int s = 0; s < NumLaneSlots; s++) begin
        if (slot_busy[s] && slot_job[s] == j && !slot_abandon[s]) begin
          slot_abandon[s] = 1;
          slot_timer[s]   = $urandom_range(20, 1);
          slot_read_at[s] = -1;
        end
      end
    end

    // Cycles in which an abandon is owed and its job is not on the offer
    for (int k = 0; k < NumJobs; k++) begin
      if (m_valid[k] && m_abandon_exp[k] && !m_abandon_got[k] && cycle > m_status_at[k]
          && !(disp_valid != '0 && int'(disp.job) == k)) begin
        m_owed_cycles[k]++;
      end
    end

    // ---- 5h. Retirement --------------------------------------------------------
    if (retire_valid) begin
      j = int'(retire_job);
      check(j == m_head && m_valid[j], "retirement of the head job");
      check(
          cycle > m_done_at[j][0] && cycle > m_done_at[j][1] && cycle > m_done_at[j][2]
            && m_committed[j] && m_blkdone[j],
          "retirement after all streams and the block");
      check(!p_jobs_held[j], "retirement only when no record was held the cycle before");
      check(!m_bound[j] || m_full[j], $sformatf("retirement of job %0d after its full answer", j));
      check(!m_abandon_exp[j] || (m_abandon_got[j] && cycle > m_abandon_at[j]), $sformatf(
            "retirement of job %0d in a cycle after its abandon", j));
      if (dc_mode != 0 && j == dc_job) dc_retire_at = cycle;
      if (m_bound[j]) m_bank_cnt[m_bank[j]]--;
      if (m_disp[j]) l_free[m_lane[j]] += m_tiles[j];
      retire_tags.push_back(int'(m_tag[j]));
      retire_cycle[int'(m_tag[j])] = cycle;
      m_valid[j]                   = 0;
      m_done[j]                    = 0;
      m_head                       = (m_head + 1) % NumJobs;
      m_count--;
    end

    // ---- 5i. Descriptor accepted ------------------------------------------------
    if (desc_valid && desc_ready) begin
      accepted_q.push_back(desc);
      want_acc_q.push_back(want_src_q.pop_front());
      desc_taken = 1;
      accepts_total++;
      if (script_on && admit_script[script_step]) adm_due_q.push_back(cycle + 2);
      else adm_due_q.push_back(-1);
    end

    // ---- 5k. Descriptor run with the ready expected in every cycle -----------
    if (script_on && desc_valid) begin
      check(desc_ready == ready_script[script_step], $sformatf(
            "desc_ready %0d in cycle %0d of the descriptor run, expected %0d",
            desc_ready,
            script_step,
            ready_script[script_step]
            ));
      if (ready_script[script_step]) script_taken++;
      check(accepts_total - script_base == script_taken, $sformatf(
            "descriptors taken after cycle %0d of the run: %0d, expected %0d",
            script_step,
            accepts_total - script_base,
            script_taken
            ));
      script_step++;
      if (script_step == ready_script.size()) script_on = 0;
    end

    // ---- 5j. Lanes and output holds ------------------------------------------
    for (int s = 0; s < NumLaneSlots; s++) begin
      if (slot_busy[s]) begin
        j = slot_job[s];
        // A slot reads nothing and runs no position until the block is reported
        if (!m_blkdone[j] && !slot_abandon[s]) continue;
        if (slot_timer[s] == slot_read_at[s] && owned[j] > 0) begin
          ret_acc += owned[j];
          owned[j] = 0;
        end
        if (slot_timer[s] == 0) begin
          lane_done[j]    = !slot_abandon[s];
          slot_busy[s]    = 0;
          slot_abandon[s] = 0;
        end else begin
          slot_timer[s]--;
        end
      end
    end
    for (int k = 0; k < NumJobs; k++) begin
      if (out_hold[k] > 0) out_hold[k]--;
    end
  endtask

  // ===========================================================================
  // Clock loop
  // ===========================================================================
  bit run_models;

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (rst_n && run_models) drive();
      #(HalfPeriod - 1);
      if (rst_n && run_models) observe();
    end
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send(input dtq_desc_t d, input int want);
    desc_src_q.push_back(d);
    want_src_q.push_back(want);
  endtask

  task automatic wait_idle(input int limit, input string what);
    int n;
    n = 0;
    while ((desc_src_q.size() > 0 || desc_valid || accepted_q.size() > 0 || m_count > 0)
           && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(n < limit, $sformatf("queue drains (%s)", what));
    if (n >= limit) begin
      $display(
          "  count %0d head %0d tail %0d src %0d acc %0d dv %0d dr %0d credits %0d blk_active %0d ann %0d",
          m_count, m_head, m_tail, desc_src_q.size(), accepted_q.size(), desc_valid, desc_ready,
          m_credits, blk_active, ann_q.size());
      $display(
          "  head: tag %0d status %0d ann %0d blkdone %0d disp %0d committed %0d done %0d held %0d abandon %0d/%0d",
          m_tag[m_head], m_status[m_head], m_ann[m_head], m_blkdone[m_head], m_disp[m_head],
          m_committed[m_head], m_done[m_head], jobs_held[m_head], m_abandon_exp[m_head],
          m_abandon_got[m_head]);
      $display("  desc: slice %0d set %0d; banks %p active %0d", desc.slice_start, desc.table_set,
               bank_state, active_bank);
    end
  endtask

  // Every credit is back once 16 jobs of four pages are admitted at once
  task automatic check_credits_full(input string what);
    int base;
    base = tag_next;
    tag_next += 16;
    blk_enable = 0;
    for (int k = 0; k < 16; k++)
      send(make_desc((base + k) % 256, 6, 6, 0, 30, int'(bank_state[m_active].set_id), 0),
           StatusOk);
    wait_cycles(80);
    check(m_count == 16, $sformatf("all 64 credits returned (%s)", what));
    blk_enable = 1;
    wait_idle(5000, what);
  endtask

  // Lets the queued descriptors go back to back and checks desc_ready in every
  // cycle from the first one presented: taken for `taken` cycles, the first
  // `admitted` of them admitted in the cycle after, then held for `held` cycles
  task automatic desc_run(input int taken, input int admitted, input int held);
    ready_script.delete();
    admit_script.delete();
    for (int k = 0; k < taken + held; k++) begin
      ready_script.push_back(k < taken);
      admit_script.push_back(k < admitted);
    end
    script_step  = 0;
    script_taken = 0;
    script_base  = accepts_total;
    script_on    = 1;
    desc_enable  = 1;
    while (script_on) @(negedge clk);
    check(script_taken == taken, $sformatf(
          "descriptor run took %0d, expected %0d", script_taken, taken));
  endtask

  // Waits until n jobs are in the ring with their blocks consumed
  task automatic wait_loaded(input int n, input string what);
    int loaded;
    int k;
    k = 0;
    do begin
      @(negedge clk);
      k++;
      loaded = 0;
      for (int j = 0; j < NumJobs; j++) if (m_valid[j] && m_blkdone[j]) loaded++;
    end while (loaded < n && k < 3000);
    check(loaded >= n, $sformatf("%0d jobs loaded (%s)", n, what));
  endtask

  task automatic load_table(input int set_id, input int depth, input bit joint = 0);
    load_set   = set_id;
    load_depth = depth;
    load_joint = joint;
    load_req   = 1;
    while (load_req) @(negedge clk);
  endtask

  task automatic apply_reset(input int hold);
    run_models        = 0;
    rst_n             = 1'b0;
    desc_valid        = 1'b0;
    cancel_valid      = 1'b0;
    qp_early_valid    = 1'b0;
    qp_resp_valid     = 1'b0;
    blk_done_valid    = 1'b0;
    blk_start_valid   = 1'b0;
    pages_freed_valid = 1'b0;
    disp_ready        = '0;
    jobs_held         = '0;
    commit            = '0;
    for (int k = 0; k < 3; k++) stream_done[k] = '0;
    repeat (hold) begin
      @(negedge clk);
      check(!desc_ready && !cancel_ready, "ready outputs low in reset");
      check(disp_valid == '0 && !retire_valid && !blk_job_valid && !qp_req_valid,
            "valid outputs low in reset");
    end
    clear_models();
    // Release just after a rising edge, as the reset synchronizer does
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    check(!desc_ready && !cancel_ready, "ready low in the first cycle after reset");
    @(negedge clk);
    check(!desc_ready && !cancel_ready, "ready low in the first cycle after reset");
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================
  int        tag_next;
  int        dup_tag;
  int        first_tag;
  bit        found_all;
  dtq_desc_t d0;

  // Slot choice case: positions left per slot, free tiles per lane, and the
  // slots the rule gives for ten jobs of 16 tiles
  int        choice_left[NumLaneSlots] = '{50, 60, 5, 5, 5, 5, 5, 0, 2, 2, 0, 1};
  int        choice_free[    NumLanes] = '{256, 100, 200, 200, 40, 20};
  int        choice_slot[          10] = '{10, 8, 9, 4, 6, 5, 2, 3, 0, 1};

  initial begin
    passed            = 0;
    failed            = 0;
    cancelled_seen    = 0;
    drops_seen        = 0;
    dones_seen        = 0;
    abandons_seen     = 0;
    self_returns      = 0;
    cfree_seen        = 0;
    errors_seen       = 0;
    joint_ok_seen     = 0;
    joint_ann_seen    = 0;
    joint_drop_seen   = 0;
    joint_reuse_seen  = 0;
    load_joint        = 0;
    deferred_seen     = 0;
    blocks_started    = 0;
    blocks_done       = 0;
    len_abandons      = 0;
    len_error_events  = 0;
    len_cancel_races  = 0;
    double_errors     = 0;
    done_cancel_tag   = -1;
    pair_tag          = -1;
    early_disp        = 0;
    start_before_full = 0;
    choice_held_full  = 0;
    full_out_of_order = 0;
    blocks_lost       = 0;
    blk_active        = -1;
    late_cancel_at    = -1;
    ann_cancel_tag    = -1;
    stream_delay_max  = 6;
    blk_cancel_tag    = -1;
    blk_cancel_at     = -1;
    dc_mode           = 0;
    dc_tag            = -1;
    dc_job            = -1;
    rst_n             = 1'b0;
    run_models        = 0;
    desc_valid        = 1'b0;
    desc              = '0;
    cancel_valid      = 1'b0;
    cancel_tag        = '0;
    qp_early_valid    = 1'b0;
    qp_early_job      = '0;
    qp_early          = '0;
    qp_resp_valid     = 1'b0;
    qp_resp_job       = '0;
    qp_resp           = '0;
    qp_gap_max        = QpFullGap;
    blk_done_valid    = 1'b0;
    blk_done_job      = '0;
    blk_start_valid   = 1'b0;
    blk_start_job     = '0;
    blk_done_len_err  = 1'b0;
    blk_done_info     = '0;
    pages_freed_valid = 1'b0;
    pages_freed_count = '0;
    disp_ready        = '0;
    jobs_held         = '0;
    commit            = '0;
    for (int k = 0; k < 3; k++) stream_done[k] = '0;
    for (int l = 0; l < NumLanes; l++) begin
      ring_free[l] = RingCountW'(RingTiles);
      ring_base[l] = '0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      bank_state[b]   = '0;
      slice_params[b] = '0;
    end
    for (int s = 0; s < NumLaneSlots; s++) begin
      slot_enable[s] = 1;
      left_val[s]    = 0;
      slot_left[s]   = '0;
    end
    for (int l = 0; l < NumLanes; l++) l_bias[l] = 0;
    accepts_total = 0;
    desc_enable   = 1;
    blk_enable    = 1;
    blk_extra     = 2;
    out_enable    = 1;
    out_gap_max   = 2;
    fast_out      = 0;
    lane_min_time = 4;
    lane_max_time = 40;

    // ---- Reset, then an access in the first cycle after it -----------------
    apply_reset(4);
    run_models = 1;
    tag_next   = 1;

    // Banks invalid: a descriptor without slice start is a table error
    send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusTableError);
    wait_cycles(3);

    // ---- Slice start waits until its set is loaded ---------------------------
    send(make_desc(tag_next++, 3, 3, 0, 30, 3, 1), StatusOk);
    wait_cycles(40);
    check(!desc_ready && m_count <= 1, "slice start waits while no bank holds its set");
    load_table(3, 10);
    wait_cycles(4);
    check(active_bank == 1'b1, "first slice start swaps to the loaded bank");
    wait_idle(2000, "first slice");

    // ---- Error descriptors of every kind ------------------------------------
    send(make_desc(tag_next++, 3, 3, 0, 30, 5, 0), StatusTableError);
    send(make_desc(tag_next++, 1, 3, 0, 30, 3, 0), StatusSizeError);
    send(make_desc(tag_next++, 3, 7, 0, 30, 3, 0), StatusSizeError);
    send(make_desc(tag_next++, 6, 5, 1, 30, 3, 0), StatusSizeError);
    d0    = make_desc(tag_next++, 3, 6, 0, 30, 3, 0);
    d0.ts = 1'b1;
    send(d0, StatusSizeError);
    send(make_desc(tag_next++, 3, 3, 3, 30, 3, 0), StatusFieldError);
    d0        = make_desc(tag_next++, 3, 3, 0, 30, 3, 0);
    d0.method = 3'd5;
    send(d0, StatusFieldError);
    d0            = make_desc(tag_next++, 3, 3, 0, 30, 3, 0);
    d0.scaling_id = 5'd28;
    send(d0, StatusFieldError);
    d0            = make_desc(tag_next++, 3, 3, 0, 30, 3, 0);
    d0.scaling_id = 5'd30;
    send(d0, StatusFieldError);
    d0            = make_desc(tag_next++, 3, 3, 0, 30, 3, 0);
    d0.scaling_id = 5'd27;
    send(d0, StatusOk);
    send(make_desc(tag_next++, 3, 3, 0, -13, 3, 0), StatusQpError);
    send(make_desc(tag_next++, 3, 3, 0, -12, 3, 0), StatusOk);
    send(make_desc(tag_next++, 6, 6, 0, 63, 3, 0), StatusOk);
    send(make_desc(tag_next++, 5, 5, 2, -12, 3, 0), StatusOk);
    // Priorities: table over size, size over field, field over QP
    send(make_desc(tag_next++, 1, 3, 0, 30, 4, 0), StatusTableError);
    send(make_desc(tag_next++, 7, 3, 3, 30, 3, 0), StatusSizeError);
    send(make_desc(tag_next++, 3, 3, 3, -20, 3, 0), StatusFieldError);
    wait_idle(3000, "error kinds");

    // Duplicate tag while the first is in flight, and QP before duplicate
    blk_enable = 0;
    send(make_desc(200, 3, 3, 0, 30, 3, 0), StatusOk);
    send(make_desc(200, 3, 3, 0, 30, 3, 0), StatusDupTag);
    send(make_desc(200, 3, 3, 0, -30, 3, 0), StatusQpError);
    wait_cycles(30);
    blk_enable = 1;
    wait_idle(3000, "duplicate tags");
    // A tag is free again once its job has retired
    send(make_desc(200, 2, 2, 0, 30, 3, 0), StatusOk);
    wait_idle(3000, "tag reuse");

    // ---- Error job followed by 32 descriptors before its block ---------------
    blk_enable = 0;
    send(make_desc(tag_next++, 1, 1, 0, 30, 3, 0), StatusSizeError);
    for (int k = 0; k < 32; k++) send(make_desc(tag_next++, 2, 3, 0, 30, 3, 0), StatusOk);
    wait_cycles(200);
    check(m_count == NumJobs, "ring holds 32 jobs while the error block is missing");
    check(!desc_ready && accepted_q.size() == 1, "33rd descriptor waits in the input register");
    check(retire_tags.size() == issue_tags.size() - NumJobs, "nothing retires before its block");
    blk_enable = 1;
    wait_idle(5000, "full ring");

    // ---- Credits: 16 jobs of four pages fill the buffer ----------------------
    blk_enable = 0;
    for (int k = 0; k < 17; k++) send(make_desc(tag_next++, 6, 6, 0, 30, 3, 0), StatusOk);
    wait_cycles(100);
    check(m_count == 16, $sformatf("16 four-page jobs admitted, 17th waits (count %0d)", m_count));
    blk_enable = 1;
    wait_idle(5000, "credit stall");
    blk_enable = 0;
    for (int k = 0; k < 15; k++) send(make_desc(tag_next++, 6, 6, 0, 30, 3, 0), StatusOk);
    send(make_desc(tag_next++, 5, 4, 0, 30, 3, 0), StatusOk);
    send(make_desc(tag_next++, 6, 6, 0, 30, 3, 0), StatusOk);
    wait_cycles(100);
    check(m_count == 16, $sformatf("a four-page job waits on two free credits (count %0d)", m_count
          ));
    blk_enable = 1;
    wait_idle(5000, "partial credits");

    // ---- Cancels --------------------------------------------------------------
    // Cancel in the same cycle as the first TVALID loses
    base_cancelled = cancelled_seen;
    base_drops     = drops_seen;
    race_tag       = tag_next;
    race_mode      = 0;
    race_armed     = 1;
    send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
    wait_idle(3000, "cancel racing commit");
    check(!race_armed, "race cancel was driven");
    check(cancelled_seen == base_cancelled && drops_seen == base_drops + 1,
          "cancel with the first TVALID is dropped");
    // Cancel one cycle before the first TVALID wins
    race_tag   = tag_next;
    race_mode  = 1;
    race_armed = 1;
    send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
    wait_idle(3000, "cancel before commit");
    check(cancelled_seen == base_cancelled + 1 && drops_seen == base_drops + 1,
          "cancel one cycle before the first TVALID wins");
    // Cancel one cycle after the first TVALID loses
    race_tag   = tag_next;
    race_mode  = 2;
    race_armed = 1;
    send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
    wait_idle(3000, "cancel after commit");
    check(cancelled_seen == base_cancelled + 1 && drops_seen == base_drops + 2,
          "cancel one cycle after the first TVALID is dropped");
    // Cancel before the announcement: the queue restores the credits itself
    blk_enable = 0;
    send(make_desc(tag_next, 6, 6, 0, 30, 3, 0), StatusOk);
    while (m_count == 0) @(negedge clk);
    cancel_src_q.push_back(tag_next++);
    wait_cycles(10);
    // Cancel after the announcement, before the block: the buffer returns them
    send(make_desc(tag_next, 6, 6, 0, 30, 3, 0), StatusOk);
    wait_cycles(20);
    cancel_src_q.push_back(tag_next++);
    // Cancel in the cycle of the announcement: the buffer returns the pages
    ann_cancel_tag = tag_next;
    send(make_desc(tag_next++, 6, 6, 0, 30, 3, 0), StatusOk);
    wait_cycles(20);
    check(ann_cancel_tag == -1, "cancel driven with the announcement");
    // Cancel of an unknown tag, and a second cancel of the same tag
    cancel_src_q.push_back(250);
    cancel_src_q.push_back(tag_next - 1);
    wait_cycles(10);
    blk_enable = 1;
    wait_idle(3000, "cancels before blocks");
    check(cancelled_seen == base_cancelled + 4 && drops_seen == base_drops + 4,
          "cancels before the block: two honoured, two dropped");
    check(self_returns == 1 && cfree_seen == 3, $sformatf(
          "credit return paths of early cancels (%0d, %0d)", self_returns, cfree_seen));
    // Cancel timed around the dispatch choice, which defers the abandon
    base_cancelled = cancelled_seen;
    for (int k = 0; k < 6; k++) begin
      blk_cancel_tag   = tag_next;
      blk_cancel_delay = k;
      send(make_desc(tag_next++, 2, 2, 0, 30, 3, 0), StatusOk);
      wait_idle(3000, "cancel at dispatch");
    end
    blk_cancel_tag = -1;
    check(deferred_seen >= 1, $sformatf(
          "abandon deferred past a dispatch offer (%0d)", deferred_seen));
    check(cancelled_seen > base_cancelled, "cancels around the dispatch choice honoured");

    // Cancel while a lane holds the job
    base_abandons  = abandons_seen;
    base_cancelled = cancelled_seen;
    lane_min_time  = 200;
    lane_max_time  = 300;
    send(make_desc(tag_next, 4, 4, 0, 30, 3, 0), StatusOk);
    while (!(m_count > 0 && m_disp[m_head])) @(negedge clk);
    wait_cycles(20);
    cancel_src_q.push_back(tag_next++);
    wait_idle(3000, "cancel in a lane");
    check(cancelled_seen == base_cancelled + 1 && abandons_seen == base_abandons + 1, $sformatf(
          "cancel of a job in a lane (%0d %0d %0d %0d)",
          cancelled_seen,
          base_cancelled,
          abandons_seen,
          base_abandons
          ));
    lane_min_time = 4;
    lane_max_time = 40;

    // Cancel in the choice cycle, in the first offer cycle with the slot not
    // ready, and in the transfer cycle of a held offer. The pick skips the job
    // while it is offered, transfer cycle included, so the abandon comes two
    // cycles after the transfer, and the job retires in a later cycle.
    for (int mode = 1; mode <= 3; mode++) begin
      int base_dones;
      base_dones    = dones_seen;
      base_abandons = abandons_seen;
      for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 0;
      dc_cancel_at   = -100;
      dc_choice_at   = -100;
      dc_transfer_at = -100;
      dc_abandon_at  = -100;
      dc_retire_at   = -100;
      dc_phase       = 0;
      dc_tag         = tag_next;
      dc_mode        = mode;
      send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
      wait_idle(3000, $sformatf("cancel at dispatch, mode %0d", mode));
      dc_mode = 0;
      for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 1;
      case (mode)
        1: begin
          check(dc_cancel_at == dc_choice_at && dc_transfer_at == dc_choice_at + 1, $sformatf(
                "cancel in the choice cycle %0d (cancel %0d, transfer %0d)",
                dc_choice_at,
                dc_cancel_at,
                dc_transfer_at
                ));
        end
        2: begin
          check(
              dc_cancel_at == dc_choice_at + 1 && !dc_cancel_ready
                && dc_transfer_at == dc_cancel_at + 4,
              $sformatf(
              "cancel in the first offer cycle, slot not ready (choice %0d, cancel %0d, transfer %0d)",
              dc_choice_at,
              dc_cancel_at,
              dc_transfer_at
              ));
        end
        default: begin
          check(dc_cancel_at == dc_transfer_at && dc_transfer_at == dc_choice_at + 5, $sformatf(
                "cancel in the transfer cycle of a held offer (choice %0d, cancel %0d, transfer %0d)",
                dc_choice_at,
                dc_cancel_at,
                dc_transfer_at
                ));
        end
      endcase
      check(dc_abandon_at == dc_transfer_at + 2 && dc_abandon_at >= dc_cancel_at + 2, $sformatf(
            "abandon two cycles after the transfer, mode %0d (cancel %0d, transfer %0d, abandon %0d)",
            mode,
            dc_cancel_at,
            dc_transfer_at,
            dc_abandon_at
            ));
      check(dc_retire_at > dc_abandon_at, $sformatf(
            "retirement after the abandon, mode %0d (abandon %0d, retire %0d)",
            mode,
            dc_abandon_at,
            dc_retire_at
            ));
      check(dones_seen == base_dones + 1 && abandons_seen == base_abandons + 1, $sformatf(
            "one cancel_done and one abandon, mode %0d", mode));
    end

    // Cancel of a loaded job that is never dispatched, with an output unit that
    // completes it in the first cycle of its new status and holds no record.
    // Its abandon comes in c+2, and only the abandon keeps it from retiring
    // in that cycle.
    begin
      int tag;
      int retired_at;
      tag = tag_next++;
      for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 0;
      out_gap_max = 0;
      fast_out    = 1;
      send(make_desc(tag, 3, 3, 0, 30, 3, 0), StatusOk);
      wait_loaded(1, "cancel with a fast output unit");
      wait_cycles(3);
      dc_tag = tag;
      dc_job = -1;
      for (int k = 0; k < NumJobs; k++) if (m_valid[k] && int'(m_tag[k]) == tag) dc_job = k;
      dc_mode       = 4;
      dc_phase      = 3;
      dc_cancel_at  = -100;
      dc_abandon_at = -100;
      dc_retire_at  = -100;
      cancel_src_q.push_back(tag);
      wait_idle(3000, "cancel with a fast output unit");
      dc_mode     = 0;
      fast_out    = 0;
      out_gap_max = 2;
      for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 1;
      check(dc_abandon_at == dc_cancel_at + 2 && dc_retire_at == dc_abandon_at + 1, $sformatf(
            "never-dispatched cancel: cancel %0d, abandon %0d, retire %0d",
            dc_cancel_at,
            dc_abandon_at,
            dc_retire_at
            ));
    end

    // Length error of a job chosen before its block ended: abandoned, and no
    // cancel_done
    begin
      int base_dones;
      int base_len;
      base_dones            = dones_seen;
      base_len              = len_abandons;
      base_abandons         = abandons_seen;
      base_drops            = drops_seen;
      len_err_tag[tag_next] = 1;
      send(make_desc(tag_next++, 6, 6, 0, 30, 3, 0), StatusOk);
      wait_idle(3000, "length error of a chosen job");
      len_err_tag.delete(tag_next - 1);
      check(len_abandons == base_len + 1 && abandons_seen == base_abandons + 1, $sformatf(
            "length error of a chosen job abandoned (%0d)", len_abandons - base_len));
      check(dones_seen == base_dones && drops_seen == base_drops,
            "no cancel event for a length-error abandon");
    end

    // Job errors of length errors: one for a length error, none when a cancel
    // in the cycle of the block report wins, and two when an error admission
    // meets the report
    begin
      int base_events;
      int base_races;
      int base_double;
      int base_dones;
      base_events           = len_error_events;
      len_err_tag[tag_next] = 1;
      send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
      wait_idle(3000, "length error event");
      len_err_tag.delete(tag_next - 1);
      check(len_error_events == base_events + 1, $sformatf(
            "one job error for a length error (%0d)", len_error_events - base_events));

      base_events           = len_error_events;
      base_races            = len_cancel_races;
      base_dones            = dones_seen;
      len_err_tag[tag_next] = 1;
      done_cancel_tag       = tag_next;
      send(make_desc(tag_next++, 3, 3, 0, 30, 3, 0), StatusOk);
      wait_idle(3000, "cancel with a length error");
      len_err_tag.delete(tag_next - 1);
      check(
          done_cancel_tag == -1 && len_cancel_races == base_races + 1
            && dones_seen == base_dones + 1,
          "cancel honoured in the cycle of a length error");
      check(len_error_events == base_events, "no job error when the cancel wins");

      base_events           = len_error_events;
      base_double           = double_errors;
      len_err_tag[tag_next] = 1;
      pair_tag              = tag_next;
      pair_desc             = make_desc(tag_next + 1, 1, 3, 0, 30, 3, 0);
      send(make_desc(tag_next, 3, 3, 0, 30, 3, 0), StatusOk);
      tag_next += 2;
      wait_idle(3000, "error admission with a length error");
      len_err_tag.delete(tag_next - 2);
      check(
          pair_tag == -1 && len_error_events == base_events + 1 && double_errors == base_double + 1,
          $sformatf(
          "error admission and length error in one cycle count two (%0d)",
          double_errors - base_double
          ));
    end

    // ---- Bank swap while jobs of the old set are in flight -------------------
    load_table(7, 8);
    lane_min_time = 100;
    lane_max_time = 150;
    for (int k = 0; k < 4; k++) send(make_desc(tag_next++, 4, 4, 0, 30, 3, 0), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 1), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, -1, 7, 0), StatusQpError);
    send(make_desc(tag_next++, 4, 4, 0, 0, 7, 0), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, 30, 3, 0), StatusTableError);
    wait_cycles(60);
    check(active_bank == 1'b0 && bank_busy[1] && bank_busy[0], "swap while the old bank is busy");
    // Slice start naming a set still loading waits, then swaps
    fork
      load_table(9, 10);
    join_none
    wait_cycles(2);
    send(make_desc(tag_next++, 3, 3, 0, 30, 9, 1), StatusOk);
    wait_cycles(30);
    check(active_bank == 1'b0 && desc_valid == 1'b0 && !desc_ready,
          "slice start waits for a load in progress");
    wait_idle(5000, "bank swap");
    check(active_bank == 1'b1, "slice start swaps after the load");
    // Swap back to a set that is still ready in the other bank
    send(make_desc(tag_next++, 3, 3, 0, 30, 7, 1), StatusOk);
    wait_idle(3000, "swap back");
    check(active_bank == 1'b0, "swap back to the retained set");
    // A slice start held by a full ring swaps only when it is admitted
    blk_enable = 0;
    for (int k = 0; k < 32; k++) send(make_desc(tag_next++, 2, 2, 0, 30, 7, 0), StatusOk);
    send(make_desc(tag_next++, 2, 2, 0, 30, 9, 1), StatusOk);
    send(make_desc(tag_next++, 2, 2, 0, 30, 9, 0), StatusOk);
    wait_cycles(100);
    check(m_count == 32 && active_bank == 1'b0,
          "slice start waits for a ring entry without swapping");
    blk_enable = 1;
    wait_idle(5000, "slice start behind a full ring");
    check(active_bank == 1'b1, "slice start swaps once admitted");
    send(make_desc(tag_next++, 3, 3, 0, 30, 7, 1), StatusOk);
    wait_idle(3000, "swap back again");
    lane_min_time = 4;
    lane_max_time = 40;

    check_credits_full("directed part");

    // ---- Descriptor port at one descriptor per cycle -------------------------
    // Each descriptor sees the tags, active bank and credits left by the one
    // taken the cycle before. Set 7 (8 bits) is active in bank 0 and set 9
    // (10 bits) is ready in bank 1.
    blk_enable  = 0;
    desc_enable = 0;
    send(make_desc(tag_next, 2, 2, 0, 30, 7, 0), StatusOk);
    send(make_desc(tag_next++, 2, 2, 0, 30, 7, 0), StatusDupTag);
    dup_tag = tag_next;
    send(make_desc(tag_next++, 3, 3, 0, 30, 9, 1), StatusOk);
    send(make_desc(tag_next++, 3, 3, 0, -12, 9, 0), StatusOk);
    send(make_desc(tag_next++, 3, 3, 0, 30, 7, 0), StatusTableError);
    send(make_desc(tag_next++, 3, 3, 0, 30, 7, 1), StatusOk);
    send(make_desc(tag_next++, 3, 3, 0, -1, 7, 0), StatusQpError);
    send(make_desc(tag_next++, 3, 3, 0, 0, 7, 0), StatusOk);
    send(make_desc(dup_tag, 3, 3, 0, 30, 7, 0), StatusDupTag);
    send(make_desc(tag_next, 4, 4, 0, 30, 7, 0), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusDupTag);
    send(make_desc(tag_next++, 5, 5, 1, 30, 7, 0), StatusOk);
    desc_run(12, 12, 0);
    wait_cycles(4);
    check(m_count == 12 && active_bank == 1'b0, $sformatf(
          "back-to-back run admitted (count %0d, bank %0d)", m_count, active_bank));
    blk_enable = 1;
    wait_idle(3000, "descriptor run");

    // Ring limit: 32 admitted one per cycle, the 33rd taken and held
    blk_enable  = 0;
    desc_enable = 0;
    for (int k = 0; k < 34; k++) send(make_desc(tag_next++, 2, 2, 0, 30, 7, 0), StatusOk);
    desc_run(33, 32, 8);
    check(m_count == NumJobs && accepted_q.size() == 1 && !desc_ready, $sformatf(
          "ring limit after a back-to-back run (count %0d)", m_count));
    blk_enable = 1;
    wait_idle(5000, "ring limit run");

    // Credits: 16 four-page jobs admitted one per cycle, the 17th taken and held
    blk_enable  = 0;
    desc_enable = 0;
    for (int k = 0; k < 18; k++) send(make_desc(tag_next++, 6, 6, 0, 30, 7, 0), StatusOk);
    desc_run(17, 16, 8);
    check(m_count == 16 && accepted_q.size() == 1 && !desc_ready, $sformatf(
          "credit limit after a back-to-back run (count %0d)", m_count));
    blk_enable = 1;
    wait_idle(5000, "credit run");

    // ---- Dispatcher: one job per cycle and the slot choice ---------------------
    // Ten loaded jobs of 16 tiles meet slots of different positions left and
    // lanes of different free ring space (slot 7 not ready). By the rule the
    // order of slots is 10, 8, 9, 4, 6, 5, 2, 3, 0, 1: slot 11 has too little
    // space, 9 still fits after 8 took 16 tiles of lane 4, 6 wins over 5
    // because lane 2 has 16 tiles fewer after slot 4, and index breaks the rest.
    lane_min_time = 300;
    lane_max_time = 400;
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 0;
    for (int k = 0; k < 10; k++) send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusOk);
    wait_loaded(10, "slot choice");
    disp_log.delete();
    for (int s = 0; s < NumLaneSlots; s++) left_val[s] = choice_left[s];
    for (int l = 0; l < NumLanes; l++) l_bias[l] = RingTiles - choice_free[l];
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = (s != 7);
    wait_cycles(30);
    check(disp_log.size() == 10, $sformatf("ten dispatches (%0d)", disp_log.size()));
    for (int k = 0; k < 10 && k < disp_log.size(); k++) begin
      check(disp_log[k].slot == choice_slot[k], $sformatf(
            "dispatch %0d to slot %0d, expected %0d", k, disp_log[k].slot, choice_slot[k]));
      if (k > 0) begin
        check(disp_log[k].cycle == disp_log[k-1].cycle + 1, $sformatf(
              "dispatch %0d in the cycle after the one before", k));
      end
    end
    for (int s = 0; s < NumLaneSlots; s++) begin
      left_val[s]    = 0;
      slot_enable[s] = 1;
    end
    for (int l = 0; l < NumLanes; l++) l_bias[l] = 0;
    lane_min_time = 4;
    lane_max_time = 40;
    wait_idle(3000, "slot choice");

    // Two jobs for one lane whose ring holds only one of them: the second
    // waits for the first one's space
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 0;
    first_tag = tag_next;
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusOk);
    wait_loaded(2, "one ring for two jobs");
    disp_log.delete();
    l_bias[0]      = RingTiles - 20;
    slot_enable[0] = 1;
    slot_enable[1] = 1;
    wait_idle(3000, "one ring for two jobs");
    check(disp_log.size() == 2 && disp_log[0].slot == 0 && disp_log[0].tag == first_tag,
          "first job to slot 0");
    if (disp_log.size() == 2 && retire_cycle.exists(first_tag)) begin
      check(disp_log[1].cycle > retire_cycle[first_tag], $sformatf(
            "second job dispatched after the first retired (%0d, %0d)",
            disp_log[1].cycle,
            retire_cycle[first_tag]
            ));
    end

    // The same lane with room for both: back to back, the second at the next base
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 0;
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusOk);
    send(make_desc(tag_next++, 4, 4, 0, 30, 7, 0), StatusOk);
    wait_loaded(2, "one ring for two jobs, room for both");
    disp_log.delete();
    l_bias[0]      = RingTiles - 32;
    slot_enable[0] = 1;
    slot_enable[1] = 1;
    wait_cycles(10);
    check(disp_log.size() == 2, "both jobs dispatched");
    if (disp_log.size() == 2) begin
      check(
          disp_log[0].slot == 0 && disp_log[1].slot == 1
            && disp_log[1].cycle == disp_log[0].cycle + 1,
          "both jobs to lane 0 back to back");
      check(disp_log[1].base == (disp_log[0].base + 16) % RingTiles,
            "second job placed after the first one's reservation");
    end
    l_bias[0] = 0;
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 1;
    wait_idle(3000, "room for both");

    // Ring full with every job issued: 12 jobs in the 12 slots and 20 error
    // jobs passed over, none retiring while the output unit holds back
    out_enable    = 0;
    lane_min_time = 60;
    lane_max_time = 80;
    for (int k = 0; k < NumJobs; k++) begin
      if (k % 8 < 3) send(make_desc(tag_next++, 2, 2, 0, 30, 7, 0), StatusOk);
      else send(make_desc(tag_next++, 1, 3, 0, 30, 7, 0), StatusSizeError);
    end
    send(make_desc(tag_next++, 2, 2, 0, 30, 7, 0), StatusOk);
    wait_cycles(200);
    found_all = 1;
    for (int j = 0; j < NumJobs; j++) if (!m_valid[j] || !m_issued[j]) found_all = 0;
    check(m_count == NumJobs && found_all && !desc_ready, $sformatf(
          "ring full with every job issued (count %0d)", m_count));
    out_enable    = 1;
    lane_min_time = 4;
    lane_max_time = 40;
    wait_idle(5000, "ring full and issued");

    check_credits_full("rate tests");

    // ---- Joint jobs -------------------------------------------------------------
    // Set 7 (8 bits) is active in bank 0 and set 9 (10 bits) is ready in bank 1,
    // neither with the CbCr table. A joint job that is otherwise valid fails.
    send(make_joint(tag_next++, 3, 3, 1, 30, 7, 0, 2, 1, 0), StatusFieldError);
    wait_idle(3000, "joint job without the table");

    // Set 11 (10 bits) with the CbCr table into bank 1. A joint job on the
    // active bank 0 still fails, and a slice start to set 11 binds to bank 1
    // after its swap and passes.
    load_table(11, 10, 1);
    send(make_joint(tag_next++, 3, 3, 1, 30, 7, 0, 2, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 1, 1, 1, 1), StatusOk);
    // Mode 1: Cb and intra only
    send(make_joint(tag_next++, 4, 3, 1, 30, 11, 0, 1, 1, 0), StatusOk);
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 0, 1, 0, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 1, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 0, 30, 11, 0, 1, 1, 0), StatusFieldError);
    // Mode 2: Cb, intra or inter
    send(make_joint(tag_next++, 5, 5, 1, 30, 11, 0, 2, 1, 1), StatusOk);
    send(make_joint(tag_next++, 2, 4, 1, 30, 11, 0, 2, 0, 1), StatusOk);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 2, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 2, 0, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 0, 30, 11, 0, 2, 0, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 3, 30, 11, 0, 2, 1, 0), StatusFieldError);
    // Mode 3: Cr and intra only
    send(make_joint(tag_next++, 3, 4, 2, 30, 11, 0, 3, 1, 1), StatusOk);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 3, 0, 1), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 0, 3, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 0, 30, 11, 0, 3, 1, 0), StatusFieldError);
    // No joint mode: ordinary jobs on every component, csign ignored
    send(make_joint(tag_next++, 3, 3, 0, 30, 11, 0, 0, 0, 1), StatusOk);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 0, 1, 0), StatusOk);
    // Order: table, size, field, QP and duplicate tag
    send(make_joint(tag_next++, 3, 3, 0, 30, 7, 0, 3, 0, 0), StatusTableError);
    send(make_joint(tag_next++, 1, 3, 0, 30, 11, 0, 3, 0, 0), StatusSizeError);
    send(make_joint(tag_next++, 6, 3, 1, 30, 11, 0, 2, 1, 0), StatusSizeError);
    send(make_joint(tag_next++, 3, 3, 2, -13, 11, 0, 1, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, -13, 11, 0, 1, 1, 0), StatusQpError);
    send(make_joint(tag_next++, 3, 3, 1, -12, 11, 0, 1, 1, 0), StatusOk);
    wait_idle(3000, "joint checks");
    blk_enable = 0;
    dup_tag    = tag_next++;
    send(make_joint(dup_tag, 3, 3, 1, 30, 11, 0, 2, 0, 0), StatusOk);
    send(make_joint(dup_tag, 3, 3, 1, 30, 11, 0, 3, 1, 0), StatusFieldError);
    send(make_joint(dup_tag, 3, 3, 1, 30, 11, 0, 2, 1, 0), StatusDupTag);
    wait_cycles(30);
    blk_enable = 1;
    wait_idle(3000, "joint field error before a duplicate tag");

    // Swap back to set 7: the slice start binds to bank 0, which has no table,
    // and still swaps. A missing table comes before the QP check (-1 at 8 bits).
    send(make_joint(tag_next++, 3, 3, 1, 30, 7, 1, 2, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, -1, 7, 0, 2, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, -1, 7, 0, 0, 1, 0), StatusQpError);
    wait_idle(3000, "joint slice start to a bank without the table");
    check(active_bank == 1'b0, "slice start of a joint field error swaps");

    // Back to back, each joint job checked against the bank that the slice
    // start of the cycle before made active
    blk_enable  = 0;
    desc_enable = 0;
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 1, 2, 0, 0), StatusOk);
    send(make_joint(tag_next++, 3, 3, 2, 30, 11, 0, 3, 1, 1), StatusOk);
    send(make_joint(tag_next++, 3, 3, 1, 30, 7, 1, 2, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 2, 30, 7, 0, 3, 1, 0), StatusFieldError);
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 1, 1, 1, 1), StatusOk);
    send(make_joint(tag_next++, 3, 3, 1, 30, 11, 0, 2, 1, 1), StatusOk);
    desc_run(6, 6, 0);
    blk_enable = 1;
    wait_idle(3000, "joint back to back");
    check(active_bank == 1'b1, "back-to-back joint run ends on bank 1");

    // A joint job cancelled before its announcement is announced with drop
    // and no joint fields, and one with a length error reports none
    begin
      int base_drop;
      base_drop  = joint_drop_seen;
      blk_enable = 0;
      send(make_joint(tag_next, 4, 4, 2, 30, 11, 0, 3, 1, 1), StatusOk);
      while (m_count == 0) @(negedge clk);
      cancel_src_q.push_back(tag_next++);
      wait_cycles(10);
      len_err_tag[tag_next%256] = 1;
      send(make_joint(tag_next++, 4, 4, 1, 30, 11, 0, 1, 1, 1), StatusOk);
      wait_cycles(10);
      blk_enable = 1;
      wait_idle(3000, "joint cancel and length error");
      len_err_tag.delete((tag_next - 1) % 256);
      check(joint_drop_seen == base_drop + 1, "joint job cancelled before its announcement");
    end

    // Every entry taken again after a joint job: 32 joint jobs, then 32
    // ordinary jobs in the same entries
    begin
      int base_reuse;
      base_reuse = joint_reuse_seen;
      for (int k = 0; k < 2 * NumJobs; k++) begin
        if (k < NumJobs)
          d0 = make_joint(
              tag_next++, 2 + k % 4, 2 + (k / 4) % 4, 1 + k % 2, 30, 11, 0, 2 + k % 2, 1, k[2]
          );
        else d0 = make_desc(tag_next++, 2 + k % 4, 3, k % 3, 30, 11, 0);
        send(d0, StatusOk);
      end
      wait_idle(5000, "joint entries reused");
      check(joint_reuse_seen - base_reuse >= NumJobs, $sformatf(
            "entries reused after a joint job (%0d)", joint_reuse_seen - base_reuse));
    end

    // Both banks with the CbCr table for the random part: set 9 into bank 0,
    // then set 7 (8 bits) back into bank 1, set 7 active
    send(make_desc(tag_next++, 3, 3, 0, 30, 11, 0), StatusOk);
    wait_idle(3000, "joint part done");
    load_table(9, 10, 1);
    send(make_desc(tag_next++, 3, 3, 0, 30, 9, 1), StatusOk);
    wait_idle(3000, "swap to set 9");
    load_table(7, 8, 1);
    send(make_desc(tag_next++, 3, 3, 0, 30, 7, 1), StatusOk);
    wait_idle(3000, "swap to set 7");
    check(active_bank == 1'b1, "set 7 active in bank 1");

    // ---- Random traffic with back-pressure ------------------------------------
    // Full answers up to 24 cycles after their early answers, in any order
    out_gap_max = 4;
    blk_extra   = 4;
    qp_gap_max  = 24;
    for (int n = 0; n < 600; n++) begin
      int lw;
      int lh;
      int tag;
      lw = $urandom_range(6, 2);
      lh = $urandom_range(6, 2);
      tag = $urandom_range(255, 0);
      d0 = make_desc(
          tag,
          lw,
          lh,
          $urandom_range(
              9, 0
          ) == 0 ? 1 : 0,
          $urandom_range(
              63, 0
          ) - 14,
          $urandom_range(
              19, 0
          ) == 0 ? 9 : 7,
          $urandom_range(
              49, 0) == 0
      );
      if ($urandom_range(29, 0) == 0) d0.method = 3'd6;
      if ($urandom_range(2, 0) == 0) begin
        d0.joint = 2'($urandom_range(3, 1));
        d0.csign = 1'($urandom_range(1, 0));
        if ($urandom_range(3, 0) != 0) d0.comp = (d0.joint == 2'd3) ? 2'd2 : 2'd1;
        if ($urandom_range(1, 0) == 0) begin
          d0.log2w = 3'($urandom_range(5, 2));
          d0.log2h = 3'($urandom_range(5, 2));
        end
      end
      if ($urandom_range(19, 0) == 0) len_err_tag[tag] = 1;
      else if (len_err_tag.exists(tag)) len_err_tag.delete(tag);
      send(d0, -1);
      if ($urandom_range(5, 0) == 0) cancel_src_q.push_back($urandom_range(255, 0));
      if ($urandom_range(3, 0) == 0) begin
        for (int s = 0; s < NumLaneSlots; s++) begin
          case ($urandom_range(
              2, 0
          ))
            0:       left_val[s] = 0;
            1:       left_val[s] = $urandom_range(40, 0);
            default: left_val[s] = $urandom_range(2047, 0);
          endcase
        end
      end
      if ($urandom_range(3, 0) == 0) wait_cycles($urandom_range(20, 1));
      for (int s = 0; s < NumLaneSlots; s++)
      slot_enable[s] = ($urandom_range(7, 0) != 0) || slot_busy[s];
      if (n == 300) begin
        // Reset in mid-traffic, then an access in its first cycle
        check(retire_tags.size() <= issue_tags.size(), "retired before reset is a prefix");
        for (int k = 0; k < retire_tags.size(); k++) begin
          if (retire_tags[k] != issue_tags[k]) check(0, "retire order before reset");
        end
        issue_tags.delete();
        retire_tags.delete();
        for (int b = 0; b < NumBanks; b++) bank_state[b] = '0;
        apply_reset(3);
        desc_valid = 1'b1;
        desc       = make_desc(1, 3, 3, 0, 30, 3, 0);
        @(posedge clk);
        #1;
        check(desc_ready, "descriptor taken in the second cycle after reset");
        @(posedge clk);
        #1;
        accepted_q.push_back(desc);
        want_acc_q.push_back(StatusTableError);
        adm_due_q.push_back(-1);
        desc_valid = 1'b0;
        run_models = 1;
        load_table(7, 10, 1);
        send(make_desc(2, 3, 3, 0, 30, 7, 1), StatusOk);
        wait_idle(2000, "first slice after reset");
        load_table(9, 10);
      end
    end
    for (int s = 0; s < NumLaneSlots; s++) slot_enable[s] = 1;
    wait_idle(RetireTimeout, "random traffic");

    // ---- Final checks -----------------------------------------------------------
    check(retire_tags.size() == issue_tags.size(), "every issued job retired");
    for (int k = 0; k < retire_tags.size() && k < issue_tags.size(); k++) begin
      if (retire_tags[k] != issue_tags[k]) check(0, $sformatf("retire order at %0d", k));
    end
    check(cancelled_seen >= 5, $sformatf("cancelled jobs completed (%0d)", cancelled_seen));
    check(blocks_done + blocks_lost == blocks_started, $sformatf(
          "every matched block consumed: %0d matched, %0d consumed, %0d cut by a reset",
          blocks_started,
          blocks_done,
          blocks_lost
          ));
    check(early_disp >= 20, $sformatf("jobs offered before their block report (%0d)", early_disp));
    check(start_before_full >= 20 && choice_held_full >= 20 && full_out_of_order >= 20, $sformatf(
          "blocks matched before the full answer (%0d), choices held for it (%0d), full answers out of order (%0d)",
          start_before_full,
          choice_held_full,
          full_out_of_order
          ));
    check(len_abandons >= 1, $sformatf("length errors of chosen jobs abandoned (%0d)", len_abandons
          ));
    check(errors_seen >= 30, $sformatf("error jobs completed (%0d)", errors_seen));
    check(len_error_events >= 5, $sformatf("job errors of length errors (%0d)", len_error_events));
    check(joint_ok_seen >= 50 && joint_ann_seen >= 50, $sformatf(
          "joint jobs admitted (%0d) and announced (%0d)", joint_ok_seen, joint_ann_seen));
    check_credits_full("random part");
    $display(
        "blocks matched before the full answer %0d, choices held for it %0d, full answers out of order %0d",
        start_before_full, choice_held_full, full_out_of_order);
    $display(
        "job errors of length errors %0d, cancels winning over a length error %0d, counts of two %0d",
        len_error_events, len_cancel_races, double_errors);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(HalfPeriod * 2 * 400000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
