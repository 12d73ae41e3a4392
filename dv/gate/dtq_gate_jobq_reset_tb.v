// =============================================================================
// dtq_gate_jobq_reset_tb.v : job-queue netlist leaves reset with known controls
// =============================================================================

`timescale 1ns / 1ps

module dtq_gate_jobq_reset_tb;

  localparam real HalfPeriod  = 1.25;
  localparam int  ResetCycles = 16;
  localparam int  RunCycles   = 200;
  localparam int  NumControls = 24;

  reg clk   = 1'b0;
  reg rst_n = 1'b0;

  wire        desc_ready;
  wire        cancel_ready;
  wire        qp_req_valid;
  wire        blk_job_valid;
  wire        cancel_free_valid;
  wire [11:0] disp_valid;
  wire        sl_rd_en;
  wire        ring_reserve_valid;
  wire        abandon_valid;
  wire [ 5:0] lane_abandon_valid;
  wire [ 4:0] head;
  wire [ 4:0] tail;
  wire        retire_valid;
  wire        active_bank;
  wire        swap;
  wire [ 1:0] bank_busy;
  wire        cancel_done;
  wire        cancel_drop;
  wire [ 1:0] job_error;

  always #HalfPeriod clk = ~clk;

  // Design under test, idle inputs and every lane slot ready
  dtq_job_queue dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .desc_valid_i        (1'b0),
      .desc_ready_o        (desc_ready),
      .desc_i              ('0),
      .cancel_valid_i      (1'b0),
      .cancel_ready_o      (cancel_ready),
      .cancel_tag_i        ('0),
      .qp_req_valid_o      (qp_req_valid),
      .qp_req_job_o        (),
      .qp_req_desc_o       (),
      .qp_req_bank_o       (),
      .qp_early_valid_i    (1'b0),
      .qp_early_job_i      ('0),
      .qp_early_i          ('0),
      .qp_resp_valid_i     (1'b0),
      .qp_resp_job_i       ('0),
      .qp_resp_i           ('0),
      .blk_job_valid_o     (blk_job_valid),
      .blk_job_o           (),
      .blk_start_valid_i   (1'b0),
      .blk_start_job_i     ('0),
      .blk_done_valid_i    (1'b0),
      .blk_done_job_i      ('0),
      .blk_done_len_err_i  (1'b0),
      .blk_done_info_i     ('0),
      .pages_freed_valid_i (1'b0),
      .pages_freed_count_i ('0),
      .cancel_free_valid_o (cancel_free_valid),
      .cancel_free_job_o   (),
      .disp_valid_o        (disp_valid),
      .disp_ready_i        ({12{1'b1}}),
      .disp_o              (),
      .disp_reported_o     (),
      .disp_list_o         (),
      .slot_left_i         ('0),
      .sl_rd_en_o          (sl_rd_en),
      .sl_rd_bank_o        (),
      .sl_rd_id_o          (),
      .sl_rd_list_i        ('0),
      .ring_free_i         ('0),
      .ring_base_i         ('0),
      .ring_reserve_valid_o(ring_reserve_valid),
      .ring_reserve_lane_o (),
      .ring_reserve_tiles_o(),
      .abandon_valid_o     (abandon_valid),
      .abandon_job_o       (),
      .lane_abandon_valid_o(lane_abandon_valid),
      .lane_abandon_job_o  (),
      .jobs_held_i         ('0),
      .job_info_o          (),
      .head_o              (head),
      .tail_o              (tail),
      .commit_i            ('0),
      .stream_done_i       ('0),
      .retire_valid_o      (retire_valid),
      .retire_job_o        (),
      .bank_state_i        ('0),
      .slice_params_i      ('0),
      .active_bank_o       (active_bank),
      .swap_o              (swap),
      .bank_busy_o         (bank_busy),
      .cancel_done_o       (cancel_done),
      .cancel_drop_o       (cancel_drop),
      .job_error_o         (job_error)
  );

  // One entry per output, each reduced to known or not
  wire [NumControls-1:0] known = {
    ^desc_ready !== 1'bx, ^cancel_ready !== 1'bx, ^qp_req_valid !== 1'bx,
    ^blk_job_valid !== 1'bx, ^cancel_free_valid !== 1'bx, ^disp_valid !== 1'bx,
    ^sl_rd_en !== 1'bx, ^ring_reserve_valid !== 1'bx, ^abandon_valid !== 1'bx,
    lane_abandon_valid[0] !== 1'bx, lane_abandon_valid[1] !== 1'bx,
    lane_abandon_valid[2] !== 1'bx, lane_abandon_valid[3] !== 1'bx,
    lane_abandon_valid[4] !== 1'bx, lane_abandon_valid[5] !== 1'bx,
    ^head !== 1'bx, ^tail !== 1'bx, ^retire_valid !== 1'bx, ^active_bank !== 1'bx,
    ^swap !== 1'bx, ^bank_busy !== 1'bx, ^cancel_done !== 1'bx, ^cancel_drop !== 1'bx,
    ^job_error !== 1'bx
  };

  reg [8*24-1:0] names [NumControls];
  initial begin
    names[23] = "desc_ready_o";
    names[22] = "cancel_ready_o";
    names[21] = "qp_req_valid_o";
    names[20] = "blk_job_valid_o";
    names[19] = "cancel_free_valid_o";
    names[18] = "disp_valid_o";
    names[17] = "sl_rd_en_o";
    names[16] = "ring_reserve_valid_o";
    names[15] = "abandon_valid_o";
    names[14] = "lane_abandon_valid_o[0]";
    names[13] = "lane_abandon_valid_o[1]";
    names[12] = "lane_abandon_valid_o[2]";
    names[11] = "lane_abandon_valid_o[3]";
    names[10] = "lane_abandon_valid_o[4]";
    names[9]  = "lane_abandon_valid_o[5]";
    names[8]  = "head_o";
    names[7]  = "tail_o";
    names[6]  = "retire_valid_o";
    names[5]  = "active_bank_o";
    names[4]  = "swap_o";
    names[3]  = "bank_busy_o";
    names[2]  = "cancel_done_o";
    names[1]  = "cancel_drop_o";
    names[0]  = "job_error_o";
  end

  // Sample on the falling edge, from the second reset cycle on
  integer cycle = 0;
  integer errors = 0;
  reg [NumControls-1:0] reported = '0;

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle >= 2) begin
      for (int i = 0; i < NumControls; i++) begin
        if (!known[i]) begin
          errors = errors + 1;
          if (!reported[i]) begin
            reported[i] = 1'b1;
            $display("ERROR %0s is unknown in cycle %0d (%0s)", names[i], cycle,
                     rst_n ? "after reset" : "in reset");
          end
        end
      end
    end
  end

  // Reset from X, release, then idle
  initial begin
    repeat (ResetCycles) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);
    $display("NOTE desc_ready %b cancel_ready %b disp_valid %b head %0d tail %0d",
             desc_ready, cancel_ready, disp_valid, head, tail);
    if (errors == 0) begin
      $display("PASS gate_jobq_reset");
    end else begin
      $display("FAIL gate_jobq_reset (%0d unknown samples)", errors);
    end
    $finish;
  end

endmodule
