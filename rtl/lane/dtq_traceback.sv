// =============================================================================
// dtq_traceback.sv : survivor traceback in finish order
// =============================================================================

`include "dtq_assert.svh"

module dtq_traceback
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Finished loops
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  dtq_tb_job_t  job_i,
    input  dtq_blk_hdr_t hdr_i,

    // Survivor reads, one row pair per cycle, and page returns
    output logic                            rd_valid_o,
    output logic          [  SurvPageW-1:0] rd_page_o,
    output logic          [   SurvRowW-2:0] rd_pair_o,
    input  dtq_surv_rec_t [TbBeatItems-1:0] rd_data_i,
    output logic                            free_valid_o,
    output logic          [  SurvPages-1:0] free_mask_o,

    // Abandon broadcast
    input logic              abandon_valid_i,
    input logic [JobIdW-1:0] abandon_job_i,

    // Decided beats, header with the first beat of a block
    output logic              beat_valid_o,
    input  logic              beat_ready_i,
    output dtq_decided_beat_t beat_o,
    output dtq_blk_hdr_t      hdr_o,

    output logic [NumJobs-1:0] jobs_held_o
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;
  localparam int unsigned OutDepth = 5;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned BeatW = CgIdxW + 2;
  localparam int unsigned PairW = StageW - 4;
  localparam int unsigned ReadsW = StageW - 2;

  typedef struct packed {
    dtq_tb_job_t  job;
    dtq_blk_hdr_t hdr;
  } entry_t;

  typedef struct packed {
    logic [JobIdW-1:0]                     job;
    logic                                  dq;
    logic                                  ts;
    logic [BlkPagesW-1:0]                  num_pages;
    logic [MaxJobPages-1:0][SurvPageW-1:0] pages;
    logic [CgPosW:0]                       cgs_w;
    logic [CgPosW:0]                       cgs_h;
  } cur_t;

  // Node of the trellis: a coded state, or the uncoded node (all zero)
  typedef struct packed {
    logic       coded;
    logic [1:0] state;
  } node_t;

  // Node before one or more stages, by the node after them
  typedef node_t [NumCodedStates-1:0] node_map_t;

  function automatic node_t apply_map(input node_map_t map, input node_t node);
    return node.coded ? map[node.state] : '0;
  endfunction

  // Stages of map first, then stages of later
  function automatic node_map_t chain_maps(input node_map_t later, input node_map_t first);
    node_map_t map;
    for (int s = 0; s < NumCodedStates; s++) begin
      map[s] = apply_map(later, first[s]);
    end
    return map;
  endfunction

  // State of scan index n in a run of zeros entered in state s: states 1 and
  // 2 alternate and the run ends in s
  function automatic logic [1:0] zero_state(input logic [1:0] s, input int unsigned n);
    return ((s == 2'd1 || s == 2'd2) && (n % 2 == 0)) ? 2'd3 - s : s;
  endfunction

  function automatic logic [SurvPages-1:0] page_mask(
      input logic [MaxJobPages-1:0][SurvPageW-1:0] pages, input logic [BlkPagesW-1:0] num_pages,
      input logic [MaxJobPages-1:0] sel);
    logic [SurvPages-1:0] mask;
    mask = '0;
    for (int i = 0; i < MaxJobPages; i++) begin
      if (sel[i] && (i < 32'(num_pages))) begin
        mask[pages[i]] = 1'b1;
      end
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue of finished loops
  // ---------------------------------------------------------------------------
  entry_t [QueueDepth-1:0] queue_q;
  logic   [QueueDepth-1:0] queue_valid_q;
  logic   [QueueDepth-1:0] queue_dead_q;
  logic   [ QueuePtrW-1:0] head_q;
  logic   [ QueuePtrW-1:0] tail_q;
  logic                    from_queue;
  entry_t                  src;
  logic                    src_valid;
  logic                    src_hit;
  logic                    push;
  logic                    pop;
  logic                    pop_dead;
  logic                    bypass;
  logic                    start;

  // A block goes straight to the traceback when nothing is queued ahead of it
  always_comb begin
    if (from_queue) begin
      src = queue_q[head_q];
    end else begin
      src.job = job_i;
      src.hdr = hdr_i;
    end
  end

  assign job_ready_o = !queue_valid_q[tail_q];
  assign from_queue  = queue_valid_q[head_q];
  assign src_valid   = from_queue || job_valid_i;
  assign src_hit     = abandon_valid_i && (abandon_job_i == src.job.job);
  assign pop_dead    = from_queue && (queue_dead_q[head_q] || src_hit);
  assign pop         = start && from_queue;
  assign bypass      = start && !from_queue;
  assign push        = job_valid_i && job_ready_o && !bypass;

  // ---------------------------------------------------------------------------
  // Running block
  // ---------------------------------------------------------------------------
  cur_t                            cur_q;
  logic                            run_q;
  logic                            first_q;
  logic          [     ReadsW-1:0] reads_left_q;
  logic          [      PairW-1:0] pair_q;
  logic                            ts_phase_q;
  logic          [MaxJobPages-1:0] held_q;
  node_t                           node_q;
  logic                            skip_q;
  logic                            ts_skip_q;
  logic                            cg_coded_q;
  logic          [            1:0] fill_state_q;
  logic          [      BeatW-1:0] beat_q;
  logic          [      BeatW-1:0] total_q;
  logic          [     CgPosW-1:0] walk_x_q;
  logic          [     CgPosW-1:0] walk_y_q;
  logic                            rd_take_q;
  logic                            rd_take_end_q;
  logic          [  SurvPageW-1:0] rd_take_page_q;
  logic          [            1:0] rd_take_index_q;
  logic                            rd_take_peek_q;
  logic                            rd_take_last_q;
  logic                            rd_pend_q;
  logic                            rd_peek_q;
  logic                            rd_last_q;
  dtq_surv_rec_t [TbBeatItems-1:0] upper_rec_q;
  logic                            upper_valid_q;
  logic                            kill_run;
  logic                            rd_out;
  logic                            space;
  logic                            space_read;
  logic                            hdr_space;
  logic                            form_read;
  logic                            upper_due;
  logic                            upper_last;
  logic                            form_upper;
  logic                            form_data;
  logic                            form_fill;
  logic                            form;
  logic                            form_last;
  logic                            ending;
  logic                            form_cg_coded;

  // Beats in the item stage and the output FIFO
  logic                            item_valid;
  logic          [      OutPtrW:0] out_count;

  assign kill_run = run_q && abandon_valid_i && (abandon_job_i == cur_q.job);
  assign rd_out = rd_take_q || rd_pend_q;

  // Beats on their way to the FIFO: a read while it is taken and while it
  // returns, and any beat in the item stage; pops are not counted
  assign space = (32'(out_count) + 32'(rd_take_q) + 32'(rd_pend_q) + 32'(item_valid)) < OutDepth;

  // A beat is formed from returning data, from the kept upper pair, or as a
  // zero beat once the reads are done; an abandon before the first beat ends
  // the block with none
  assign form_read = rd_pend_q && !rd_peek_q && !kill_run;
  assign upper_due = upper_valid_q && beat_q[0] && !kill_run;
  assign upper_last = upper_due && (reads_left_q == '0) && !rd_out && space;
  assign form_upper = (upper_due && rd_pend_q && rd_peek_q) || upper_last;
  assign form_data = form_read || form_upper;
  assign form_fill = run_q && (reads_left_q == '0) && !rd_out && !upper_valid_q && space
      && !(kill_run && first_q);
  assign form = form_data || form_fill;
  assign form_last = (beat_q + 1'b1) == total_q;
  assign ending = form && form_last;

  // The next block starts in the cycle the last beat of the previous one is formed
  assign start = (!run_q || ending) && src_valid && !pop_dead && !src_hit && hdr_space;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // Reverse blocks read their pairs downwards. A transform-skip CG reads its
  // upper pair first for the skip edge and keeps it, then reads its lower
  // pair. The kept pair forms the second beat of the CG when the next upper
  // pair returns, so that read holds the FIFO entry of that beat. The last
  // kept pair of a block checks the FIFO itself, as a fill beat does.
  //
  // A read is decided one cycle before the survivor memory takes it into its
  // address registers, and its data returns the cycle after that. The read
  // continues the running block while it has reads left, and is otherwise
  // the first read of the block that starts, so page and pair are chosen
  // without the abandon and only the valid waits for it.
  logic                                  src_ts;
  logic [     StageW-1:0]                src_stages;
  logic                                  rd_cont;
  logic [     ReadsW-1:0]                rd_left;
  logic [      PairW-1:0]                rd_pair;
  logic                                  rd_phase;
  logic                                  rd_ts;
  logic [MaxJobPages-1:0][SurvPageW-1:0] rd_pages;
  logic                                  issue_rd;
  logic [      PairW-1:0]                pair_next;
  logic                                  phase_next;
  logic                                  page_end;
  logic                                  rd_peek;

  assign src_ts     = src.hdr.disp.params.hdr.ts;
  assign src_stages = src.job.empty ? '0 : src.job.stages;
  assign rd_cont    = run_q && (reads_left_q != '0);

  always_comb begin
    if (rd_cont) begin
      rd_ts    = cur_q.ts;
      rd_pages = cur_q.pages;
      rd_phase = ts_phase_q;
      rd_left  = reads_left_q;
      rd_pair  = pair_q;
    end else begin
      rd_ts    = src_ts;
      rd_pages = src.job.pages;
      rd_phase = '0;
      rd_left  = ReadsW'(src_stages >> 3);
      rd_pair  = src_ts ? PairW'(1) : PairW'((src_stages >> 3) - 1'b1);
    end
  end

  // A block that starts as the previous one forms its last zero or kept beat
  // also counts that beat
  assign space_read = (32'(out_count) + 32'(rd_take_q) + 32'(rd_pend_q) + 32'(item_valid)
      + 32'(form_fill) + 32'(upper_last)) < OutDepth;
  assign issue_rd = (rd_cont ? !kill_run : start) && (rd_left != '0) && space_read;
  assign rd_valid_o = issue_rd;
  assign rd_page_o = rd_pages[rd_pair[PairW-1:PairW-2]];
  assign rd_pair_o = rd_pair[SurvRowW-2:0];
  assign rd_peek = rd_ts && !rd_phase;

  // A transform-skip page frees at the lower pair of its last CG, as the
  // upper pair is kept by then
  always_comb begin
    phase_next = 1'b0;
    if (!rd_ts) begin
      pair_next = rd_pair - 1'b1;
      page_end  = (rd_pair[SurvRowW-2:0] == '0);
    end else if (!rd_phase) begin
      pair_next  = rd_pair - 1'b1;
      phase_next = 1'b1;
      page_end   = 1'b0;
    end else begin
      pair_next = rd_pair + PairW'(3);
      page_end  = (rd_pair[SurvRowW-2:1] == '1) || (rd_left == ReadsW'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Decode of a returning pair: path through its eight stages
  // ---------------------------------------------------------------------------
  // Stage records in forward scan order. The node map of each stage is
  // chained in three levels, so the path needs no serial lookup.
  dtq_surv_rec_t [TbBeatItems-1:0]      in_rec;
  node_map_t     [TbBeatItems-1:0]      stage_map;
  node_map_t     [TbBeatItems-1:0]      map_l1;
  node_map_t     [TbBeatItems-1:0]      map_l2;
  node_map_t     [TbBeatItems-1:0]      map_l3;
  node_t         [  TbBeatItems:0]      node;
  logic                                 half;
  logic                                 skip_now;
  logic                                 skipping;
  dtq_edge_e                            cg_end_kind;
  logic          [TbBeatItems-1:0]      dec_live;
  logic          [TbBeatItems-1:0][1:0] dec_enter;
  logic          [TbBeatItems-1:0][1:0] dec_state;
  logic                                 dec_cg_coded;

  assign half = beat_q[0];

  always_comb begin
    for (int i = 0; i < TbBeatItems; i++) begin
      in_rec[i] = cur_q.ts ? rd_data_i[i] : rd_data_i[TbBeatItems-1-i];
    end
  end

  // Stage maps: a first edge leaves the coded part, others follow the source
  always_comb begin
    for (int i = 0; i < TbBeatItems; i++) begin
      // Only the choices of the DQ view are read here
      /* verilator lint_off UNUSEDSIGNAL */
      dtq_surv_dq_t dq_rec;
      /* verilator lint_on UNUSEDSIGNAL */
      dq_rec       = dtq_surv_dq_t'(in_rec[i]);
      stage_map[i] = '0;
      if (cur_q.dq) begin
        for (int s = 0; s < NumCodedStates; s++) begin
          if (dq_rec.choice[s].kind != EdgeFirst) begin
            stage_map[i][s] = '{coded: 1'b1, state: {s[0], dq_rec.choice[s].src}};
          end
        end
      end else if (in_rec[i].edge_kind != EdgeFirst) begin
        stage_map[i][0] = '{coded: 1'b1, state: 2'd0};
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TbBeatItems; i++) begin
      map_l1[i] = (i >= 1) ? chain_maps(stage_map[i], stage_map[(i+TbBeatItems-1)%TbBeatItems]) :
          stage_map[i];
    end
    for (int i = 0; i < TbBeatItems; i++) begin
      map_l2[i] = (i >= 2) ? chain_maps(map_l1[i], map_l1[(i+TbBeatItems-2)%TbBeatItems]) :
          map_l1[i];
    end
    for (int i = 0; i < TbBeatItems; i++) begin
      map_l3[i] = (i >= 4) ? chain_maps(map_l2[i], map_l2[(i+TbBeatItems-4)%TbBeatItems]) :
          map_l2[i];
    end
    node[0] = node_q;
    for (int i = 0; i < TbBeatItems; i++) begin
      node[i+1] = apply_map(map_l3[i], node_q);
    end
  end

  // Skip edge of the node's state at scan index 0 of a CG
  always_comb begin
    // Only the choices of the DQ view are read here
    /* verilator lint_off UNUSEDSIGNAL */
    dtq_surv_dq_t dq_rec;
    /* verilator lint_on UNUSEDSIGNAL */
    dq_rec       = dtq_surv_dq_t'(in_rec[0]);
    cg_end_kind  = cur_q.dq ? dq_rec.choice[node_q.state].kind : in_rec[0].edge_kind;
    skip_now     = !half && node_q.coded && (cg_end_kind == EdgeSkip);
    skipping     = skip_now || skip_q;
    dec_cg_coded = half ? cg_coded_q : (node_q.coded && !skip_now);
  end

  assign form_cg_coded = form_data && (cur_q.ts ? !ts_skip_q : dec_cg_coded);

  // Item-stage records: the kept upper pair for the second beat of a CG
  dtq_surv_rec_t [TbBeatItems-1:0] form_rec;

  assign form_rec = form_upper ? upper_rec_q : in_rec;

  // Per item: whether the path is coded there, the node entering it and the
  // state that quantized it
  always_comb begin
    for (int i = 0; i < TbBeatItems; i++) begin
      if (form_fill) begin
        dec_live[i]  = 1'b0;
        dec_enter[i] = '0;
        dec_state[i] = zero_state(fill_state_q, i);
      end else if (cur_q.ts) begin
        dec_live[i]  = !ts_skip_q;
        dec_enter[i] = '0;
        dec_state[i] = '0;
      end else if (skipping) begin
        dec_live[i]  = 1'b0;
        dec_enter[i] = '0;
        dec_state[i] = cur_q.dq ? zero_state(node_q.state, i) : 2'd0;
      end else begin
        dec_live[i]  = node[i].coded;
        dec_enter[i] = node[i].state;
        dec_state[i] = node[i].coded ? node[i+1].state : 2'd0;
      end
    end
  end

  // Next CG in forward diagonal order
  logic [CgPosW-1:0] step_x;
  logic [CgPosW-1:0] step_y;

  always_comb begin
    logic [CgPosW+1:0] diag;
    logic [CgPosW+1:0] high;
    diag = {2'b00, walk_x_q} + {2'b00, walk_y_q} + 1'b1;
    high = (diag > {1'b0, cur_q.cgs_h} - 1'b1) ? {1'b0, cur_q.cgs_h} - 1'b1 : diag;
    if (walk_y_q != '0 && ({1'b0, walk_x_q} + 1'b1) < cur_q.cgs_w) begin
      step_x = walk_x_q + 1'b1;
      step_y = walk_y_q - 1'b1;
    end else begin
      step_y = CgPosW'(high);
      step_x = CgPosW'(diag - high);
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q   <= '0;
      queue_dead_q    <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      run_q           <= 1'b0;
      first_q         <= 1'b0;
      reads_left_q    <= '0;
      pair_q          <= '0;
      ts_phase_q      <= '0;
      held_q          <= '0;
      node_q          <= '0;
      skip_q          <= 1'b0;
      ts_skip_q       <= 1'b0;
      cg_coded_q      <= 1'b0;
      fill_state_q    <= '0;
      beat_q          <= '0;
      total_q         <= '0;
      walk_x_q        <= '0;
      walk_y_q        <= '0;
      rd_take_q       <= 1'b0;
      rd_take_end_q   <= 1'b0;
      rd_take_page_q  <= '0;
      rd_take_index_q <= '0;
      rd_take_peek_q  <= 1'b0;
      rd_take_last_q  <= 1'b0;
      rd_pend_q       <= 1'b0;
      rd_peek_q       <= 1'b0;
      rd_last_q       <= 1'b0;
      upper_valid_q   <= 1'b0;
    end else begin
      // Queue
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        queue_dead_q[tail_q]  <= abandon_valid_i && (abandon_job_i == job_i.job);
        tail_q                <= tail_q + 1'b1;
      end
      if (pop || pop_dead) begin
        queue_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
      end
      if (abandon_valid_i) begin
        for (int e = 0; e < QueueDepth; e++) begin
          if (queue_valid_q[e] && queue_q[e].job.job == abandon_job_i) begin
            queue_dead_q[e] <= 1'b1;
          end
        end
      end

      // Reads, decided, taken and returning. The data of a read taken in
      // the cycle its block is abandoned is not used.
      rd_take_q <= issue_rd;
      if (issue_rd) begin
        rd_take_end_q   <= page_end;
        rd_take_page_q  <= rd_page_o;
        rd_take_index_q <= rd_pair[PairW-1:PairW-2];
        rd_take_peek_q  <= rd_peek;
        rd_take_last_q  <= (rd_left == ReadsW'(1));
        pair_q          <= pair_next;
        ts_phase_q      <= phase_next;
      end
      rd_pend_q <= rd_take_q && !kill_run;
      rd_peek_q <= rd_take_q && rd_take_peek_q;
      rd_last_q <= rd_take_q && rd_take_last_q;
      if (rd_take_q && rd_take_end_q) begin
        held_q[rd_take_index_q] <= 1'b0;
      end
      if (start) begin
        reads_left_q <= rd_left - ReadsW'(issue_rd);
      end else if (issue_rd) begin
        reads_left_q <= reads_left_q - 1'b1;
      end
      if (!issue_rd && start) begin
        pair_q     <= rd_pair;
        ts_phase_q <= '0;
      end

      // Decode
      if (form_upper) begin
        upper_valid_q <= 1'b0;
      end
      if (rd_pend_q && rd_peek_q && !kill_run) begin
        ts_skip_q     <= (rd_data_i[TbBeatItems-1].edge_kind == EdgeSkip);
        upper_valid_q <= 1'b1;
      end
      if (form_data && !cur_q.ts) begin
        node_q <= skipping ? node_q : node[TbBeatItems];
        skip_q <= !half && skip_now;
      end
      if (form) begin
        first_q      <= 1'b0;
        beat_q       <= beat_q + 1'b1;
        fill_state_q <= dec_state[TbBeatItems-1];
        if (!half) begin
          cg_coded_q <= form_cg_coded;
        end else begin
          walk_x_q <= step_x;
          walk_y_q <= step_y;
        end
        if (form_last) begin
          run_q <= 1'b0;
        end
      end

      // An abandoned block that has formed its first beat is completed with
      // zero beats, so that the back end never holds a partial block
      if (kill_run && !start) begin
        reads_left_q  <= '0;
        held_q        <= '0;
        upper_valid_q <= 1'b0;
        if (first_q) begin
          run_q <= 1'b0;
        end
      end

      // Start, after the updates of the block that ends in this cycle
      if (start) begin
        run_q        <= 1'b1;
        first_q      <= 1'b1;
        held_q       <= '1;
        node_q       <= '{coded: src.job.final_coded, state: src.job.final_state};
        skip_q       <= 1'b0;
        ts_skip_q    <= 1'b0;
        cg_coded_q   <= 1'b0;
        fill_state_q <= '0;
        beat_q       <= '0;
        total_q      <= BeatW'(src.job.cgs_w * src.job.cgs_h) << 1;
        walk_x_q     <= '0;
        walk_y_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pend_q && rd_peek_q) begin
      upper_rec_q <= rd_data_i;
    end
    if (push) begin
      queue_q[tail_q].job <= job_i;
      queue_q[tail_q].hdr <= hdr_i;
    end
    if (start) begin
      cur_q.job       <= src.job.job;
      cur_q.dq        <= src.job.dq;
      cur_q.ts        <= src_ts;
      cur_q.num_pages <= src.job.num_pages;
      cur_q.pages     <= src.job.pages;
      cur_q.cgs_w     <= src.job.cgs_w;
      cur_q.cgs_h     <= src.job.cgs_h;
    end
  end

  // Pages back to the pool: each in the cycle the memory takes its last
  // read, by the abandon of the running block, or with a dropped queue entry.
  // A page whose last read is taken in the cycle of the abandon is in both
  // masks, and is freed once.
  always_comb begin
    free_mask_o = '0;
    if (rd_take_q && rd_take_end_q) begin
      free_mask_o[rd_take_page_q] = 1'b1;
    end
    if (kill_run) begin
      free_mask_o = free_mask_o | page_mask(cur_q.pages, cur_q.num_pages, held_q);
    end
    if (pop_dead && !queue_q[head_q].job.empty) begin
      free_mask_o = free_mask_o |
          page_mask(queue_q[head_q].job.pages, queue_q[head_q].job.num_pages, '1);
    end
  end

  assign free_valid_o = (free_mask_o != '0);

  // ---------------------------------------------------------------------------
  // Decided beats
  // ---------------------------------------------------------------------------
  logic [NumJobs-1:0] out_jobs_held;

  dtq_traceback_out #(
      .OutDepth(OutDepth)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .form_i         (form),
      .form_zero_i    (form_fill),
      .form_job_i     (cur_q.job),
      .form_cg_scan_i (CgIdxW'(beat_q >> 1)),
      .form_cg_x_i    (walk_x_q),
      .form_cg_y_i    (walk_y_q),
      .form_half_i    (half),
      .form_last_i    (form_last),
      .form_cg_coded_i(form_cg_coded),
      .form_dq_i      (cur_q.dq),
      .form_rec_i     (form_rec),
      .form_live_i    (dec_live),
      .form_enter_i   (dec_enter),
      .form_state_i   (dec_state),
      .hdr_push_i     (start),
      .hdr_unpush_i   (kill_run && first_q),
      .hdr_i          (src.hdr),
      .hdr_space_o    (hdr_space),
      .beat_valid_o   (beat_valid_o),
      .beat_ready_i   (beat_ready_i),
      .beat_o         (beat_o),
      .hdr_o          (hdr_o),
      .item_valid_o   (item_valid),
      .out_count_o    (out_count),
      .jobs_held_o    (out_jobs_held)
  );

  // ---------------------------------------------------------------------------
  // Jobs held
  // ---------------------------------------------------------------------------
  always_comb begin
    jobs_held_o = out_jobs_held;
    for (int e = 0; e < QueueDepth; e++) begin
      if (queue_valid_q[e]) begin
        jobs_held_o[queue_q[e].job.job] = 1'b1;
      end
    end
    if (run_q) begin
      jobs_held_o[cur_q.job] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic ts_pair_coded(input dtq_surv_rec_t [TbBeatItems-1:0] pair);
    ts_pair_coded = 1'b1;
    for (int i = 0; i < TbBeatItems; i++) begin
      if (pair[i].edge_kind != EdgeCoded) begin
        ts_pair_coded = 1'b0;
      end
    end
  endfunction

  `DTQ_ASSERT(OneStartSource, !(pop && pop_dead))
  `DTQ_ASSERT(StagesWhole, job_valid_i && !job_i.empty |-> job_i.stages[3:0] == '0)
  `DTQ_ASSERT(
      PagesCoverStages,
      job_valid_i && !job_i.empty |-> (32'(job_i.num_pages) * SurvPageStages) >= 32'(job_i.stages))
  `DTQ_ASSERT(
      TsStagesCoverRegion,
      job_valid_i && !job_i.empty && hdr_i.disp.params.hdr.ts |-> 32'(job_i.stages) == 32'(job_i.cgs_w) * 32'(job_i.cgs_h) * 16)
  `DTQ_ASSERT(ReadsBeforeFills, form_fill |-> (reads_left_q == '0) && !rd_out)
  `DTQ_ASSERT(StartWithNoReadTaken, start |-> !rd_cont && !rd_take_q)
  `DTQ_ASSERT(TakenPageHeld, rd_take_q && rd_take_end_q |-> held_q[rd_take_index_q])
  `DTQ_ASSERT(
      TakenPageOfBlock,
      rd_take_q |-> run_q && (32'(rd_take_index_q) < 32'(cur_q.num_pages)) && (cur_q.pages[rd_take_index_q] == rd_take_page_q))
  `DTQ_ASSERT(NoReadPastBlock, run_q && !kill_run |-> beat_q != total_q)
  `DTQ_ASSERT(
      CodedPathHasEdge,
      form_data && !cur_q.ts && !half && node_q.coded && !skip_q |-> cg_end_kind != EdgeNone)
  `DTQ_ASSERT(
      LastPairLeavesCodedPart,
      form_data && !cur_q.ts && rd_last_q |-> !node[TbBeatItems].coded && (dec_state[TbBeatItems-1] == '0))
  `DTQ_ASSERT(
      TsPeekEdge,
      rd_pend_q && rd_peek_q |-> (rd_data_i[TbBeatItems-1].edge_kind == EdgeCoded) || (rd_data_i[TbBeatItems-1].edge_kind == EdgeSkip))
  `DTQ_ASSERT(TsCodedCgEdges, form_data && cur_q.ts && !ts_skip_q |-> ts_pair_coded(form_rec))
  `DTQ_ASSERT(PeekOnlyInTs, (rd_pend_q && rd_peek_q) || upper_valid_q |-> run_q && cur_q.ts)
  `DTQ_ASSERT(UpperKeptOnce, rd_pend_q && rd_peek_q && upper_valid_q |-> form_upper || kill_run)
  `DTQ_ASSERT(UpperNotWithRead, !(form_read && form_upper))
  `DTQ_ASSERT(UpperFormedBeforeStart, start |-> !upper_valid_q || form_upper)
  `DTQ_ASSERT(ScalarFillStateZero, run_q && !cur_q.dq |-> fill_state_q == '0)
  `DTQ_COVER(TsSkippedCg, form_data && cur_q.ts && ts_skip_q)
  `DTQ_COVER(UpperWithPeek, form_upper && rd_pend_q && rd_peek_q)
  `DTQ_COVER(UpperAtBlockEnd, upper_last && form_last)
  `DTQ_COVER(UpperWaitsForRead, upper_due && !form_upper)
  `DTQ_COVER(AbandonWithUpperKept, kill_run && upper_valid_q)
  `DTQ_COVER(AbandonWithReadTaken, kill_run && rd_take_q && first_q)
  `DTQ_COVER(AbandonWithLastReadTaken, kill_run && rd_take_q && rd_take_end_q)
  `DTQ_COVER(StartWithoutQueue, bypass && issue_rd)
  `DTQ_COVER(StartAtEnding, start && ending)
  `DTQ_COVER(AbandonAfterFirstBeat, kill_run && !first_q && (beat_q != total_q))
  `DTQ_COVER(SkippedDqCg, form_data && cur_q.dq && skip_now)
  `DTQ_ASSERT_KNOWN(FreeValidKnown, free_valid_o)

endmodule
