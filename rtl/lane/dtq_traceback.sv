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

    // Survivor reads and page returns
    output logic                              rd_valid_o,
    output logic          [    SurvPageW-1:0] rd_page_o,
    output logic          [     SurvRowW-1:0] rd_row_o,
    input  dtq_surv_rec_t [SurvRowStages-1:0] rd_data_i,
    output logic                              free_valid_o,
    output logic          [    SurvPages-1:0] free_mask_o,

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

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrW = 2;
  localparam int unsigned QuarterW = CgIdxW + 3;
  localparam int unsigned RowCountW = StageW - 2;

  typedef struct packed {
    dtq_tb_job_t  job;
    dtq_blk_hdr_t hdr;
  } entry_t;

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
  logic                    push;
  logic                    pop;
  logic                    pop_dead;

  assign job_ready_o = !queue_valid_q[tail_q];
  assign push        = job_valid_i && job_ready_o;

  // ---------------------------------------------------------------------------
  // Running traceback
  // ---------------------------------------------------------------------------
  logic run_q;
  typedef struct packed {
    logic [JobIdW-1:0]                     job;
    logic                                  dq;
    logic                                  ts;
    logic [BlkPagesW-1:0]                  num_pages;
    logic [MaxJobPages-1:0][SurvPageW-1:0] pages;
    logic [CgPosW:0]                       cgs_w;
    logic [CgPosW:0]                       cgs_h;
  } cur_t;

  cur_t                                  cur_q;
  logic                                  first_beat_q;
  logic              [      RowCountW:0] rows_left_q;
  logic              [    RowCountW-1:0] row_q;
  logic              [  MaxJobPages-1:0] held_q;
  logic                                  node_coded_q;
  logic              [              1:0] node_state_q;
  logic              [              3:0] skip_q;
  logic                                  cg_coded_q;
  logic              [     QuarterW-1:0] quarter_q;
  logic              [     QuarterW-1:0] total_q;
  logic              [       CgPosW-1:0] walk_x_q;
  logic              [       CgPosW-1:0] walk_y_q;
  logic                                  rd_pend_q;
  logic                                  rd_page_end_q;
  logic              [              1:0] rd_page_idx_q;
  logic                                  kill_run;
  logic              [              1:0] fill_state_q;
  logic              [              1:0] fill_swap;

  // The row holding scan index 15 of a transform-skip CG is read first and
  // kept, so that its beat can follow the CG's other three rows
  logic                                  rd_head_q;
  logic                                  kept_pend_q;
  dtq_surv_rec_t     [SurvRowStages-1:0] kept_row_q;
  logic                                  ts_skip_q;

  // Output FIFO and credits
  dtq_decided_beat_t [     OutDepth-1:0] out_q;
  dtq_blk_hdr_t                          out_hdr_q;
  logic              [     OutDepth-1:0] out_first_q;
  logic              [      OutPtrW-1:0] out_rd_q;
  logic              [      OutPtrW-1:0] out_wr_q;
  logic              [        OutPtrW:0] out_count_q;
  logic                                  out_push;
  logic                                  out_pop;
  dtq_decided_beat_t                     out_beat;
  logic                                  space;

  assign space = (32'(out_count_q) + 32'(rd_pend_q)) < (OutDepth - 1);
  assign kill_run = run_q && abandon_valid_i && (abandon_job_i == cur_q.job);

  logic                 issue_rd;
  logic                 issue_fill;
  logic                 rd_head;
  logic                 rd_page_end;
  logic [RowCountW-1:0] row_next;

  assign issue_rd = run_q && !kill_run && (rows_left_q != '0) && space;
  assign issue_fill = run_q && !kill_run && (rows_left_q == '0) && !rd_pend_q && space
      && (quarter_q != total_q);

  assign rd_valid_o = issue_rd;
  assign rd_page_o = cur_q.pages[row_q[7:6]];
  assign rd_row_o = row_q[5:0];

  // Reverse jobs read their rows downwards. A transform-skip CG reads its row
  // 3 first, then rows 0 to 2, so a page is done after row 2 of its last CG.
  assign rd_head = cur_q.ts && (row_q[1:0] == 2'd3);

  always_comb begin
    if (!cur_q.ts) begin
      row_next    = row_q - 1'b1;
      rd_page_end = (row_q[5:0] == '0);
    end else begin
      unique case (row_q[1:0])
        2'd3:    row_next = row_q - RowCountW'(3);
        2'd2:    row_next = row_q + RowCountW'(5);
        default: row_next = row_q + 1'b1;
      endcase
      rd_page_end = (row_q[1:0] == 2'd2) && ((row_q[5:2] == '1) || (rows_left_q == 1));
    end
  end

  // Head of the queue: start, or drop an abandoned entry
  // A new header waits until the previous block's first beat has left
  logic first_pending;

  always_comb begin
    first_pending = 1'b0;
    for (int e = 0; e < OutDepth; e++) begin
      if ((32'(e) < 32'(out_count_q)) && out_first_q[OutPtrW'(32'(out_rd_q)+e)]) begin
        first_pending = 1'b1;
      end
    end
  end

  assign pop      = !run_q && queue_valid_q[head_q] && !queue_dead_q[head_q] && !first_pending;
  assign pop_dead = !run_q && queue_valid_q[head_q] && queue_dead_q[head_q];

  // ---------------------------------------------------------------------------
  // Decode of one row, four stages in forward scan order
  // ---------------------------------------------------------------------------
  logic                               dec_coded     [SurvRowStages+1];
  logic           [              3:0] dec_skip      [SurvRowStages+1];
  logic           [              1:0] dec_state     [SurvRowStages+1];
  dtq_decided_t   [SurvRowStages-1:0] dec_item;
  logic                               dec_cg_coded;
  // Only the edge kind of the node's state is read at the CG end
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_surv_dq_t                       cg_end_rec;
  dtq_dq_choice_t                     cg_end_choice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Choice of the node's state at the CG's last stage in processing order
  assign cg_end_rec    = dtq_surv_dq_t'(rd_data_i[SurvRowStages-1]);
  assign cg_end_choice = cg_end_rec.choice[node_state_q];

  always_comb begin
    dec_coded[0] = node_coded_q;
    dec_skip[0]  = skip_q;
    dec_state[0] = node_state_q;
    dec_item     = '0;
    for (int i = 0; i < SurvRowStages; i++) begin
      // The spare bits of either record are not read
      /* verilator lint_off UNUSEDSIGNAL */
      dtq_surv_rec_t             rec;
      dtq_surv_dq_t              dq_rec;
      /* verilator lint_on UNUSEDSIGNAL */
      dtq_dq_choice_t            choice;
      logic           [     1:0] src;
      logic                      parity;
      logic           [MagW-1:0] mag;
      logic           [     1:0] skip_state;
      rec = rd_data_i[SurvRowStages-1-i];
      dq_rec = dtq_surv_dq_t'(rec);
      choice = dq_rec.choice[dec_state[i]];
      dec_item[i].coef = cur_q.dq ? dq_rec.coef : rec.coef;
      dec_item[i].weight = cur_q.dq ? dq_rec.weight : rec.weight;
      dec_coded[i+1] = dec_coded[i];
      dec_skip[i+1] = dec_skip[i];
      dec_state[i+1] = dec_state[i];

      // DQ: the source state quantized this position, and the parity of the
      // level is the one that leads from the source to the node's state
      src = (choice.kind == EdgeFirst) ? 2'd0 : {dec_state[i][0], choice.src};
      parity = dec_state[i][1] ^ src[0];
      mag = dq_rec.base[src[1]] + MagW'(dq_rec.base[src[1]][0] != parity);

      // Zeros of a skipped CG step the state machine too: states 1 and 2
      // alternate and the CG ends in its start state. The row starts at a
      // multiple of four, so i gives the parity of the scan index.
      skip_state = ((dec_state[i] == 2'd1 || dec_state[i] == 2'd2) && (i % 2 == 0))
          ? 2'd3 - dec_state[i] : dec_state[i];

      if (dec_skip[i] != '0) begin
        dec_skip[i+1] = dec_skip[i] - 1'b1;
        dec_item[i].state = cur_q.dq ? skip_state : 2'd0;
      end else if (dec_coded[i] && cur_q.dq) begin
        if (choice.kind == EdgeSkip) begin
          dec_skip[i+1] = 4'd15;
          dec_item[i].state = skip_state;
        end else begin
          dec_item[i].state = src;
          if (choice.nz) begin
            dec_item[i].level = dq_rec.coef[CoefW-1] ? -$signed({1'b0, mag}) : $signed({1'b0, mag});
          end
          dec_state[i+1] = src;
          if (choice.kind == EdgeFirst) begin
            dec_coded[i+1] = 1'b0;
          end
        end
      end else if (dec_coded[i]) begin
        if (rec.edge_kind == EdgeSkip) begin
          dec_skip[i+1] = 4'd15;
        end else begin
          dec_item[i].level = rec.coef[CoefW-1] ? -$signed({1'b0, rec.level}) :
              $signed({1'b0, rec.level});
          dec_item[i].rate_up = rec.rate_up;
          dec_item[i].rate_down = rec.rate_down;
          dec_item[i].qerr = rec.qerr;
          if (rec.edge_kind == EdgeFirst) begin
            dec_coded[i+1] = 1'b0;
          end
        end
      end
    end
    dec_cg_coded = node_coded_q && (skip_q == '0) && (cur_q.dq
        ? (cg_end_choice.kind != EdgeSkip) : (rd_data_i[SurvRowStages-1].edge_kind != EdgeSkip));
  end

  // ---------------------------------------------------------------------------
  // Transform-skip decode: one node, so a CG is all zeros after a skip edge
  // and otherwise holds the levels of its records
  // ---------------------------------------------------------------------------
  dtq_surv_rec_t [SurvRowStages-1:0] ts_row;
  dtq_decided_t  [SurvRowStages-1:0] ts_item;

  // A returning head row sends the previous CG's kept row
  assign ts_row = (rd_pend_q && !rd_head_q) ? rd_data_i : kept_row_q;

  always_comb begin
    ts_item = '0;
    for (int i = 0; i < SurvRowStages; i++) begin
      ts_item[i].coef   = ts_row[i].coef;
      ts_item[i].weight = ts_row[i].weight;
      if (!ts_skip_q) begin
        ts_item[i].level = ts_row[i].coef[CoefW-1] ? -$signed({1'b0, ts_row[i].level}) :
            $signed({1'b0, ts_row[i].level});
        ts_item[i].qerr = ts_row[i].qerr;
      end
    end
  end

  // Zero beats continue the DQ state chain from the last item sent. Zeros
  // alternate states 1 and 2, so the state check across beats also holds
  // for an abandoned block completed after a real beat.
  assign fill_swap = (fill_state_q == 2'd1 || fill_state_q == 2'd2) ? 2'd3 - fill_state_q
      : fill_state_q;

  // Beat assembled from the decode or as a zero beat
  always_comb begin
    out_beat          = '0;
    out_beat.job      = cur_q.job;
    out_beat.cg_scan  = CgIdxW'(quarter_q >> 2);
    out_beat.cg_x     = walk_x_q;
    out_beat.cg_y     = walk_y_q;
    out_beat.quarter  = quarter_q[1:0];
    out_beat.blk_last = (quarter_q + 1'b1) == total_q;
    out_beat.cg_coded = (quarter_q[1:0] == 2'd0) ? (rd_pend_q && dec_cg_coded) : cg_coded_q;
    if (cur_q.ts && (rd_pend_q || kept_pend_q)) begin
      out_beat.cg_coded = !ts_skip_q;
      out_beat.item     = ts_item;
    end else if (rd_pend_q) begin
      out_beat.item = dec_item;
    end else begin
      for (int i = 0; i < SurvRowStages; i++) begin
        out_beat.item[i].state = (i % 2 == 0) ? fill_swap : fill_state_q;
      end
    end
  end

  // The first head row of a transform-skip block has no beat to send
  assign out_push = (rd_pend_q && !kill_run && !(rd_head_q && !kept_pend_q)) || issue_fill;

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
      queue_valid_q <= '0;
      queue_dead_q  <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      run_q         <= 1'b0;
      first_beat_q  <= 1'b0;
      rows_left_q   <= '0;
      row_q         <= '0;
      held_q        <= '0;
      node_coded_q  <= 1'b0;
      node_state_q  <= '0;
      skip_q        <= '0;
      cg_coded_q    <= 1'b0;
      quarter_q     <= '0;
      total_q       <= '0;
      walk_x_q      <= '0;
      walk_y_q      <= '0;
      rd_pend_q     <= 1'b0;
      rd_page_end_q <= 1'b0;
      rd_page_idx_q <= '0;
      fill_state_q  <= '0;
      rd_head_q     <= 1'b0;
      kept_pend_q   <= 1'b0;
      ts_skip_q     <= 1'b0;
    end else begin
      // Queue
      if (push) begin
        queue_valid_q[tail_q] <= 1'b1;
        queue_dead_q[tail_q]  <= 1'b0;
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

      // Start
      if (pop) begin
        run_q <= 1'b1;
        first_beat_q <= 1'b1;
        rows_left_q  <= queue_q[head_q].job.empty ? '0
                      : (RowCountW + 1)'(queue_q[head_q].job.stages >> 2);
        row_q <= RowCountW'((queue_q[head_q].job.stages >> 2) - 1'b1);
        held_q <= '1;
        node_coded_q <= queue_q[head_q].job.final_coded;
        node_state_q <= queue_q[head_q].job.final_state;
        skip_q <= '0;
        cg_coded_q <= 1'b0;
        quarter_q <= '0;
        total_q <= QuarterW'(queue_q[head_q].job.cgs_w * queue_q[head_q].job.cgs_h) << 2;
        walk_x_q <= '0;
        walk_y_q <= '0;
        fill_state_q <= '0;
        kept_pend_q <= 1'b0;
        ts_skip_q <= 1'b0;
        if (queue_q[head_q].hdr.disp.params.hdr.ts) begin
          row_q <= RowCountW'(3);
        end
      end

      // Reads
      rd_pend_q <= issue_rd;
      rd_head_q <= issue_rd && rd_head;
      if (issue_rd) begin
        rows_left_q   <= rows_left_q - 1'b1;
        row_q         <= row_next;
        rd_page_end_q <= rd_page_end;
        rd_page_idx_q <= row_q[7:6];
      end
      if (rd_pend_q && rd_page_end_q) begin
        held_q[rd_page_idx_q] <= 1'b0;
      end

      // Decode and beats
      if (rd_pend_q) begin
        node_coded_q <= dec_coded[SurvRowStages];
        node_state_q <= dec_state[SurvRowStages];
        skip_q       <= dec_skip[SurvRowStages];
      end
      if (rd_pend_q && rd_head_q) begin
        kept_pend_q <= 1'b1;
        ts_skip_q   <= (rd_data_i[SurvRowStages-1].edge_kind == EdgeSkip);
      end else if (issue_fill) begin
        kept_pend_q <= 1'b0;
      end
      if (out_push) begin
        if (quarter_q[1:0] == 2'd0) begin
          cg_coded_q <= out_beat.cg_coded;
        end
        first_beat_q <= 1'b0;
        fill_state_q <= out_beat.item[SurvRowStages-1].state;
        quarter_q    <= quarter_q + 1'b1;
        if (quarter_q[1:0] == 2'd3) begin
          walk_x_q <= step_x;
          walk_y_q <= step_y;
        end
        if (out_beat.blk_last) begin
          run_q <= 1'b0;
        end
      end
      // An abandoned block that has sent its first beat is completed with
      // zero beats, so that the back end never holds a partial block
      if (kill_run) begin
        rd_pend_q   <= 1'b0;
        rd_head_q   <= 1'b0;
        kept_pend_q <= 1'b0;
        rows_left_q <= '0;
        held_q      <= '0;
        if (first_beat_q) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q].job <= job_i;
      queue_q[tail_q].hdr <= hdr_i;
    end
    if (pop) begin
      cur_q.job       <= queue_q[head_q].job.job;
      cur_q.dq        <= queue_q[head_q].job.dq;
      cur_q.ts        <= queue_q[head_q].hdr.disp.params.hdr.ts;
      cur_q.num_pages <= queue_q[head_q].job.num_pages;
      cur_q.pages     <= queue_q[head_q].job.pages;
      cur_q.cgs_w     <= queue_q[head_q].job.cgs_w;
      cur_q.cgs_h     <= queue_q[head_q].job.cgs_h;
    end
    if (rd_pend_q && rd_head_q) begin
      kept_row_q <= rd_data_i;
    end
  end

  // Pages back to the pool
  always_comb begin
    free_mask_o = '0;
    if (rd_pend_q && rd_page_end_q) begin
      free_mask_o = free_mask_o |
          page_mask(cur_q.pages, cur_q.num_pages, MaxJobPages'(1) << rd_page_idx_q);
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
  // Output FIFO
  // ---------------------------------------------------------------------------
  assign beat_valid_o = (out_count_q != '0);
  assign beat_o       = out_q[out_rd_q];
  assign hdr_o        = out_hdr_q;
  assign out_pop      = beat_valid_o && beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q    <= '0;
      out_wr_q    <= '0;
      out_count_q <= '0;
      out_first_q <= '0;
    end else begin
      if (out_push) begin
        out_wr_q              <= out_wr_q + 1'b1;
        out_first_q[out_wr_q] <= first_beat_q;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + (OutPtrW + 1)'(out_push) - (OutPtrW + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_wr_q] <= out_beat;
    end
    if (pop) begin
      out_hdr_q <= queue_q[head_q].hdr;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs held
  // ---------------------------------------------------------------------------
  always_comb begin
    jobs_held_o = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (queue_valid_q[e]) begin
        jobs_held_o[queue_q[e].job.job] = 1'b1;
      end
    end
    if (run_q) begin
      jobs_held_o[cur_q.job] = 1'b1;
    end
    for (int e = 0; e < OutDepth; e++) begin
      if (32'(e) < 32'(out_count_q)) begin
        jobs_held_o[out_q[OutPtrW'(32'(out_rd_q)+e)].job] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic ts_row_coded(dtq_surv_rec_t [SurvRowStages-1:0] row, int unsigned count);
    ts_row_coded = 1'b1;
    for (int unsigned i = 0; i < SurvRowStages; i++) begin
      if ((i < count) && (row[i].edge_kind != EdgeCoded)) begin
        ts_row_coded = 1'b0;
      end
    end
  endfunction

  `DTQ_ASSERT_HANDSHAKE(BeatHandshake, beat_valid_o, beat_ready_i, beat_o)
  `DTQ_ASSERT(OutNoOverflow, out_push |-> (32'(out_count_q) < OutDepth) || out_pop)
  `DTQ_ASSERT(StagesWhole, job_valid_i && !job_i.empty |-> job_i.stages[3:0] == '0)
  `DTQ_ASSERT(
      PagesCoverStages,
      job_valid_i && !job_i.empty |-> (32'(job_i.num_pages) * SurvPageStages) >= 32'(job_i.stages))
  `DTQ_ASSERT(
      TsStagesCoverRegion,
      job_valid_i && !job_i.empty && hdr_i.disp.params.hdr.ts |-> 32'(job_i.stages) == 32'(job_i.cgs_w) * 32'(job_i.cgs_h) * 16)
  `DTQ_ASSERT(
      CodedPathHasEdge,
      rd_pend_q && node_coded_q && skip_q == '0 && !cur_q.dq && !cur_q.ts |-> rd_data_i[SurvRowStages-1].edge_kind != EdgeNone)
  `DTQ_ASSERT(
      DqPathHasEdge,
      rd_pend_q && node_coded_q && skip_q == '0 && cur_q.dq |-> cg_end_choice.kind != EdgeNone)
  `DTQ_ASSERT(LastRowEndsInStateZero,
              rd_pend_q && !kill_run && rows_left_q == '0 |-> dec_item[SurvRowStages-1].state == '0)
  `DTQ_ASSERT(
      TsHeadEdge,
      rd_pend_q && rd_head_q |-> (rd_data_i[SurvRowStages-1].edge_kind == EdgeCoded) || (rd_data_i[SurvRowStages-1].edge_kind == EdgeSkip))
  `DTQ_ASSERT(TsCodedCgEdges, rd_pend_q && cur_q.ts && !rd_head_q && !ts_skip_q |-> ts_row_coded(
                              rd_data_i, SurvRowStages))
  `DTQ_ASSERT(
      TsHeadRowEdges,
      rd_pend_q && rd_head_q && (rd_data_i[SurvRowStages-1].edge_kind != EdgeSkip) |-> ts_row_coded(
      rd_data_i, SurvRowStages - 1))
  `DTQ_ASSERT(KeptRowOnlyInTs, !cur_q.ts |-> !kept_pend_q && !rd_head_q)
  `DTQ_COVER(TsSkippedCg, out_push && cur_q.ts && ts_skip_q && (rd_pend_q || kept_pend_q))
  `DTQ_COVER(TsKeptRowFill, issue_fill && kept_pend_q)
  `DTQ_ASSERT(ScalarFillStateZero, run_q && !cur_q.dq |-> fill_state_q == '0)
  `DTQ_ASSERT_KNOWN(BeatValidKnown, beat_valid_o)
  `DTQ_ASSERT_KNOWN(FreeValidKnown, free_valid_o)

endmodule
