// =============================================================================
// dtq_out_tile_stream.sv : issue-order tile stream over the lane rings
// =============================================================================

`include "dtq_assert.svh"

module dtq_out_tile_stream
  import dtq_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Job view
    input dtq_job_out_t               job_info_i     [NumJobs],
    input logic         [NumJobs-1:0] abandoned_i,
    input logic                       abandon_valid_i,
    input logic         [ JobIdW-1:0] abandon_job_i,
    input logic                       retire_valid_i,
    input logic         [ JobIdW-1:0] retire_job_i,

    // Ring read ports
    input  logic [RingTiles-1:0] written_i[NumLanes],
    output logic [ NumLanes-1:0] rd_req_o,
    output logic [RingAddrW-1:0] rd_addr_o,
    input  logic [    TileW-1:0] rd_data_i[NumLanes],

    // AXI4-Stream
    output logic             tvalid_o,
    input  logic             tready_i,
    output logic [AxisW-1:0] tdata_o,
    output logic [ TagW-1:0] tid_o,
    output logic             tlast_o,

    // Job of the offered beat, and finished jobs
    output logic [ JobIdW-1:0] present_job_o,
    output logic [NumJobs-1:0] done_o
);

  localparam int unsigned CreditW = $clog2(Depth + 1);

  typedef enum logic {
    WalkSeek,
    WalkRun
  } walk_state_e;

  typedef struct packed {
    logic [JobIdW-1:0] job;
    logic [TagW-1:0]   tag;
    logic              last;
    logic              kill;
  } beat_side_t;

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  walk_state_e                     state_q;
  logic         [      JobIdW-1:0] job_q;
  logic         [       LaneW-1:0] lane_q;
  logic         [   RingAddrW-1:0] addr_q;
  logic         [RegionTilesW-1:0] left_q;
  logic         [        TagW-1:0] tag_q;
  logic         [     CreditW-1:0] credit_q;

  // The joint fields of the job view are read by the metric stream only
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_job_out_t                    seek_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            seek_live;
  logic                            abandon_hit;
  logic                            seek_drop;
  logic                            seek_start;
  logic                            run_stop;
  logic                            credit_ok;
  logic                            tile_ready;
  logic                            issue;
  logic                            issue_last;
  logic         [     NumJobs-1:0] done_set;
  logic                            pop;
  logic                            pop_last;

  assign seek_info   = job_info_i[job_q];
  assign abandon_hit = abandoned_i[job_q] || (abandon_valid_i && (abandon_job_i == job_q));
  assign seek_live   = (state_q == WalkSeek) && seek_info.valid && !done_o[job_q];
  assign seek_drop   = seek_live && ((seek_info.status != StatusOk) || abandon_hit);
  assign seek_start  = seek_live && !seek_drop && seek_info.dispatched;
  assign run_stop    = (state_q == WalkRun) && (abandon_hit || (seek_info.status != StatusOk));

  assign credit_ok   = (credit_q != CreditW'(Depth));
  assign tile_ready  = written_i[lane_q][addr_q];
  assign issue       = (state_q == WalkRun) && !run_stop && tile_ready && credit_ok;
  assign issue_last  = issue && (left_q == RegionTilesW'(1));

  always_comb begin
    rd_req_o         = '0;
    rd_req_o[lane_q] = issue;
  end
  assign rd_addr_o = addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkSeek;
      job_q   <= '0;
      lane_q  <= '0;
      addr_q  <= '0;
      left_q  <= '0;
      tag_q   <= '0;
    end else begin
      unique case (state_q)
        WalkSeek: begin
          if (seek_drop) begin
            job_q <= job_q + 1'b1;
          end else if (seek_start) begin
            state_q <= WalkRun;
            lane_q  <= seek_info.lane;
            addr_q  <= seek_info.ring_base;
            left_q  <= RegionTilesW'(seek_info.cgs_w) * RegionTilesW'(seek_info.cgs_h);
            tag_q   <= seek_info.tag;
          end
        end
        WalkRun: begin
          if (run_stop || issue_last) begin
            state_q <= WalkSeek;
            job_q   <= job_q + 1'b1;
          end else if (issue) begin
            addr_q <= addr_q + 1'b1;
            left_q <= left_q - 1'b1;
          end
        end
        default: state_q <= WalkSeek;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read return and output queue
  // ---------------------------------------------------------------------------
  logic       [              1:0] ret_valid_q;
  logic       [        LaneW-1:0] ret_lane_q  [    2];
  beat_side_t                     ret_side_q  [    2];
  logic                           push;
  beat_side_t                     push_side;

  logic       [        TileW-1:0] data_q      [Depth];
  beat_side_t                     side_q      [Depth];
  logic       [        Depth-1:0] full_q;
  logic       [$clog2(Depth)-1:0] rd_ptr_q;
  logic       [$clog2(Depth)-1:0] wr_ptr_q;
  beat_side_t                     head_side;
  logic                           head_kill;

  // Read data returns two cycles after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      for (int unsigned i = 0; i < 2; i++) begin
        ret_lane_q[i] <= '0;
        ret_side_q[i] <= '0;
      end
    end else begin
      ret_valid_q   <= {ret_valid_q[0], issue};
      ret_lane_q[1] <= ret_lane_q[0];
      ret_side_q[1] <= ret_side_q[0];
      if (issue) begin
        ret_lane_q[0]      <= lane_q;
        ret_side_q[0].job  <= job_q;
        ret_side_q[0].tag  <= tag_q;
        ret_side_q[0].last <= issue_last;
        ret_side_q[0].kill <= 1'b0;
      end
    end
  end

  // The job queue marks a cancelled job one cycle before its abandon is
  // broadcast, so the status kills a beat as well, before it can be offered.
  function automatic logic kill_now(input logic kill, input logic [JobIdW-1:0] job,
                                    input logic [3:0] status, input logic [NumJobs-1:0] abandoned,
                                    input logic abandon_valid,
                                    input logic [JobIdW-1:0] abandon_job);
    return kill || abandoned[job] || (abandon_valid && (abandon_job == job)) ||
        (status == StatusCancelled);
  endfunction

  always_comb begin
    push_side = ret_side_q[1];
    push_side.kill = kill_now(
      ret_side_q[1].kill,
      ret_side_q[1].job,
      job_info_i[ret_side_q[1].job].status,
      abandoned_i,
      abandon_valid_i,
      abandon_job_i
    );
  end
  assign push      = ret_valid_q[1];

  assign head_side = side_q[rd_ptr_q];
  assign head_kill = head_side.kill || (job_info_i[head_side.job].status == StatusCancelled);
  assign pop       = full_q[rd_ptr_q] && (head_kill || tready_i);
  assign pop_last  = pop && head_side.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q   <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        side_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        side_q[i].kill <= kill_now(
            side_q[i].kill,
            side_q[i].job,
            job_info_i[side_q[i].job].status,
            abandoned_i,
            abandon_valid_i,
            abandon_job_i
        );
      end
      if (push) begin
        side_q[wr_ptr_q] <= push_side;
        full_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q         <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        full_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q         <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= rd_data_i[ret_lane_q[1]];
    end
  end

  // Credits count reads in flight and queued beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(issue) - CreditW'(pop);
    end
  end

  assign tvalid_o      = full_q[rd_ptr_q] && !head_kill;
  assign tdata_o       = data_q[rd_ptr_q];
  assign tid_o         = head_side.tag;
  assign tlast_o       = head_side.last;
  assign present_job_o = head_side.job;

  // ---------------------------------------------------------------------------
  // Finished jobs
  // ---------------------------------------------------------------------------
  always_comb begin
    done_set = '0;
    if (seek_drop || run_stop) begin
      done_set[job_q] = 1'b1;
    end
    if (pop_last) begin
      done_set[head_side.job] = 1'b1;
    end
  end

  dtq_out_done u_done (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (done_set),
      .retire_valid_i(retire_valid_i),
      .retire_job_i  (retire_job_i),
      .done_o        (done_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_HANDSHAKE(StreamHandshake, tvalid_o, tready_i, {tdata_o, tid_o, tlast_o})
  `DTQ_ASSERT_KNOWN(StreamValidKnown, tvalid_o)
  `DTQ_ASSERT(CreditInRange, 32'(credit_q) <= Depth)
  `DTQ_ASSERT(NoPushWhenFull, push |-> !full_q[wr_ptr_q])
  `DTQ_ASSERT(OfferedNotKilled, (tvalid_o && !tready_i) |=> !head_kill)
  `DTQ_COVER(StopMidJob, run_stop)
  `DTQ_COVER(KilledBeatDropped, pop && head_kill)

endmodule
