// =============================================================================
// dtq_acct_cg.sv : tile queue and CG cost requests
// =============================================================================

`include "dtq_assert.svh"

module dtq_acct_cg
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Result tiles, taken with the ring write
    input  logic             tile_valid_i,
    output logic             tile_ready_o,
    // The reconstruction is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dtq_result_tile_t tile_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Live jobs and the block in progress
    input logic [NumJobs-1:0] jobs_live_i,
    input logic               act_valid_i,
    input logic               act_abort_i,
    input logic [ JobIdW-1:0] act_job_i,
    input logic               act_ts_i,
    input logic [   CgPosW:0] act_w_i,
    input logic [   CgPosW:0] act_h_i,
    input logic               tiles_done_i,
    input logic               ts_any_i,
    input logic               rows_ready_i,
    input logic               settle_busy_i,

    // Head of the queue
    output logic              head_valid_o,
    output logic              head_live_o,
    output logic [JobIdW-1:0] head_job_o,
    output logic [CgPosW-1:0] head_cg_x_o,
    output logic [CgPosW-1:0] head_cg_y_o,
    output logic              head_finish_o,
    output logic              head_nz_o,
    output logic              head_last_o,
    output logic              issue_o,

    // Cost request to the tile pipeline
    output logic                                 cost_valid_o,
    output logic [TileCoefs-1:0][CoefW-1:0]      cost_level_o,
    output logic [TileCoefs-1:0][      1:0]      cost_state_o,
    output logic [   CgPosW-1:0]                 cost_x_o,
    output logic [   CgPosW-1:0]                 cost_y_o,
    output logic [          1:0][      3:0][5:0] cost_right_o,
    output logic [          1:0][      3:0][5:0] cost_below_o,
    output logic                                 cost_right_nz_o,
    output logic                                 cost_below_nz_o,
    output logic [          3:0][CoefW-1:0]      cost_ts_left_o,
    output logic [          3:0][CoefW-1:0]      cost_ts_above_o,
    output logic [          1:0]                 cost_ts_ctx_o,
    output logic                                 cost_ts_inferred_o,

    // Jobs with a tile in the queue
    output logic [NumJobs-1:0] jobs_queued_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;
  localparam int unsigned QueueCountW = 3;
  localparam int unsigned NumCgs = 1 << CgPosW;

  typedef logic [1:0][3:0][5:0] front_t;

  typedef struct packed {
    logic [JobIdW-1:0]               job;
    logic [CgPosW-1:0]               cg_x;
    logic [CgPosW-1:0]               cg_y;
    logic [TileCoefs-1:0][CoefW-1:0] level;
    logic [TileCoefs-1:0][1:0]       state;
  } tile_t;

  function automatic logic [5:0] a6_of(input logic [CoefW-1:0] level);
    logic [CoefW-1:0] magnitude;
    magnitude = level[CoefW-1] ? -level : level;
    return (magnitude > CoefW'(63)) ? 6'd63 : 6'(magnitude);
  endfunction

  // ===========================================================================
  // Tile queue
  // ===========================================================================
  tile_t                   queue_q    [QueueDepth];
  logic  [  QueuePtrW-1:0] rd_ptr_q;
  logic  [  QueuePtrW-1:0] wr_ptr_q;
  logic  [QueueCountW-1:0] count_q;
  logic  [ QueueDepth-1:0] full_q;
  logic                    push;
  logic                    pop;
  tile_t                   head;
  logic                    head_valid;
  logic                    head_live;

  assign tile_ready_o = (count_q != QueueCountW'(QueueDepth));
  assign push         = tile_valid_i && tile_ready_o;
  assign head         = queue_q[rd_ptr_q];
  assign head_valid   = (count_q != '0);
  assign head_live    = jobs_live_i[head.job];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      full_q   <= '0;
    end else begin
      if (push) begin
        wr_ptr_q         <= wr_ptr_q + 1'b1;
        full_q[wr_ptr_q] <= 1'b1;
      end
      if (pop) begin
        rd_ptr_q         <= rd_ptr_q + 1'b1;
        full_q[rd_ptr_q] <= 1'b0;
      end
      count_q <= count_q + QueueCountW'(push) - QueueCountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[wr_ptr_q].job   <= tile_i.job;
      queue_q[wr_ptr_q].cg_x  <= tile_i.cg_x;
      queue_q[wr_ptr_q].cg_y  <= tile_i.cg_y;
      queue_q[wr_ptr_q].level <= tile_i.level;
      queue_q[wr_ptr_q].state <= tile_i.state;
    end
  end

  always_comb begin
    jobs_queued_o = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (full_q[i]) begin
        jobs_queued_o[queue_q[i].job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tile steps
  // ===========================================================================
  // A CG is costed when the tile right of it arrives, or, in the right column,
  // the tile below it, and the last CG when it arrives itself. The head tile
  // stays in the queue until its steps are issued, then updates the slots.
  logic   [TileCoefs-1:0][CoefW-1:0] row_level_q    [NumCgs];
  logic   [TileCoefs-1:0][      1:0] row_state_q    [NumCgs];
  logic   [   NumCgs-1:0]            row_nz_q;
  front_t                            col_front_q    [NumCgs];
  logic   [   NumCgs-1:0]            col_nz_q;
  logic   [          3:0][CoefW-1:0] ts_above_q     [NumCgs];

  logic                              head_act;
  logic                              head_nz;
  front_t                            head_left_cols;
  front_t                            head_top_rows;
  logic                              at_right;
  logic                              at_bottom;
  logic   [          2:0]            step_need;
  logic   [          2:0]            step_done_q;
  logic   [          2:0]            step_left;
  logic   [          2:0]            step_pick;
  logic                              cost_enable;
  logic                              issue;
  logic                              head_finish;

  assign head_act = act_valid_i && !act_abort_i && head_valid && head_live &&
      (head.job == act_job_i) && !tiles_done_i;
  assign at_right = (32'(head.cg_x) + 1 == 32'(act_w_i));
  assign at_bottom = (32'(head.cg_y) + 1 == 32'(act_h_i));

  always_comb begin
    head_nz = 1'b0;
    for (int unsigned r = 0; r < TileCoefs; r++) begin
      head_nz = head_nz || (head.level[r] != '0);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        head_left_cols[i][j] = a6_of(head.level[4*j+i]);
        head_top_rows[i][j]  = a6_of(head.level[4*i+j]);
      end
    end
  end

  // Step 0 costs the CG to the left, step 1 the CG above, step 2 the tile
  assign step_need[0] = !act_ts_i && (head.cg_x != '0);
  assign step_need[1] = !act_ts_i && at_right && (head.cg_y != '0);
  assign step_need[2] = act_ts_i || (at_right && at_bottom);
  assign step_left    = step_need & ~step_done_q;
  assign step_pick    = step_left & ~(step_left - 3'd1);
  assign cost_enable  = rows_ready_i && !settle_busy_i;
  assign issue        = head_act && (step_left != '0) && cost_enable;
  assign head_finish  = head_act && ((step_left == '0) || (issue && (step_left == step_pick)));

  // Dead tiles are dropped at the head
  assign pop          = head_valid && (!head_live || head_finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_done_q <= '0;
    end else if (pop || act_abort_i) begin
      step_done_q <= '0;
    end else if (issue) begin
      step_done_q <= step_done_q | step_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_nz_q <= '0;
      col_nz_q <= '0;
    end else if (head_finish) begin
      row_nz_q[head.cg_y] <= head_nz;
      col_nz_q[head.cg_x] <= head_nz;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_finish) begin
      row_level_q[head.cg_y] <= head.level;
      row_state_q[head.cg_y] <= head.state;
      col_front_q[head.cg_x] <= head_top_rows;
      for (int unsigned j = 0; j < 4; j++) begin
        ts_above_q[head.cg_x][j] <= head.level[12+j];
      end
    end
  end

  assign head_valid_o  = head_valid;
  assign head_live_o   = head_live;
  assign head_job_o    = head.job;
  assign head_cg_x_o   = head.cg_x;
  assign head_cg_y_o   = head.cg_y;
  assign head_finish_o = head_finish;
  assign head_nz_o     = head_nz;
  assign head_last_o   = at_right && at_bottom;
  assign issue_o       = issue;

  // ===========================================================================
  // Cost request, registered
  // ===========================================================================
  logic                              cost_valid_q;
  logic   [TileCoefs-1:0][CoefW-1:0] cost_level_q;
  logic   [TileCoefs-1:0][      1:0] cost_state_q;
  logic   [   CgPosW-1:0]            cost_x_q;
  logic   [   CgPosW-1:0]            cost_y_q;
  front_t                            cost_right_q;
  front_t                            cost_below_q;
  logic                              cost_right_nz_q;
  logic                              cost_below_nz_q;
  logic   [          3:0][CoefW-1:0] cost_ts_left_q;
  logic   [          3:0][CoefW-1:0] cost_ts_above_q;
  logic   [          1:0]            cost_ts_ctx_q;
  logic                              cost_ts_inferred_q;
  logic   [   CgPosW-1:0]            left_x;
  logic   [   CgPosW-1:0]            up_y;
  logic                              has_left;
  logic                              has_above;

  assign left_x    = head.cg_x - 1'b1;
  assign up_y      = head.cg_y - 1'b1;
  assign has_left  = (head.cg_x != '0);
  assign has_above = (head.cg_y != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      cost_ts_ctx_q      <= '0;
      cost_ts_inferred_q <= 1'b0;
      cost_ts_left_q     <= '0;
      cost_ts_above_q    <= '0;
      unique case (step_pick)
        3'b001: begin
          cost_level_q    <= row_level_q[head.cg_y];
          cost_state_q    <= row_state_q[head.cg_y];
          cost_x_q        <= left_x;
          cost_y_q        <= head.cg_y;
          cost_right_q    <= head_left_cols;
          cost_right_nz_q <= head_nz;
          cost_below_q    <= at_bottom ? '0 : col_front_q[left_x];
          cost_below_nz_q <= !at_bottom && col_nz_q[left_x];
        end
        3'b010: begin
          cost_level_q    <= row_level_q[up_y];
          cost_state_q    <= row_state_q[up_y];
          cost_x_q        <= head.cg_x;
          cost_y_q        <= up_y;
          cost_right_q    <= '0;
          cost_right_nz_q <= 1'b0;
          cost_below_q    <= head_top_rows;
          cost_below_nz_q <= head_nz;
        end
        default: begin
          cost_level_q    <= head.level;
          cost_state_q    <= head.state;
          cost_x_q        <= head.cg_x;
          cost_y_q        <= head.cg_y;
          cost_right_q    <= '0;
          cost_right_nz_q <= 1'b0;
          cost_below_q    <= '0;
          cost_below_nz_q <= 1'b0;
          for (int unsigned j = 0; j < 4; j++) begin
            cost_ts_left_q[j]  <= has_left ? row_level_q[head.cg_y][4*j+3] : '0;
            cost_ts_above_q[j] <= has_above ? ts_above_q[head.cg_x][j] : '0;
          end
          cost_ts_ctx_q <= 2'(has_left && row_nz_q[head.cg_y]) +
              2'(has_above && col_nz_q[head.cg_x]);
          cost_ts_inferred_q <= at_right && at_bottom && !ts_any_i;
        end
      endcase
    end
  end

  assign cost_valid_o       = cost_valid_q;
  assign cost_level_o       = cost_level_q;
  assign cost_state_o       = cost_state_q;
  assign cost_x_o           = cost_x_q;
  assign cost_y_o           = cost_y_q;
  assign cost_right_o       = cost_right_q;
  assign cost_below_o       = cost_below_q;
  assign cost_right_nz_o    = cost_right_nz_q;
  assign cost_below_nz_o    = cost_below_nz_q;
  assign cost_ts_left_o     = cost_ts_left_q;
  assign cost_ts_above_o    = cost_ts_above_q;
  assign cost_ts_ctx_o      = cost_ts_ctx_q;
  assign cost_ts_inferred_o = cost_ts_inferred_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `DTQ_ASSERT_KNOWN(TileReadyKnown, tile_ready_o)
  `DTQ_ASSERT(QueueCount, 32'(count_q) <= QueueDepth)
  `DTQ_ASSERT(
      TileOfActiveBlock,
      (head_valid && head_live && act_valid_i && !act_abort_i && !tiles_done_i) |-> (head.job == act_job_i))
  `DTQ_COVER(TileWaitsForRows, head_act && (step_left != '0) && !rows_ready_i)

endmodule
