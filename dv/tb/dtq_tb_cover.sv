// =============================================================================
// dtq_tb_cover.sv : test plan cover points on dtq_top
// =============================================================================

`timescale 1ns / 1ps

// Read before the testbench package, the covergroups below make the
// simulator lose its implicit std import for the files that follow, so the
// package is imported here.
import std::*;

module dtq_tb_cover
  import dtq_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     desc_valid_i,
    input logic                     desc_ready_o,
    input dtq_desc_t                desc_i,
    input logic                     cancel_valid_i,
    input logic                     cancel_ready_o,
    input logic      [    TagW-1:0] cancel_tag_i,
    input logic                     coef_tvalid_i,
    input logic                     coef_tready_o,
    input logic      [   AxisW-1:0] coef_tdata_i,
    input logic      [    TagW-1:0] coef_tid_i,
    input logic                     coef_tlast_i,
    input logic                     coef_tuser_i,
    input logic                     lvl_tvalid_o,
    input logic                     lvl_tready_i,
    input logic      [   AxisW-1:0] lvl_tdata_o,
    input logic      [    TagW-1:0] lvl_tid_o,
    input logic                     lvl_tlast_o,
    input logic                     rec_tvalid_o,
    input logic                     rec_tready_i,
    input logic      [    TagW-1:0] rec_tid_o,
    input logic                     met_tvalid_o,
    input logic                     met_tready_i,
    input logic      [   AxisW-1:0] met_tdata_o,
    input logic      [    TagW-1:0] met_tid_o,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic      [ApbAddrW-1:0] paddr_i,
    input logic      [ApbDataW-1:0] pwdata_i,
    input logic                     pready_o,
    input logic      [ApbDataW-1:0] prdata_o,
    input logic                     m_axi_arvalid_o,
    input logic                     m_axi_arready_i,
    input logic                     m_axi_rvalid_i,
    input logic                     m_axi_rready_o,
    input logic      [         1:0] m_axi_rresp_i
);

  localparam int Window = 256;
  // Rising edges after reset with every ready output still low
  localparam int QuietEdges = 3;
  localparam int MaxCoef = 32767;
  // Traceback of a 32x32 block at eight positions per cycle
  localparam int TracebackCycles = 128;
  // Traceback cycles of the first survivor page at four stages per cycle
  localparam int PageTracebackCycles = 64;

  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqRaw = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrLoadLength = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrLoadCmd = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrDzOffset = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrCntTid = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrCntLen = 12'h054;
  localparam logic [2:0] LoadResultMalformed = 3'd3;

  // How a joint block ended
  localparam int FrameNone = 0;
  localparam int FrameWhole = 1;
  localparam int FrameShort = 2;
  localparam int FrameTlastCb = 3;
  localparam int FrameTuserAfterCb = 4;
  localparam int FrameLong = 5;

  // ===========================================================================
  // Lane probes
  // ===========================================================================
  logic         lane_issue   [NumLanes];
  dtq_cand_in_t lane_cg_in   [NumLanes];
  logic         lane_tb_valid[NumLanes];
  logic         lane_tb_ready[NumLanes];
  dtq_tb_job_t  lane_tb_job  [NumLanes];

  for (genvar l = 0; l < NumLanes; l++) begin : g_probe
    assign lane_issue[l]    = g_lane[l].u_lane.issue;
    assign lane_cg_in[l]    = g_lane[l].u_lane.cg_in;
    assign lane_tb_valid[l] = g_lane[l].u_lane.tb_job_valid;
    assign lane_tb_ready[l] = g_lane[l].u_lane.tb_job_ready;
    assign lane_tb_job[l]   = g_lane[l].u_lane.tb_job;
  end

  // ===========================================================================
  // Port transfers
  // ===========================================================================
  wire         desc_fire = desc_valid_i && desc_ready_o;
  wire         cancel_fire = cancel_valid_i && cancel_ready_o;
  wire         coef_fire = coef_tvalid_i && coef_tready_o;
  wire         lvl_fire = lvl_tvalid_o && lvl_tready_i;
  wire         met_fire = met_tvalid_o && met_tready_i;
  wire         r_fire = m_axi_rvalid_i && m_axi_rready_o;
  wire         apb_done = psel_i && penable_i && pready_o;
  wire         apb_write = apb_done && pwrite_i;
  wire         apb_read = apb_done && !pwrite_i;
  wire         load_start = apb_write && (paddr_i == AddrLoadCmd) && pwdata_i[31];

  dtq_metric_t met;
  assign met = dtq_metric_t'(met_tdata_o);

  // ===========================================================================
  // Job record, indexed by accept count since reset
  // ===========================================================================
  // Jobs complete in issue order, so the live jobs are exactly the accept
  // indices from done_count to accept_count - 1, and a job id is its index
  // modulo NumJobs.
  dtq_desc_t       job_desc        [Window];
  logic      [3:0] job_status      [Window];
  int              job_in_count    [Window];
  bit              job_in_done     [Window];
  bit              job_in_full     [Window];
  int              job_in_diag     [Window];
  bit              job_started     [Window];
  int              job_lane        [Window];
  int              job_slot        [Window];
  bit              job_tb_done     [Window];
  bit              job_out_seen    [Window];
  longint          job_out_cycle   [Window];
  int              job_lvl_tiles   [Window];
  bit              job_lvl_last_nz [Window];
  bit              job_overlap     [Window];
  bit              job_overlap_ts  [Window];
  bit              job_cancel_tb   [Window];
  bit              job_cancel_wait [Window];
  bit              job_cancel_loop [Window];
  bit              job_cancel_dq   [Window];
  bit              job_after_free  [Window];
  bit              job_after_reset [Window];
  bit              job_stale_tag   [Window];
  bit              job_before_load [Window];
  bit              job_other_load  [Window];
  bit              job_after_dz    [Window];
  longint          job_tb_cycle    [Window];
  int              job_in_max      [Window];
  bit              job_in_gap      [Window];
  bit              job_last_decides[Window];
  bit              job_took_idle   [Window];
  int              job_lvl_beats   [Window];
  bit              job_cg0_coded   [Window];
  bit              job_cancel_held [Window];
  int              job_frame       [Window];

  int              accept_count;
  int              done_count;
  int              in_next;
  bit              in_block;
  bit              in_matched;
  bit              gap_since_beat;
  longint          cycle;
  int              since_reset;
  bit              rst_q;

  function automatic int live_index_of_id(int id);
    int index = done_count + ((id - done_count) % NumJobs + NumJobs) % NumJobs;
    return (index < accept_count) ? index : -1;
  endfunction

  function automatic int live_index_of_tag(logic [TagW-1:0] tag);
    for (int k = done_count; k < accept_count; k++)
    if (job_desc[k%Window].tag == tag && job_status[k%Window] == 4'hF) return k;
    return -1;
  endfunction

  function automatic int job_tiles(int w);
    int cgs_w = (job_desc[w].log2w >= 3'd5) ? 8 : (1 << (int'(job_desc[w].log2w) - 2));
    int cgs_h = (job_desc[w].log2h >= 3'd5) ? 8 : (1 << (int'(job_desc[w].log2h) - 2));
    return cgs_w * cgs_h;
  endfunction

  function automatic bit is_32x32(int index);
    return job_desc[index%Window].log2w == 3'd5 && job_desc[index%Window].log2h == 3'd5;
  endfunction

  // ===========================================================================
  // Tables and events across jobs
  // ===========================================================================
  bit           tag_errored       [1 << TagW];
  int           tag_index         [1 << TagW];
  bit           tag_cancelled     [1 << TagW];
  int           lane_last_tb      [ NumLanes];
  longint       lane_last_tb_at   [ NumLanes];
  int           slot_job          [ NumLanes] [NumSlots];
  logic   [5:0] slot_size_1       [ NumLanes] [NumSlots];
  logic   [5:0] slot_size_2       [ NumLanes] [NumSlots];

  bit           pages_freed;
  bit           reset_in_block;
  bit           reset_in_traffic;
  int           stale_tag;
  bit           dz_written;
  bit           dz_clamp_written;
  int           loads_since_slice;
  int           load_set;
  int           load_length;
  longint       load_beats_left;
  bit           load_done_seen;
  bit           load_set_named;
  bit           ar_pending;
  bit           beat_held_q;
  bit           ar_held_q;
  int           cur_set;
  int           prev_set;
  int           dense_run;
  longint       dense_last_cycle;

  // Events of one cycle, one flag each
  typedef enum int {
    EvC04QpMin,
    EvC04QpMax,
    EvC05Gamma04x16,
    EvC05Gamma032x8,
    EvC05Gamma1,
    EvC06Span3,
    EvC06Span4,
    EvC08Swap,
    EvC09CancelTraceback,
    EvC11PairWaits,
    EvC12SlotChain,
    EvC13ErrorThen32,
    EvC14ResetBlock,
    EvC15TwoLoads,
    EvC16SliceFirst,
    EvC17BusError,
    EvC18SameCycle,
    EvC18OneLate,
    EvC19CancelWaiting,
    EvC20BeyondLast,
    EvC21FullScale,
    EvC21Qp63Small,
    EvC22AfterFree,
    EvC23UnusedSet,
    EvC25SwapBack,
    EvC26DenseRun,
    EvC27StaleTag,
    EvC30ResetTraffic,
    EvC31ApbFirst,
    EvC31DescFirst,
    EvC32CoefGapInBlock,
    EvC32CoefGapBefore,
    EvC33DzClamp,
    EvC33DzJob,
    EvC35TsLastCg,
    EvC36TsLoop,
    EvC36TsTraceback,
    EvC37TsSwap,
    EvC38FailWaiting,
    EvC39OtherWaiting,
    EvC40ResetBeat,
    EvC40ResetAr,
    EvC40ResetBurst,
    EvC42LastTile,
    EvC42LenErrorGap,
    EvC43FollowsLastIdle,
    EvC45ZeroRate,
    EvC46CancelHeld,
    EvC48SatMode1,
    EvC48SatMode3,
    EvC49JointWhole,
    EvC49JointShort,
    EvC49JointTlastCb,
    EvC49JointTuserAfterCb,
    EvC49JointTidMismatch,
    EvC49JointDropped,
    EvC49JointResetCbHeld,
    EvCount
  } cover_event_e;

  logic [    EvCount-1:0] hit;
  logic [    EvCount-1:0] ev_q;

  // The reuse of a cancelled tag is often the last job of a test, which may end
  // on the edge after its metric beat, so this cover reads its flags on the
  // edge of the beat itself.
  logic [(1 << TagW)-1:0] tag_reused_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_reused_q <= '0;
    end else if (met_fire) begin
      tag_reused_q[met_tid_o] <= met.status == StatusCancelled;
    end
  end

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  logic [2:0] smp_method;
  logic       smp_chroma;
  logic       smp_intra;
  logic [2:0] smp_log2w;
  logic [2:0] smp_log2h;
  logic [1:0] smp_comp;
  logic [6:0] smp_qp;
  logic [3:0] smp_status;
  logic [1:0] smp_joint;
  logic       smp_csign;

  covergroup cg_c01_methods;
    cp_method: coverpoint smp_method {
      bins dz = {0}; bins rdoq = {1}; bins sdh = {2}; bins dq = {3};
    }
    cp_chroma: coverpoint smp_chroma {bins luma = {0}; bins chroma = {1};}
    cp_intra: coverpoint smp_intra {bins inter = {0}; bins intra = {1};}
    x_method_comp_intra: cross cp_method, cp_chroma, cp_intra;
  endgroup

  covergroup cg_c02_luma_sizes;
    cp_w: coverpoint smp_log2w {
      bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5}; bins w64 = {6};
    }
    cp_h: coverpoint smp_log2h {
      bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5}; bins h64 = {6};
    }
    x_size: cross cp_w, cp_h;
  endgroup

  covergroup cg_c02_chroma_sizes;
    cp_w: coverpoint smp_log2w {bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5};}
    cp_h: coverpoint smp_log2h {bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5};}
    x_size: cross cp_w, cp_h;
  endgroup

  covergroup cg_c03_ts_sizes;
    cp_w: coverpoint smp_log2w {bins w4 = {2}; bins w8 = {3}; bins w16 = {4}; bins w32 = {5};}
    cp_h: coverpoint smp_log2h {bins h4 = {2}; bins h8 = {3}; bins h16 = {4}; bins h32 = {5};}
    cp_method: coverpoint smp_method {
      bins dz = {0}; bins rdoq = {1}; bins sdh = {2}; bins dq = {3};
    }
    x_size: cross cp_w, cp_h;
  endgroup

  covergroup cg_c28_status;
    cp_status: coverpoint smp_status {
      bins ok = {0};
      bins cancelled = {1};
      bins size_error = {2};
      bins qp_error = {3};
      bins field_error = {4};
      bins dup_tag = {5};
      bins table_error = {6};
      bins len_error = {7};
    }
  endgroup

  covergroup cg_c34_ts_qp;
    cp_qp: coverpoint smp_qp {bins qp_min = {7'h74}; bins qp_max = {63};}
    cp_comp: coverpoint smp_comp {bins y = {0}; bins cb = {1}; bins cr = {2};}
    x_qp_comp: cross cp_qp, cp_comp;
  endgroup

  logic smp_cg0_coded;

  covergroup cg_c44_cg0_flag;
    cp_method: coverpoint smp_method {
      bins dz = {0}; bins rdoq = {1}; bins sdh = {2}; bins dq = {3};
    }
    cp_cg0: coverpoint smp_cg0_coded {bins uncoded = {0}; bins coded = {1};}
    x_method_cg0: cross cp_method, cp_cg0;
  endgroup

  covergroup cg_c47_joint_modes;
    cp_mode: coverpoint smp_joint {bins mode1 = {1}; bins mode2 = {2}; bins mode3 = {3};}
    cp_sign: coverpoint smp_csign {bins plus = {0}; bins minus = {1};}
    x_mode_sign: cross cp_mode, cp_sign;
  endgroup

  cg_c01_methods      u_cg_c01_methods = new;
  cg_c02_luma_sizes   u_cg_c02_luma_sizes = new;
  cg_c02_chroma_sizes u_cg_c02_chroma_sizes = new;
  cg_c03_ts_sizes     u_cg_c03_ts_sizes = new;
  cg_c28_status       u_cg_c28_status = new;
  cg_c34_ts_qp        u_cg_c34_ts_qp = new;
  cg_c44_cg0_flag     u_cg_c44_cg0_flag = new;
  cg_c47_joint_modes  u_cg_c47_joint_modes = new;

  // ===========================================================================
  // Monitor
  // ===========================================================================
  function automatic void on_reset();
    if (rst_q) begin
      reset_in_block = in_block && in_matched;
      stale_tag = (in_block && in_matched) ? int'(job_desc[in_next%Window].tag) : -1;
      reset_in_traffic = accept_count > done_count;
      hit[EvC40ResetBeat] = beat_held_q;
      hit[EvC40ResetAr] = ar_held_q;
      hit[EvC40ResetBurst] = ar_pending && load_beats_left > 0;
      hit[EvC49JointResetCbHeld] = in_block && in_matched && in_next < accept_count &&
          job_desc[in_next%Window].joint != 0 && job_in_count[in_next%Window][0];
    end
    accept_count      = 0;
    done_count        = 0;
    in_next           = 0;
    in_block          = 0;
    in_matched        = 0;
    gap_since_beat    = 0;
    since_reset       = 0;
    pages_freed       = 0;
    loads_since_slice = 0;
    load_set          = -1;
    load_beats_left   = 0;
    load_done_seen    = 0;
    load_set_named    = 0;
    ar_pending        = 0;
    cur_set           = -1;
    prev_set          = -1;
    dense_run         = 0;
    dz_written        = 0;
    dz_clamp_written  = 0;
    foreach (lane_last_tb[l]) lane_last_tb[l] = -1;
    foreach (slot_job[l, s]) begin
      slot_job[l][s]    = -1;
      slot_size_1[l][s] = '0;
      slot_size_2[l][s] = '0;
    end
    foreach (tag_errored[t]) begin
      tag_errored[t]   = 0;
      tag_cancelled[t] = 0;
    end
  endfunction

  // First TVALID of a job on any output stream
  function automatic void watch_outputs();
    for (int k = done_count; k < accept_count; k++) begin
      int w = k % Window;
      if (!job_out_seen[w] &&
          ((lvl_tvalid_o && lvl_tid_o == job_desc[w].tag) ||
           (rec_tvalid_o && rec_tid_o == job_desc[w].tag) ||
           (met_tvalid_o && met_tid_o == job_desc[w].tag && k == done_count))) begin
        job_out_seen[w]  = 1;
        job_out_cycle[w] = cycle;
      end
    end
  endfunction

  // A slot runs a job from its loop entry to its traceback hand-off. The job
  // and the one accepted after it are left out, so the follower of a 32x32
  // may start first.
  function automatic bit lane_running(int lane, int except);
    for (int s = 0; s < NumSlots; s++) begin
      int j = slot_job[lane][s];
      if (j >= done_count && j != except && j != except + 1 && !job_tb_done[j%Window]) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_small(int index);
    return job_desc[index%Window].log2w <= 3'd3 && job_desc[index%Window].log2h <= 3'd3;
  endfunction

  function automatic bit other_lanes_running(int lane, int except);
    for (int l = 0; l < NumLanes; l++) if (l != lane && !lane_running(l, except)) return 0;
    return 1;
  endfunction

  // Loop entry and traceback hand-off
  function automatic void watch_lanes();
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_issue[l] && !lane_cg_in[l].setup) begin
        int k = live_index_of_id(int'(lane_cg_in[l].job));
        int s = int'(lane_cg_in[l].slot);
        if (k >= 0 && !job_started[k%Window]) begin
          int         w = k % Window;
          logic [5:0] size = {job_desc[w].log2w, job_desc[w].log2h};
          job_started[w]    = 1;
          job_lane[w]       = l;
          job_slot[w]       = s;
          job_after_free[w] = pages_freed;
          if (k > done_count && job_took_idle[(k-1)%Window] && job_lane[(k-1)%Window] == l
              && job_slot[(k-1)%Window] != s && is_small(
                  k
              ))
            hit[EvC43FollowsLastIdle] = 1;
          if (size == {3'd5, 3'd5} && !lane_running(l, k) && other_lanes_running(l, k)) begin
            job_took_idle[w] = 1;
            if (k + 1 < accept_count && job_started[(k+1)%Window] && job_lane[(k+1)%Window] == l
                && job_slot[(k+1)%Window] != s && is_small(
                    k + 1
                ))
              hit[EvC43FollowsLastIdle] = 1;
          end
          if (slot_size_2[l][s] == {3'd5, 3'd5} && slot_size_1[l][s] == {3'd2, 3'd2}
              && size == {3'd3, 3'd3})
            hit[EvC12SlotChain] = 1;
          slot_size_2[l][s] = slot_size_1[l][s];
          slot_size_1[l][s] = size;
          slot_job[l][s]    = k;
        end
      end
      if (lane_tb_valid[l]) begin
        int k = live_index_of_id(int'(lane_tb_job[l].job));
        int p = lane_last_tb[l];
        if (lane_tb_ready[l] && k >= 0) begin
          if (p >= done_count && p != k && is_32x32(
                  k
              ) && is_32x32(
                  p
              ) && job_slot[p%Window] != job_slot[k%Window] &&
                  cycle - lane_last_tb_at[l] <= TracebackCycles)
            hit[EvC11PairWaits] = 1;
          if (!job_tb_done[k%Window]) job_tb_cycle[k%Window] = cycle;
          job_tb_done[k%Window] = 1;
          lane_last_tb[l]       = k;
          lane_last_tb_at[l]    = cycle;
        end
      end
    end
  endfunction

  function automatic void on_cancel();
    int k = live_index_of_tag(cancel_tag_i);
    int w = k % Window;
    bit same_cycle;
    if (k < 0) return;
    same_cycle = (lvl_tvalid_o && lvl_tid_o == cancel_tag_i) ||
                 (rec_tvalid_o && rec_tid_o == cancel_tag_i) ||
                 (met_tvalid_o && met_tid_o == cancel_tag_i && k == done_count);
    if (same_cycle && job_out_cycle[w] == cycle) hit[EvC18SameCycle] = 1;
    if (job_out_seen[w] && job_out_cycle[w] == cycle - 1) hit[EvC18OneLate] = 1;
    if (job_tb_done[w] && !job_out_seen[w]) begin
      job_cancel_tb[w] = 1;
      for (int j = done_count; j < accept_count; j++)
      if (job_in_done[j%Window] && !job_started[j%Window]) job_cancel_wait[w] = 1;
    end
    if (job_started[w] && !job_tb_done[w]) job_cancel_loop[w] = 1;
    if (k > done_count && is_32x32(
            k
        ) && job_tb_done[w] && !job_out_seen[w] && cycle - job_tb_cycle[w] >= PageTracebackCycles &&
            lvl_tvalid_o && !lvl_tready_i && rec_tvalid_o && !rec_tready_i && !met_fire)
      job_cancel_held[w] = 1;
    if (job_started[w] && !job_out_seen[w]) begin
      int o = slot_job[job_lane[w]][1-job_slot[w]];
      if (o >= done_count && o != k && job_desc[o%Window].method == MethodDq
          && !job_desc[o%Window].ts)
        job_cancel_dq[w] = 1;
    end
  endfunction

  // Blocks come in descriptor order, so in_next names the job of the next one.
  // A joint block takes two beats per tile, Cb then Cr, so an odd beat count
  // means a Cb beat is held.
  function automatic void on_coef_beat();
    int w = in_next % Window;
    if (coef_tuser_i && in_block && in_matched) begin
      if (job_in_count[w][0]) job_frame[w] = FrameTuserAfterCb;
      in_next++;
      w = in_next % Window;
    end
    if (coef_tuser_i) begin
      if (in_next < accept_count && job_desc[w].joint != 0 && job_desc[w].tag != coef_tid_i)
        hit[EvC49JointTidMismatch] = 1;
      in_block   = 1;
      in_matched = in_next < accept_count && job_desc[w].tag == coef_tid_i;
      if (tag_errored[coef_tid_i] && accept_count - tag_index[coef_tid_i] > NumJobs)
        hit[EvC13ErrorThen32] = 1;
      if (in_matched) begin
        job_in_full[w]  = 1;
        job_in_diag[w]  = -1;
        job_in_count[w] = 0;
        job_in_max[w]   = 0;
        job_in_gap[w]   = 0;
      end
    end
    if (!in_block) return;
    if (in_matched) begin
      bit any = 0;
      int beat_max = 0;
      int cgs_w = (job_desc[w].log2w >= 3'd5) ? 8 : (1 << (int'(job_desc[w].log2w) - 2));
      for (int i = 0; i < TileCoefs; i++) begin
        int value = int'($signed(coef_tdata_i[16*i+:16]));
        if (value != 0) any = 1;
        if (value != MaxCoef && value != -MaxCoef) job_in_full[w] = 0;
        if (value < 0) value = -value;
        if (value > beat_max) beat_max = value;
      end
      if (gap_since_beat) job_in_gap[w] = 1;
      if (coef_tlast_i && job_in_count[w] > 0)
        job_last_decides[w] = gap_since_beat && beat_max > job_in_max[w];
      if (beat_max > job_in_max[w]) job_in_max[w] = beat_max;
      if (any && job_in_count[w] % cgs_w + job_in_count[w] / cgs_w > job_in_diag[w])
        job_in_diag[w] = job_in_count[w] % cgs_w + job_in_count[w] / cgs_w;
      job_in_count[w]++;
    end
    if (coef_tlast_i) begin
      if (in_matched && job_desc[w].joint != 0) begin
        int tiles = job_tiles(w);
        if (job_in_count[w] == 2 * tiles) job_frame[w] = FrameWhole;
        else if (job_in_count[w] > 2 * tiles) job_frame[w] = FrameLong;
        else if (job_in_count[w][0]) job_frame[w] = FrameTlastCb;
        else job_frame[w] = FrameShort;
        if (in_next < done_count && job_status[w] != StatusOk && job_status[w] != StatusLenError)
          hit[EvC49JointDropped] = 1;
      end
      if (in_matched) begin
        job_in_done[w] = 1;
        for (int j = done_count; j < in_next; j++) begin
          int v = j % Window;
          if (job_started[v] && job_desc[v].table_set != job_desc[w].table_set) begin
            job_overlap[w] = 1;
            if (job_desc[v].ts || job_desc[w].ts) job_overlap_ts[w] = 1;
          end
        end
        in_next++;
      end
      in_block   = 0;
      in_matched = 0;
    end
  endfunction

  // Sign-hiding span of a level tile, in scan positions
  function automatic void on_level_beat();
    int k = live_index_of_tag(lvl_tid_o);
    int w = k % Window;
    int first = TileCoefs;
    int last = -1;
    if (k < 0) return;
    for (int i = 0; i < TileCoefs; i++)
    if (lvl_tdata_o[16*i+:16] != '0) begin
      if (int'(CgRasterScan[i]) < first) first = int'(CgRasterScan[i]);
      if (int'(CgRasterScan[i]) > last) last = int'(CgRasterScan[i]);
    end
    if (job_desc[w].method == MethodSdh && !job_desc[w].ts && last >= 0) begin
      if (last - first == 3) hit[EvC06Span3] = 1;
      if (last - first == 4) hit[EvC06Span4] = 1;
    end
    if (last >= 0) job_lvl_tiles[w]++;
    if (job_lvl_beats[w] == 0) job_cg0_coded[w] = last >= 0;
    job_lvl_beats[w]++;
    if (lvl_tlast_o) job_lvl_last_nz[w] = last >= 0;
  endfunction

  function automatic void on_descriptor();
    int w = accept_count % Window;
    job_desc[w]             = desc_i;
    job_status[w]           = 4'hF;
    job_in_done[w]          = 0;
    job_in_full[w]          = 0;
    job_in_diag[w]          = -1;
    job_in_count[w]         = 0;
    job_started[w]          = 0;
    job_lane[w]             = 0;
    job_slot[w]             = 0;
    job_tb_done[w]          = 0;
    job_out_seen[w]         = 0;
    job_out_cycle[w]        = 0;
    job_lvl_tiles[w]        = 0;
    job_lvl_last_nz[w]      = 0;
    job_overlap[w]          = 0;
    job_overlap_ts[w]       = 0;
    job_cancel_tb[w]        = 0;
    job_cancel_wait[w]      = 0;
    job_cancel_loop[w]      = 0;
    job_cancel_dq[w]        = 0;
    job_after_free[w]       = 0;
    job_after_reset[w]      = reset_in_block;
    job_stale_tag[w]        = accept_count == 0 && int'(desc_i.tag) == stale_tag;
    job_before_load[w]      = 0;
    job_other_load[w]       = 0;
    job_after_dz[w]         = dz_written;
    job_tb_cycle[w]         = 0;
    job_in_max[w]           = 0;
    job_in_gap[w]           = 0;
    job_last_decides[w]     = 0;
    job_took_idle[w]        = 0;
    job_lvl_beats[w]        = 0;
    job_cg0_coded[w]        = 0;
    job_cancel_held[w]      = 0;
    job_frame[w]            = FrameNone;
    tag_errored[desc_i.tag] = 0;
    tag_index[desc_i.tag]   = accept_count;
    if (int'(desc_i.table_set) == load_set) load_set_named = 1;
    if (desc_i.slice_start) begin
      if (int'(desc_i.table_set) == prev_set && prev_set != cur_set && load_beats_left > 0)
        hit[EvC25SwapBack] = 1;
      if (int'(desc_i.table_set) != cur_set) begin
        prev_set = cur_set;
        cur_set  = int'(desc_i.table_set);
      end
      loads_since_slice = 0;
    end
    accept_count++;
  endfunction

  // The metric beat completes the job at the head
  function automatic void on_metric_beat();
    int        w = done_count % Window;
    dtq_desc_t d = job_desc[w];
    bit        dense = is_32x32(done_count);
    job_status[w] = met.status;
    smp_status    = met.status;
    u_cg_c28_status.sample();
    if (met.status >= 4'd2) tag_errored[d.tag] = 1;
    if (met.status == StatusCancelled) begin
      tag_cancelled[d.tag] = 1;
      if (job_cancel_tb[w]) hit[EvC09CancelTraceback] = 1;
      if (job_cancel_wait[w]) hit[EvC19CancelWaiting] = 1;
      if (job_started[w] && d.method == MethodDq && !d.ts) pages_freed = 1;
      if (d.ts && job_cancel_dq[w] && job_cancel_loop[w]) hit[EvC36TsLoop] = 1;
      if (d.ts && job_cancel_dq[w] && job_cancel_tb[w]) hit[EvC36TsTraceback] = 1;
      if (job_cancel_held[w]) hit[EvC46CancelHeld] = 1;
    end
    if (met.status == StatusLenError && job_in_gap[w]) hit[EvC42LenErrorGap] = 1;
    if (met.status == StatusOk && d.joint != 0) begin
      smp_joint = d.joint;
      smp_csign = d.csign;
      u_cg_c47_joint_modes.sample();
      if (met.sat && d.joint == JointMode1) hit[EvC48SatMode1] = 1;
      if (met.sat && d.joint == JointMode3) hit[EvC48SatMode3] = 1;
      if (job_frame[w] == FrameWhole) hit[EvC49JointWhole] = 1;
    end
    if (met.status == StatusLenError && d.joint != 0) begin
      if (job_frame[w] == FrameShort) hit[EvC49JointShort] = 1;
      if (job_frame[w] == FrameTlastCb) hit[EvC49JointTlastCb] = 1;
      if (job_frame[w] == FrameTuserAfterCb) hit[EvC49JointTuserAfterCb] = 1;
    end
    if (d.joint != 0 && job_in_done[w] && met.status != StatusOk && met.status != StatusLenError)
      hit[EvC49JointDropped] = 1;
    if (met.status == StatusOk) begin
      smp_method = d.method;
      smp_chroma = d.comp != CompY;
      smp_intra  = d.intra;
      smp_log2w  = d.log2w;
      smp_log2h  = d.log2h;
      smp_comp   = d.comp;
      smp_qp     = d.qp;
      if (!d.ts) u_cg_c01_methods.sample();
      if (!d.ts && d.comp == CompY) u_cg_c02_luma_sizes.sample();
      if (!d.ts && d.comp != CompY) u_cg_c02_chroma_sizes.sample();
      if (d.ts) u_cg_c03_ts_sizes.sample();
      if (d.ts) u_cg_c34_ts_qp.sample();
      if (d.qp == -7'sd12) hit[EvC04QpMin] = 1;
      if (d.qp == 7'sd63) hit[EvC04QpMax] = 1;
      if (d.log2w == 3'd2 && d.log2h == 3'd4) hit[EvC05Gamma04x16] = 1;
      if (d.log2w == 3'd5 && d.log2h == 3'd3) hit[EvC05Gamma032x8] = 1;
      if (d.log2w[0] != d.log2h[0]) hit[EvC05Gamma1] = 1;
      if (job_overlap[w] && job_started[w]) hit[EvC08Swap] = 1;
      if (job_overlap_ts[w] && job_started[w]) hit[EvC37TsSwap] = 1;
      if (job_after_reset[w]) hit[EvC14ResetBlock] = 1;
      if (reset_in_traffic) hit[EvC30ResetTraffic] = 1;
      if (job_stale_tag[w]) hit[EvC27StaleTag] = 1;
      reset_in_traffic = 0;
      reset_in_block   = 0;
      if (met.any_nonzero && job_in_diag[w] > int'(met.last_x) / 4 + int'(met.last_y) / 4)
        hit[EvC20BeyondLast] = 1;
      if (dense && d.qp == -7'sd12 && job_in_full[w]) hit[EvC21FullScale] = 1;
      if (d.log2w == 3'd2 && d.log2h == 3'd2 && d.qp == 7'sd63) hit[EvC21Qp63Small] = 1;
      if (job_after_free[w]) hit[EvC22AfterFree] = 1;
      tag_cancelled[d.tag] = 0;
      if (job_before_load[w]) hit[EvC16SliceFirst] = 1;
      if (job_other_load[w]) hit[EvC39OtherWaiting] = 1;
      if (job_after_dz[w] && d.method == MethodDz) hit[EvC33DzJob] = 1;
      if (d.ts && job_lvl_tiles[w] == 1 && job_lvl_last_nz[w]) hit[EvC35TsLastCg] = 1;
      if (job_last_decides[w]) hit[EvC42LastTile] = 1;
      if (!met.any_nonzero && met.rate == '0) hit[EvC45ZeroRate] = 1;
      smp_cg0_coded = job_cg0_coded[w];
      if (!d.ts && met.any_nonzero && (met.last_x >= PosW'(4) || met.last_y >= PosW'(4)))
        u_cg_c44_cg0_flag.sample();
      if (dense && cycle - dense_last_cycle <= 400) dense_run++;
      else dense_run = 0;
      if (dense) dense_last_cycle = cycle;
      if (dense_run >= 8) hit[EvC26DenseRun] = 1;
    end
    done_count++;
  endfunction

  // Registers and table loads
  function automatic void watch_tables();
    if (apb_write && paddr_i == AddrDzOffset) begin
      dz_written = 1;
      if (pwdata_i[8:0] > 9'd256 || pwdata_i[24:16] > 9'd256) dz_clamp_written = 1;
    end
    if (apb_read && paddr_i == AddrDzOffset && dz_clamp_written
        && (prdata_o[8:0] == 9'd256 || prdata_o[24:16] == 9'd256))
      hit[EvC33DzClamp] = 1;
    if (apb_write && paddr_i == AddrLoadLength) load_length = int'(pwdata_i[19:0]);
    if (apb_read && ((paddr_i == AddrIrqRaw && prdata_o[0]) ||
                     (paddr_i == AddrStatus && prdata_o[22:20] == 3'd1)))
      load_done_seen = 1;

    if (load_start) begin
      int set = int'(pwdata_i[3:0]);
      if (load_set >= 0 && load_done_seen && !load_set_named) hit[EvC23UnusedSet] = 1;
      loads_since_slice++;
      if (loads_since_slice == 2) hit[EvC15TwoLoads] = 1;
      for (int k = done_count; k < accept_count; k++) begin
        int w = k % Window;
        if (job_desc[w].slice_start && !job_started[w]) begin
          if (int'(job_desc[w].table_set) == set) job_before_load[w] = 1;
          else job_other_load[w] = 1;
        end
      end
      load_set        = set;
      load_done_seen  = 0;
      load_set_named  = 0;
      load_beats_left = longint'(load_length) / 16;
      ar_pending      = 0;
    end

    if (m_axi_arvalid_o && m_axi_arready_i) ar_pending = 1;
    if (r_fire) begin
      if (load_beats_left > 0) load_beats_left--;
      if (m_axi_rresp_i != 2'b00) begin
        hit[EvC17BusError] = 1;
        for (int k = done_count; k < accept_count; k++)
        if (job_desc[k%Window].slice_start && !job_started[k%Window]
            && int'(job_desc[k%Window].table_set) == load_set)
          hit[EvC38FailWaiting] = 1;
      end
    end
  endfunction

  // Flags are set with blocking assignments and handed to the covers through
  // ev_q, so every cover sees a whole cycle of its flag whatever the order
  always @(posedge clk_i) begin
    hit = '0;
    cycle++;
    if (!rst_ni) begin
      on_reset();
    end else begin
      if (since_reset < QuietEdges) begin
        hit[EvC31ApbFirst]  = psel_i;
        hit[EvC31DescFirst] = desc_valid_i;
      end
      since_reset++;
      hit[EvC32CoefGapInBlock] = in_block && !coef_tvalid_i;
      if (in_block && !coef_tvalid_i) gap_since_beat = 1;
      hit[EvC32CoefGapBefore] = !in_block && !coef_tvalid_i && in_next < accept_count;
      watch_outputs();
      watch_lanes();
      if (cancel_fire) on_cancel();
      if (coef_fire) begin
        on_coef_beat();
        gap_since_beat = 0;
      end
      if (lvl_fire) on_level_beat();
      if (desc_fire) on_descriptor();
      if (met_fire && done_count < accept_count) on_metric_beat();
      watch_tables();

      // The outputs clear at once in reset, so the reset edge judges them
      // from the edge before
      beat_held_q = (lvl_tvalid_o && !lvl_tready_i) || (rec_tvalid_o && !rec_tready_i)
                 || (met_tvalid_o && !met_tready_i);
      ar_held_q = m_axi_arvalid_o && !m_axi_arready_i;
    end
    rst_q <= rst_ni;
    ev_q  <= hit;
  end

  // ===========================================================================
  // Cover properties
  // ===========================================================================
  c04_qp_min_done :
  cover property (@(posedge clk_i) ev_q[EvC04QpMin]);
  c04_qp_max_done :
  cover property (@(posedge clk_i) ev_q[EvC04QpMax]);
  c05_gamma0_4x16 :
  cover property (@(posedge clk_i) ev_q[EvC05Gamma04x16]);
  c05_gamma0_32x8 :
  cover property (@(posedge clk_i) ev_q[EvC05Gamma032x8]);
  c05_gamma1_odd_sum :
  cover property (@(posedge clk_i) ev_q[EvC05Gamma1]);
  c06_sdh_span3 :
  cover property (@(posedge clk_i) ev_q[EvC06Span3]);
  c06_sdh_span4 :
  cover property (@(posedge clk_i) ev_q[EvC06Span4]);
  c08_swap_in_flight :
  cover property (@(posedge clk_i) ev_q[EvC08Swap]);
  c09_cancel_in_traceback :
  cover property (@(posedge clk_i) ev_q[EvC09CancelTraceback]);
  c11_dense_pair_waits :
  cover property (@(posedge clk_i) ev_q[EvC11PairWaits]);
  c12_slot_chain :
  cover property (@(posedge clk_i) ev_q[EvC12SlotChain]);
  c13_error_then_32 :
  cover property (@(posedge clk_i) ev_q[EvC13ErrorThen32]);
  c14_reset_mid_block :
  cover property (@(posedge clk_i) ev_q[EvC14ResetBlock]);
  c15_two_loads :
  cover property (@(posedge clk_i) ev_q[EvC15TwoLoads]);
  c16_slice_before_load :
  cover property (@(posedge clk_i) ev_q[EvC16SliceFirst]);
  c17_load_bus_error :
  cover property (@(posedge clk_i) ev_q[EvC17BusError]);
  c17_load_malformed :
  cover property (@(posedge clk_i)
      rst_ni && apb_read && paddr_i == AddrStatus && prdata_o[22:20] == LoadResultMalformed);
  c18_cancel_same_cycle :
  cover property (@(posedge clk_i) ev_q[EvC18SameCycle]);
  c18_cancel_one_late :
  cover property (@(posedge clk_i) ev_q[EvC18OneLate]);
  c19_cancel_with_waiting :
  cover property (@(posedge clk_i) ev_q[EvC19CancelWaiting]);
  c20_input_beyond_last :
  cover property (@(posedge clk_i) ev_q[EvC20BeyondLast]);
  c21_full_scale_32x32 :
  cover property (@(posedge clk_i) ev_q[EvC21FullScale]);
  c21_qp63_4x4 :
  cover property (@(posedge clk_i) ev_q[EvC21Qp63Small]);
  c22_run_after_free :
  cover property (@(posedge clk_i) ev_q[EvC22AfterFree]);
  c23_unused_set :
  cover property (@(posedge clk_i) ev_q[EvC23UnusedSet]);
  c24_tag_reuse :
  cover property (@(posedge clk_i)
      rst_ni && met_fire && met.status == StatusOk && tag_reused_q[met_tid_o]);
  c25_swap_back_in_load :
  cover property (@(posedge clk_i) ev_q[EvC25SwapBack]);
  c26_dense_run :
  cover property (@(posedge clk_i) ev_q[EvC26DenseRun]);
  c27_stale_tag :
  cover property (@(posedge clk_i) ev_q[EvC27StaleTag]);
  c29_tid_counter :
  cover property (@(posedge clk_i) rst_ni && apb_read && paddr_i == AddrCntTid && prdata_o != '0);
  c29_len_counter :
  cover property (@(posedge clk_i) rst_ni && apb_read && paddr_i == AddrCntLen && prdata_o != '0);
  c30_reset_in_traffic :
  cover property (@(posedge clk_i) ev_q[EvC30ResetTraffic]);
  c31_apb_first_cycle :
  cover property (@(posedge clk_i) ev_q[EvC31ApbFirst]);
  c31_desc_first_cycle :
  cover property (@(posedge clk_i) ev_q[EvC31DescFirst]);
  c32_lvl_stall :
  cover property (@(posedge clk_i) rst_ni && lvl_tvalid_o && !lvl_tready_i);
  c32_rec_stall :
  cover property (@(posedge clk_i) rst_ni && rec_tvalid_o && !rec_tready_i);
  c32_met_stall :
  cover property (@(posedge clk_i) rst_ni && met_tvalid_o && !met_tready_i);
  c32_coef_gap_in_block :
  cover property (@(posedge clk_i) ev_q[EvC32CoefGapInBlock]);
  c32_coef_gap_before :
  cover property (@(posedge clk_i) ev_q[EvC32CoefGapBefore]);
  c33_dz_clamp :
  cover property (@(posedge clk_i) ev_q[EvC33DzClamp]);
  c33_dz_offset_job :
  cover property (@(posedge clk_i) ev_q[EvC33DzJob]);
  c35_ts_last_cg_only :
  cover property (@(posedge clk_i) ev_q[EvC35TsLastCg]);
  c36_ts_cancel_loop :
  cover property (@(posedge clk_i) ev_q[EvC36TsLoop]);
  c36_ts_cancel_traceback :
  cover property (@(posedge clk_i) ev_q[EvC36TsTraceback]);
  c37_ts_swap_in_flight :
  cover property (@(posedge clk_i) ev_q[EvC37TsSwap]);
  c38_load_fail_waiting :
  cover property (@(posedge clk_i) ev_q[EvC38FailWaiting]);
  c39_other_load_waiting :
  cover property (@(posedge clk_i) ev_q[EvC39OtherWaiting]);
  c40_reset_beat_offered :
  cover property (@(posedge clk_i) ev_q[EvC40ResetBeat]);
  c40_reset_ar_pending :
  cover property (@(posedge clk_i) ev_q[EvC40ResetAr]);
  c40_reset_burst_open :
  cover property (@(posedge clk_i) ev_q[EvC40ResetBurst]);
  c42_last_tile_decides :
  cover property (@(posedge clk_i) ev_q[EvC42LastTile]);
  c42_len_error_after_gap :
  cover property (@(posedge clk_i) ev_q[EvC42LenErrorGap]);
  c43_follows_last_idle :
  cover property (@(posedge clk_i) ev_q[EvC43FollowsLastIdle]);
  c45_zero_levels_rate :
  cover property (@(posedge clk_i) ev_q[EvC45ZeroRate]);
  c46_cancel_held_streams :
  cover property (@(posedge clk_i) ev_q[EvC46CancelHeld]);
  c48_sat_mode1 :
  cover property (@(posedge clk_i) ev_q[EvC48SatMode1]);
  c48_sat_mode3 :
  cover property (@(posedge clk_i) ev_q[EvC48SatMode3]);
  c49_joint_whole :
  cover property (@(posedge clk_i) ev_q[EvC49JointWhole]);
  c49_joint_short :
  cover property (@(posedge clk_i) ev_q[EvC49JointShort]);
  c49_joint_tlast_cb :
  cover property (@(posedge clk_i) ev_q[EvC49JointTlastCb]);
  c49_joint_tuser_after_cb :
  cover property (@(posedge clk_i) ev_q[EvC49JointTuserAfterCb]);
  c49_joint_tid_mismatch :
  cover property (@(posedge clk_i) ev_q[EvC49JointTidMismatch]);
  c49_joint_dropped :
  cover property (@(posedge clk_i) ev_q[EvC49JointDropped]);
  c49_joint_reset_cb_held :
  cover property (@(posedge clk_i) ev_q[EvC49JointResetCbHeld]);

endmodule

bind dtq_top dtq_tb_cover u_tb_cover (.*);
