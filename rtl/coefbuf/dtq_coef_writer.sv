// =============================================================================
// dtq_coef_writer.sv : coefficient stream writer and block summary
// =============================================================================

`include "dtq_assert.svh"

module dtq_coef_writer
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Coefficient stream
    input  logic             coef_tvalid_i,
    output logic             coef_tready_o,
    input  logic [AxisW-1:0] coef_tdata_i,
    input  logic [ TagW-1:0] coef_tid_i,
    input  logic             coef_tlast_i,
    input  logic             coef_tuser_i,

    // Blocks expected, in job order
    input logic         blk_job_valid_i,
    input dtq_blk_job_t blk_job_i,

    // Cancel free
    input logic              cancel_free_valid_i,
    input logic [JobIdW-1:0] cancel_free_job_i,

    // Page list
    input  logic                              spare_valid_i,
    input  logic [      PageW-1:0]            spare_page_i,
    output logic                              take_o,
    output logic [     JobIdW-1:0]            take_job_o,
    output logic [            1:0]            take_index_o,
    output logic                              end_valid_o,
    output logic [     JobIdW-1:0]            end_job_o,
    output logic                              end_hold_o,
    output logic [            2:0]            end_credits_o,
    output logic [MaxJobPages-1:0]            end_free_o,
    output logic [MaxJobPages-1:0][PageW-1:0] end_pages_o,

    // Tile write
    output logic                     wr_valid_o,
    output logic [    CoefBankW-1:0] wr_bank_o,
    output logic [     CoefRowW-1:0] wr_row_o,
    output logic [        TileW-1:0] wr_tile_o,
    output logic [       SumSqW-1:0] wr_sumsq_o,
    output logic [JointRhoTileW-1:0] wr_rho_o,

    // Block matched, last and first tiles, and last tile written
    output logic                     blk_start_valid_o,
    output logic [       JobIdW-1:0] blk_start_job_o,
    output logic                     last_tile_valid_o,
    output logic [       JobIdW-1:0] last_tile_job_o,
    output logic [        TileW-1:0] last_tile_o,
    output logic [JointRhoTileW-1:0] last_tile_rho_o,
    output logic                     first_tile_valid_o,
    output logic [       JobIdW-1:0] first_tile_job_o,
    output logic [        TileW-1:0] first_tile_o,
    output logic [JointRhoTileW-1:0] first_tile_rho_o,
    output logic                     written_valid_o,
    output logic [       JobIdW-1:0] written_job_o,

    // Block done
    output logic                        blk_done_valid_o,
    output logic           [JobIdW-1:0] blk_done_job_o,
    output logic                        blk_done_len_err_o,
    output dtq_blk_info_t               blk_done_info_o,
    output dtq_blk_joint_t              blk_done_joint_o,

    // Events
    output logic tid_mismatch_o,
    output logic len_error_o
);

  // ---------------------------------------------------------------------------
  // Scan index table
  // ---------------------------------------------------------------------------
  typedef logic [3:0][3:0][MaxRegionCgs-1:0][CgIdxW-1:0] scan_rom_t;

  function automatic scan_rom_t build_scan_rom();
    scan_rom_t rom;
    int        width;
    int        height;
    int        scan;
    int        x;
    rom = '0;
    for (int lw = 0; lw < 4; lw++) begin
      for (int lh = 0; lh < 4; lh++) begin
        width  = 1 << lw;
        height = 1 << lh;
        scan   = 0;
        for (int d = 0; d <= width + height - 2; d++) begin
          for (int y = height - 1; y >= 0; y--) begin
            x = d - y;
            if (x >= 0 && x < width) begin
              rom[lw][lh][y*width+x] = CgIdxW'(scan);
              scan++;
            end
          end
        end
      end
    end
    return rom;
  endfunction

  localparam scan_rom_t ScanRom = build_scan_rom();

  function automatic logic [1:0] cg_log(input logic [CgPosW:0] cgs);
    case (cgs)
      4'd2:    return 2'd1;
      4'd4:    return 2'd2;
      4'd8:    return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Joint arithmetic
  // ---------------------------------------------------------------------------
  // A joint magnitude is x = |t| + floor(k / 2), at most 196,610. In modes 1
  // and 3 it is 2 (|s| + 1) for the sum s formed in stage 1, so a divider
  // takes m and e with x = 2 (m + e), which lets the absolute value of a
  // signed s fold into the product: |s| + 1 = (s ^ g) + g + 1 for its sign g.
  // floor(x / 5) is x * ceil(2^18 / 5) >> 18, exact for every x below 2^18
  // because the multiplier exceeds 2^18 / 5 by 1/5.
  localparam int unsigned JointMagW = 18;
  localparam int unsigned HalfMagW = JointMagW - 1;
  localparam int unsigned SumW = JointMagW + 1;
  localparam int unsigned DivShift = 18;
  localparam int unsigned DivProductW = JointMagW + CoefW;
  localparam logic [DivProductW-1:0] DivFiveMul2 = DivProductW'(2 * 52429);
  localparam logic [DivProductW-1:0] DivFiveMul4 = DivProductW'(4 * 52429);
  localparam int unsigned UsqW = 2 * HalfMagW;

  function automatic logic [CoefW-1:0] div_five(input logic [HalfMagW-1:0] m, input logic [1:0] e);
    logic [DivProductW-1:0] product;
    logic [DivProductW-1:0] offset;
    offset  = (e == 2'd2) ? DivFiveMul4 : (e == 2'd1) ? DivFiveMul2 : '0;
    product = DivProductW'(m) * DivFiveMul2 + offset;
    return CoefW'(product >> DivShift);
  endfunction

  // x^2 as the sum of the rows of its folded partial products, the squares
  // x_i 2^(2i) and the doubled cross products x_i x_j 2^(i+j+1) for j > i,
  // about half the bits of a multiplier's array
  function automatic logic [UsqW-1:0] square(input logic [HalfMagW-1:0] x);
    logic [UsqW-1:0] sum;
    sum = '0;
    for (int i = 0; i < HalfMagW; i++) begin
      sum = sum + (x[i] ? ((UsqW'(x >> (i + 1)) << (2 * i + 2)) | (UsqW'(1) << (2 * i))) : '0);
    end
    return sum;
  endfunction

  // With s = CSign the joint sums are rewritten as
  //   mode 1: t = 2s (b + 2sa), u = -s (2b - sa)
  //   mode 2: t = s (b + sa),   u = -s (b - sa)
  //   mode 3: t = 2 (2b + sa),  u = b - 2sa
  // so the Cb beat is held as sa and the Cr beat needs one add for each.
  function automatic logic signed [SumW-1:0] joint_sum(input dtq_joint_e joint,
                                                       input logic signed [CoefW-1:0] coef,
                                                       input logic signed [CoefW:0] held);
    logic signed [SumW-1:0] from_cr;
    logic signed [SumW-1:0] from_cb;
    from_cr = (joint == JointMode3) ? SumW'(coef) <<< 1 : SumW'(coef);
    from_cb = (joint == JointMode1) ? SumW'(held) <<< 1 : SumW'(held);
    return from_cr + from_cb;
  endfunction

  function automatic logic signed [SumW-1:0] joint_diff(input dtq_joint_e joint,
                                                        input logic signed [CoefW-1:0] coef,
                                                        input logic signed [CoefW:0] held);
    logic signed [SumW-1:0] from_cr;
    logic signed [SumW-1:0] from_cb;
    from_cr = (joint == JointMode1) ? SumW'(coef) <<< 1 : SumW'(coef);
    from_cb = (joint == JointMode3) ? SumW'(held) <<< 1 : SumW'(held);
    return from_cr - from_cb;
  endfunction

  // x mod 5 from the sum of its hexadecimal digits, since 16 mod 5 is 1.
  // The sum is below 64 and folds once more below 19.
  function automatic logic [2:0] mod_five(input logic [JointMagW-1:0] x);
    logic [5:0] digits;
    logic [4:0] folded;
    digits = 6'(x[3:0]) + 6'(x[7:4]) + 6'(x[11:8]) + 6'(x[15:12]) + 6'(x[17:16]);
    folded = 5'(digits[5:4]) + 5'(digits[3:0]);
    if (folded >= 5'd15) begin
      return 3'(folded - 5'd15);
    end else if (folded >= 5'd10) begin
      return 3'(folded - 5'd10);
    end else if (folded >= 5'd5) begin
      return 3'(folded - 5'd5);
    end
    return 3'(folded);
  endfunction

  // The term 2k rho c + rho^2 of a position is 2 r x - (2 h r + r^2) for
  // x = |t| + h, h = floor(k / 2) and r = rho sign(t). A negative r takes
  // ~(2|r| x) = -2|r| x - 1, and its offset carries the 1.
  localparam int unsigned TermW = JointMagW + 3;

  function automatic logic signed [TermW-1:0] psum_term(
      input logic [JointMagW-1:0] mag, input logic signed [JointRhoW-1:0] r, input logic mode2);
    logic signed [TermW-1:0] scaled;
    logic signed [TermW-1:0] operand;
    logic signed [TermW-1:0] offset;
    scaled = ((r == 3'sd2) || (r == -3'sd2)) ? TermW'(mag) <<< 2 : TermW'(mag) <<< 1;
    unique case (r)
      -3'sd2:  offset = TermW'(5);
      -3'sd1:  offset = mode2 ? TermW'(2) : TermW'(4);
      3'sd1:   offset = mode2 ? -TermW'(3) : -TermW'(5);
      3'sd2:   offset = -TermW'(12);
      default: offset = '0;
    endcase
    if (r == '0) begin
      operand = '0;
    end else begin
      operand = r[JointRhoW-1] ? ~scaled : scaled;
    end
    return operand + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  logic         jobs_ready;
  logic         head_valid;
  dtq_blk_job_t head;
  logic         head_pop;

  dtq_fifo #(
      .Depth(NumJobs),
      .Width($bits(dtq_blk_job_t))
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (blk_job_valid_i),
      .in_ready_o (jobs_ready),
      .in_data_i  (blk_job_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      // Occupancy is bounded by credits, so the count is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Input control
  // ---------------------------------------------------------------------------
  // A joint block carries a Cb and a Cr beat per tile, so it counts twice
  // the beats and stores a tile on each Cr beat.
  localparam int unsigned JointBeatW = BeatCountW + 1;

  dtq_coef_wr_state_e                              state_q;
  logic                                            alive_q;
  logic               [ JointBeatW-1:0]            count_q;
  logic               [            2:0]            taken_q;
  logic               [MaxJobPages-1:0][PageW-1:0] pages_q;
  logic               [    NumJobs-1:0]            pending_q;
  logic               [    NumJobs-1:0]            kill_q;

  logic               [            1:0]            head_lw;
  logic               [            1:0]            head_lh;
  logic               [            2:0]            head_log;
  logic                                            head_joint;
  logic               [ JointBeatW-1:0]            expected;
  logic               [            2:0]            need;
  logic                                            in_block;
  logic                                            cancel_head;
  logic                                            dropping;
  logic                                            start_ok;
  logic                                            mismatch;
  logic                                            close;
  logic                                            block_beat;
  logic               [ JointBeatW-1:0]            index;
  logic               [ BeatCountW-1:0]            tile;
  logic                                            cb_beat;
  logic                                            store;
  logic                                            need_page;
  logic                                            accept;
  logic                                            last_beat;
  logic                                            beat_end;
  logic                                            close_end;
  logic                                            end_valid;
  logic                                            len_err;
  logic                                            hold;
  logic               [            2:0]            taken_base;
  logic               [      PageW-1:0]            page;

  assign head_lw = cg_log(head.cgs_w);
  assign head_lh = cg_log(head.cgs_h);
  assign head_log = {1'b0, head_lw} + {1'b0, head_lh};
  assign head_joint = (head.joint != JointNone);
  assign expected = JointBeatW'(1) << (head_log + 3'(head_joint));
  assign need = (head_log <= 3'd4) ? 3'd1 : (head_log == 3'd5) ? 3'd2 : 3'd4;

  assign in_block = (state_q == WrBlock);
  assign cancel_head = cancel_free_valid_i && (cancel_free_job_i == head.job);
  assign dropping = head.drop || kill_q[head.job] || cancel_head;

  assign start_ok = !in_block && coef_tuser_i && head_valid && (coef_tid_i == head.tag);
  assign mismatch = !in_block && coef_tuser_i && head_valid && (coef_tid_i != head.tag);
  assign close = in_block && coef_tuser_i;
  assign block_beat = start_ok || (in_block && !coef_tuser_i);
  assign index = in_block ? count_q : '0;
  assign tile = head_joint ? index[JointBeatW-1:1] : index[BeatCountW-1:0];
  assign cb_beat = head_joint && !index[0];
  assign store = block_beat && !dropping && !cb_beat;
  assign need_page = store && (tile[3:0] == 4'd0);

  // A start beat waits for its job, and a beat that opens a block inside
  // another one waits for the cycle that closes the old block. The stall
  // terms are gated by TVALID so that an idle payload never reaches TREADY.
  assign coef_tready_o = alive_q && !(coef_tvalid_i && ((!in_block && coef_tuser_i && !head_valid) ||
      close || (need_page && !spare_valid_i)));
  assign accept = coef_tvalid_i && coef_tready_o;

  assign last_beat = (index + 1'b1) == expected;
  assign beat_end = accept && block_beat && (coef_tlast_i || (!dropping && last_beat));
  assign close_end = coef_tvalid_i && alive_q && close;
  assign end_valid = beat_end || close_end;
  assign len_err = !dropping && !(beat_end && coef_tlast_i && last_beat);
  assign hold = !dropping && !len_err;
  assign head_pop = end_valid;

  assign taken_base = in_block ? taken_q : 3'd0;
  assign page = need_page ? spare_page_i : pages_q[tile[5:4]];

  // Page take
  assign take_o = accept && need_page;
  assign take_job_o = head.job;
  assign take_index_o = tile[5:4];

  // Block end report
  always_comb begin
    end_pages_o = pages_q;
    if (take_o) begin
      end_pages_o[tile[5:4]] = spare_page_i;
    end
    for (int k = 0; k < MaxJobPages; k++) begin
      end_free_o[k] = end_valid && !hold && (k < 32'(taken_base) + 32'(take_o));
    end
  end

  assign end_valid_o   = end_valid;
  assign end_job_o     = head.job;
  assign end_hold_o    = hold;
  assign end_credits_o = head.drop ? 3'd0 : need;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WrSeek;
      alive_q <= 1'b0;
      count_q <= '0;
      taken_q <= '0;
      pages_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (end_valid) begin
        state_q <= WrSeek;
      end else if (accept && start_ok) begin
        state_q <= WrBlock;
      end
      if (accept && block_beat) begin
        count_q <= index + 1'b1;
        taken_q <= taken_base + 3'(take_o);
      end
      if (take_o) begin
        pages_q[tile[5:4]] <= spare_page_i;
      end
    end
  end

  // Pending and cancelled jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      kill_q    <= '0;
    end else begin
      if (blk_job_valid_i) begin
        pending_q[blk_job_i.job] <= 1'b1;
        kill_q[blk_job_i.job]    <= 1'b0;
      end
      if (cancel_free_valid_i && (pending_q[cancel_free_job_i] ||
          (blk_job_valid_i && (blk_job_i.job == cancel_free_job_i)))) begin
        kill_q[cancel_free_job_i] <= 1'b1;
      end
      if (end_valid) begin
        pending_q[head.job] <= 1'b0;
        kill_q[head.job]    <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summary pipeline
  // ---------------------------------------------------------------------------
  // A beat enters as the beat record and its tile. Stage 1 forms the
  // magnitude of each position, for a joint tile from the held Cb terms and
  // the Cr beat. Stages 1 and 2 divide, stage 3 closes the block summary
  // and forms the stored tile, stages 4 and 5 add its sum of squares.
  //
  // A joint tile needs two beats, which leaves room to share. Its dividers
  // serve half a tile per cycle: the first half is summed as its Cr beat
  // arrives and divided in stage 1, the second half in stage 2. Its
  // orthogonal terms are squared in stage 2 by the squarers of stage 3,
  // which hold its Cb beat or nothing then. Both reach stage 3 with the
  // tile, so a joint block is reported as early as any other.
  localparam int unsigned HalfCoefs = TileCoefs / 2;
  localparam int unsigned SqW = 31;
  localparam int unsigned ThrW = JointMagW + 1;
  localparam int unsigned GroupW = TermW + 2;
  localparam logic [SqW-1:0] SatSquarePos = SqW'(LevelMax * LevelMax);
  localparam logic [SqW-1:0] SatSquareNeg = SqW'((LevelMax + 1) * (LevelMax + 1));
  localparam logic [CoefW-1:0] SatCoefPos = CoefW'(LevelMax);
  localparam logic [CoefW-1:0] SatCoefNeg = {1'b1, {(CoefW - 1) {1'b0}}};

  // Joint magnitudes of the saturated positions of modes 1 and 3, and of the
  // one clipped sum of mode 2 (t = 65535), which keeps rho = 1
  localparam logic [JointMagW-1:0] SatMagPos = JointMagW'(5 * (LevelMax + 1));
  localparam logic [JointMagW-1:0] SatMagNeg = JointMagW'(5 * (LevelMax + 2));
  localparam logic [JointMagW-1:0] ClipMagMode2 = JointMagW'(2 * (LevelMax + 1));

  // Joint fields of a beat record
  typedef struct packed {
    logic       cb;
    logic       cr;
    logic       first;
    dtq_joint_e joint;
    logic       csign;
  } joint_beat_t;

  dtq_coef_beat_t                                    beat0_q;
  dtq_coef_beat_t                                    beat1_q;
  dtq_coef_beat_t                                    beat2_q;
  dtq_coef_beat_t                                    beat3_q;
  dtq_coef_beat_t                                    beat4_q;
  // Past the summary, a record carries only its write fields
  /* verilator lint_off UNUSEDSIGNAL */
  dtq_coef_beat_t                                    beat5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dtq_coef_beat_t                                    beat0_d;
  joint_beat_t                                       joint0_q;
  joint_beat_t                                       joint1_q;
  // Past the division, a joint record carries only its tile flags
  /* verilator lint_off UNUSEDSIGNAL */
  joint_beat_t                                       joint2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  joint_beat_t                                       joint0_d;

  logic           [        TileW-1:0]                data0_q;
  logic           [        TileW-1:0]                tile3_q;
  logic           [        TileW-1:0]                data4_q;
  logic           [        TileW-1:0]                data5_q;
  logic           [       CgIdxW-1:0]                raster0_q;
  logic           [              1:0]                lw0_q;
  logic           [              1:0]                lh0_q;

  logic           [    TileCoefs-1:0][      CoefW:0] held_cb_q;
  logic           [    TileCoefs-1:0][      CoefW:0] held_cb_d;
  logic           [    HalfCoefs-1:0][     SumW-1:0] early_sum_d;
  logic           [    HalfCoefs-1:0][     SumW-1:0] early_sum_q;

  logic           [    TileCoefs-1:0][JointMagW-1:0] mag1_d;
  logic           [    TileCoefs-1:0][JointMagW-1:0] mag1_q;
  logic           [    TileCoefs-1:0]                neg1_d;
  logic           [    TileCoefs-1:0]                neg1_q;
  logic           [    TileCoefs-1:0][ HalfMagW-1:0] orth1_d;
  logic           [    TileCoefs-1:0][ HalfMagW-1:0] orth1_q;
  logic           [         ThrW-1:0]                thr1_d;
  logic           [         ThrW-1:0]                thr1_q;
  logic                                              neg_only1_d;
  logic                                              neg_only1_q;

  logic           [    HalfCoefs-1:0][ HalfMagW-1:0] half_m;
  logic           [    HalfCoefs-1:0][          1:0] half_e;
  logic           [    HalfCoefs-1:0][    CoefW-1:0] half_quot;
  logic           [    HalfCoefs-1:0][    CoefW-1:0] first_quot_q;

  logic           [    TileCoefs-1:0][    CoefW-1:0] quot2_q;
  logic           [    TileCoefs-1:0]                neg2_q;
  logic           [    TileCoefs-1:0][     UsqW-1:0] usq2_q;
  logic           [              3:0]                peak2_q;
  logic                                              hit2_q;
  logic           [    TileCoefs-1:0]                over;
  logic           [              3:0]                tile_peak;
  logic                                              tile_hit;
  logic           [    TileCoefs-1:0][JointRhoW-1:0] rho2_d;
  logic           [    TileCoefs-1:0][JointRhoW-1:0] rho2_q;
  logic           [    TileCoefs-1:0]                sat2_d;
  logic           [    TileCoefs-1:0]                sat2_q;
  logic           [              3:0][   GroupW-1:0] psum2_d;
  logic           [              3:0][   GroupW-1:0] psum2_q;

  logic           [    TileCoefs-1:0]                sat3;
  logic           [    TileCoefs-1:0][    CoefW-1:0] coef3;
  logic           [    TileCoefs-1:0][ HalfMagW-1:0] square_in;
  logic           [    TileCoefs-1:0][     UsqW-1:0] square_out;
  logic           [    TileCoefs-1:0][      SqW-1:0] square3_q;
  logic           [JointRhoTileW-1:0]                rho3_q;
  logic           [              3:0][      SqW+1:0] sum4_q;
  logic           [JointRhoTileW-1:0]                rho4_q;
  logic           [       SumSqW-1:0]                sum5_q;
  logic           [JointRhoTileW-1:0]                rho5_q;

  // Beat records
  always_comb begin
    beat0_d          = '0;
    beat0_d.valid    = (accept && block_beat) || close_end;
    beat0_d.store    = accept && store;
    beat0_d.start    = accept && start_ok;
    beat0_d.stop     = end_valid;
    beat0_d.len_err  = len_err;
    beat0_d.hold     = hold;
    beat0_d.job      = head.job;
    beat0_d.zero_thr = head.zero_thr;
    beat0_d.bank     = tile[1:0] ^ page[1:0];
    beat0_d.row      = {page, tile[3:2]};
  end

  always_comb begin
    joint0_d       = '0;
    joint0_d.cb    = accept && block_beat && cb_beat && !dropping;
    joint0_d.cr    = accept && store && head_joint;
    joint0_d.first = accept && store && (tile == '0);
    joint0_d.joint = head.joint;
    joint0_d.csign = head.csign;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat0_q  <= '0;
      beat1_q  <= '0;
      beat2_q  <= '0;
      beat3_q  <= '0;
      beat4_q  <= '0;
      beat5_q  <= '0;
      joint0_q <= '0;
      joint1_q <= '0;
      joint2_q <= '0;
    end else begin
      beat0_q         <= beat0_d;
      beat1_q         <= beat0_q;
      beat1_q.cg_scan <= ScanRom[lw0_q][lh0_q][raster0_q];
      beat2_q         <= beat1_q;
      beat3_q         <= beat2_q;
      beat4_q         <= beat3_q;
      beat5_q         <= beat4_q;
      joint0_q        <= joint0_d;
      joint1_q        <= joint0_q;
      joint2_q        <= joint1_q;
    end
  end

  // Stage 0: the Cb beat is held as sa, and the first half of a joint tile
  // is summed as its Cr beat arrives
  always_comb begin
    for (int i = 0; i < TileCoefs; i++) begin
      logic signed [CoefW-1:0] coef;
      coef         = $signed(coef_tdata_i[CoefW*i+:CoefW]);
      held_cb_d[i] = head.csign ? -(CoefW + 1)'(coef) : (CoefW + 1)'(coef);
    end
    for (int i = 0; i < HalfCoefs; i++) begin
      logic signed [CoefW-1:0] coef;
      coef           = $signed(coef_tdata_i[CoefW*i+:CoefW]);
      early_sum_d[i] = joint_sum(head.joint, coef, $signed(held_cb_q[i]));
    end
  end

  // Stage 1: magnitudes, the first half of a joint tile from its sums
  always_comb begin
    for (int i = 0; i < TileCoefs; i++) begin
      logic signed [    CoefW-1:0] coef;
      logic signed [     SumW-1:0] sum;
      logic        [JointMagW-1:0] sum_mag;
      logic        [JointMagW-1:0] near;

      coef = $signed(data0_q[CoefW*i+:CoefW]);
      if (i < HalfCoefs) begin
        sum = $signed(early_sum_q[i]);
      end else begin
        sum = joint_sum(joint0_q.joint, coef, $signed(held_cb_q[i]));
      end
      sum_mag = JointMagW'(sum[SumW-1] ? -sum : sum);
      near    = sum_mag + 1'b1;

      if (joint0_q.joint == JointNone) begin
        mag1_d[i] = JointMagW'(coef[CoefW-1] ? -(CoefW + 1)'(coef) : (CoefW + 1)'(coef));
      end else if (joint0_q.joint == JointMode2) begin
        mag1_d[i] = near;
      end else begin
        mag1_d[i] = near << 1;
      end
      if (joint0_q.joint == JointNone) begin
        neg1_d[i] = coef[CoefW-1];
      end else begin
        neg1_d[i] = sum[SumW-1] ^ (joint0_q.csign && (joint0_q.joint != JointMode3));
      end
    end
    for (int i = 0; i < TileCoefs; i++) begin
      logic signed [CoefW-1:0] coef;
      logic signed [ SumW-1:0] diff;
      coef       = $signed(data0_q[CoefW*i+:CoefW]);
      diff       = joint_diff(joint0_q.joint, coef, $signed(held_cb_q[i]));
      orth1_d[i] = HalfMagW'(diff[SumW-1] ? -diff : diff);
    end
  end

  // A joint threshold z moves onto x = |t| + floor(k / 2), where
  // floor(x / k) >= z holds exactly when x >= k z. A z of 32,768 is met
  // only by a negative joint coefficient, and a higher one by none.
  always_comb begin
    thr1_d      = ThrW'(beat0_q.zero_thr);
    neg_only1_d = 1'b0;
    if (joint0_q.joint != JointNone) begin
      if (beat0_q.zero_thr > CoefW'(LevelMax + 1)) begin
        thr1_d = '1;
      end else if (joint0_q.joint == JointMode2) begin
        thr1_d = ThrW'(beat0_q.zero_thr) << 1;
      end else begin
        thr1_d = (ThrW'(beat0_q.zero_thr) << 2) + ThrW'(beat0_q.zero_thr);
      end
      neg_only1_d = (beat0_q.zero_thr == CoefW'(LevelMax + 1));
    end
  end

  // Shared dividers: the first half of a tile in stage 1, the second half
  // in stage 2. Cr beats are at least two cycles apart, so the two never
  // meet.
  always_comb begin
    for (int i = 0; i < HalfCoefs; i++) begin
      logic signed [SumW-1:0] sum;
      sum = $signed(early_sum_q[i]);
      if (joint0_q.cr) begin
        half_m[i] = HalfMagW'(sum ^ {SumW{sum[SumW-1]}});
        half_e[i] = sum[SumW-1] ? 2'd2 : 2'd1;
      end else begin
        half_m[i] = mag1_q[HalfCoefs+i][JointMagW-1:1];
        half_e[i] = 2'd0;
      end
      half_quot[i] = div_five(half_m[i], half_e[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (joint0_q.cr) begin
      first_quot_q <= half_quot;
    end
  end

  // Shared squarers: the orthogonal terms of a joint tile in its stage 2,
  // when stage 3 holds its Cb beat or nothing, and the stored tile in
  // stage 3 otherwise
  always_comb begin
    for (int i = 0; i < TileCoefs; i++) begin
      square_in[i]  = joint1_q.cr ? orth1_q[i] : HalfMagW'(quot2_q[i]);
      square_out[i] = square(square_in[i]);
    end
  end

  // Stage 2: threshold, peak, remainders and the tile's P terms. The peak
  // is the position of the largest magnitude, whose quotient is the tile's
  // largest.
  always_comb begin
    logic [7:0][JointMagW-1:0] max_a;
    logic [3:0][JointMagW-1:0] max_b;
    logic [1:0][JointMagW-1:0] max_c;
    logic [7:0][          0:0] idx_a;
    logic [3:0][          1:0] idx_b;
    logic [1:0][          2:0] idx_c;
    for (int i = 0; i < TileCoefs; i++) begin
      over[i] = (ThrW'(mag1_q[i]) >= thr1_q) && (!neg_only1_q || neg1_q[i]);
    end
    for (int i = 0; i < 8; i++) begin
      idx_a[i] = (mag1_q[2*i+1] > mag1_q[2*i]);
      max_a[i] = idx_a[i][0] ? mag1_q[2*i+1] : mag1_q[2*i];
    end
    for (int i = 0; i < 4; i++) begin
      idx_b[i] = (max_a[2*i+1] > max_a[2*i]) ? {1'b1, idx_a[2*i+1]} : {1'b0, idx_a[2*i]};
      max_b[i] = idx_b[i][1] ? max_a[2*i+1] : max_a[2*i];
    end
    for (int i = 0; i < 2; i++) begin
      idx_c[i] = (max_b[2*i+1] > max_b[2*i]) ? {1'b1, idx_b[2*i+1]} : {1'b0, idx_b[2*i]};
      max_c[i] = idx_c[i][2] ? max_b[2*i+1] : max_b[2*i];
    end
    tile_peak = (max_c[1] > max_c[0]) ? {1'b1, idx_c[1]} : {1'b0, idx_c[0]};
    tile_hit  = |over;
  end

  // rho = sign(t) r with r = (x mod k) - floor(k / 2). A saturated position
  // of modes 1 and 3 keeps rho = 0, and the clipped mode 2 sum keeps 1.
  always_comb begin
    logic signed [TileCoefs-1:0][TermW-1:0] term;
    for (int i = 0; i < TileCoefs; i++) begin
      logic                        mode2;
      logic        [          2:0] rem;
      logic signed [JointRhoW-1:0] r;
      logic                        clip;
      mode2     = (joint1_q.joint == JointMode2);
      rem       = mode2 ? {2'b00, mag1_q[i][0]} : mod_five(mag1_q[i]);
      r         = mode2 ? (rem[0] ? 3'sd0 : -3'sd1) : JointRhoW'($signed({1'b0, rem}) - 4'sd2);
      clip      = mode2 && !neg1_q[i] && (mag1_q[i] == ClipMagMode2);
      sat2_d[i] = !mode2 && (mag1_q[i] >= (neg1_q[i] ? SatMagNeg : SatMagPos));
      if (!joint1_q.cr || sat2_d[i]) begin
        r = '0;
      end else if (clip) begin
        r = 3'sd1;
      end
      rho2_d[i] = neg1_q[i] ? -r : r;
      term[i]   = psum_term(mag1_q[i], r, mode2);
    end
    for (int g = 0; g < 4; g++) begin
      psum2_d[g] = GroupW'($signed(term[4*g])) + GroupW'($signed(term[4*g+1])) +
          GroupW'($signed(term[4*g+2])) + GroupW'($signed(term[4*g+3]));
    end
  end

  always_ff @(posedge clk_i) begin
    data0_q   <= coef_tdata_i;
    raster0_q <= tile[CgIdxW-1:0];
    lw0_q     <= head_lw;
    lh0_q     <= head_lh;

    if (joint0_d.cb) begin
      held_cb_q <= held_cb_d;
    end
    if (joint0_d.cr) begin
      early_sum_q <= early_sum_d;
    end
    mag1_q      <= mag1_d;
    neg1_q      <= neg1_d;
    orth1_q     <= orth1_d;
    thr1_q      <= thr1_d;
    neg_only1_q <= neg_only1_d;

    for (int i = 0; i < TileCoefs; i++) begin
      case (joint1_q.joint)
        JointNone: quot2_q[i] <= CoefW'(mag1_q[i]);
        JointMode2: quot2_q[i] <= CoefW'(mag1_q[i] >> 1);
        default: quot2_q[i] <= (i < HalfCoefs) ? first_quot_q[i%HalfCoefs] : half_quot[i%HalfCoefs];
      endcase
      usq2_q[i] <= joint1_q.cr ? square_out[i] : '0;
    end
    neg2_q  <= neg1_q;
    peak2_q <= tile_peak;
    hit2_q  <= tile_hit;
    rho2_q  <= rho2_d;
    sat2_q  <= sat2_d;
    psum2_q <= psum2_d;

    tile3_q <= coef3;
    rho3_q  <= rho2_q;
    for (int i = 0; i < TileCoefs; i++) begin
      square3_q[i] <= sat3[i] ? (neg2_q[i] ? SatSquareNeg : SatSquarePos) : square_out[i][SqW-1:0];
    end
    for (int i = 0; i < 4; i++) begin
      sum4_q[i] <= (SqW + 2)'(square3_q[4*i]) + (SqW + 2)'(square3_q[4*i+1]) +
          (SqW + 2)'(square3_q[4*i+2]) + (SqW + 2)'(square3_q[4*i+3]);
    end
    sum5_q  <= SumSqW'(sum4_q[0]) + SumSqW'(sum4_q[1]) + SumSqW'(sum4_q[2]) + SumSqW'(sum4_q[3]);
    data4_q <= tile3_q;
    data5_q <= data4_q;
    rho4_q  <= rho3_q;
    rho5_q  <= rho4_q;
  end

  // Stage 3: the stored coefficient from its magnitude and sign, a joint one
  // rounded and saturated
  always_comb begin
    for (int i = 0; i < TileCoefs; i++) begin
      sat3[i] = joint2_q.cr && quot2_q[i][CoefW-1] && (!neg2_q[i] || (quot2_q[i][CoefW-2:0] != '0));
      if (sat3[i]) begin
        coef3[i] = neg2_q[i] ? SatCoefNeg : SatCoefPos;
      end else begin
        coef3[i] = neg2_q[i] ? -quot2_q[i] : quot2_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile write and block summary
  // ---------------------------------------------------------------------------
  assign wr_valid_o = beat5_q.valid && beat5_q.store;
  assign wr_bank_o  = beat5_q.bank;
  assign wr_row_o   = beat5_q.row;
  assign wr_tile_o  = data5_q;
  assign wr_sumsq_o = sum5_q;
  assign wr_rho_o   = rho5_q;

  logic        [ CoefW-1:0] max_q;
  logic                     any_q;
  logic        [CgIdxW-1:0] last_q;
  logic                     sat_q;
  logic        [ OrthW-1:0] orth_q;
  logic signed [ PSumW-1:0] psum_q;
  logic        [ CoefW-1:0] base_max;
  logic                     base_any;
  logic        [CgIdxW-1:0] base_last;
  logic                     base_sat;
  logic        [ OrthW-1:0] base_orth;
  logic signed [ PSumW-1:0] base_psum;
  logic        [ CoefW-1:0] tile_max;
  logic                     store_hit;
  logic        [ CoefW-1:0] new_max;
  logic                     new_any;
  logic        [CgIdxW-1:0] new_last;
  logic                     new_sat;
  logic        [ OrthW-1:0] new_orth;
  logic signed [ PSumW-1:0] new_psum;

  // Every total restarts on the first beat of a block, which for a joint
  // block is a Cb beat and adds nothing
  assign base_max = beat2_q.start ? '0 : max_q;
  assign base_any = beat2_q.start ? 1'b0 : any_q;
  assign base_last = beat2_q.start ? '0 : last_q;
  assign base_sat = beat2_q.start ? 1'b0 : sat_q;
  assign base_orth = beat2_q.start ? '0 : orth_q;
  assign base_psum = beat2_q.start ? '0 : psum_q;
  assign tile_max = quot2_q[peak2_q];
  assign store_hit = beat2_q.store && hit2_q;
  assign new_any = base_any || store_hit;
  assign new_last  = (store_hit && (!base_any || (beat2_q.cg_scan > base_last))) ?
      beat2_q.cg_scan : base_last;
  assign new_max = (beat2_q.store && (tile_max > base_max)) ? tile_max : base_max;

  // Only modes 1 and 3 saturate. The clipped mode 2 sum is exact with its rho.
  assign new_sat = base_sat || ((joint2_q.joint != JointMode2) && (|sat3));

  always_comb begin
    new_orth = base_orth;
    for (int i = 0; i < TileCoefs; i++) begin
      new_orth = new_orth + OrthW'(usq2_q[i]);
    end
    new_psum = base_psum;
    for (int g = 0; g < 4; g++) begin
      new_psum = new_psum + PSumW'($signed(psum2_q[g]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q              <= '0;
      any_q              <= 1'b0;
      last_q             <= '0;
      sat_q              <= 1'b0;
      orth_q             <= '0;
      psum_q             <= '0;
      blk_done_valid_o   <= 1'b0;
      blk_done_job_o     <= '0;
      blk_done_len_err_o <= 1'b0;
      blk_done_info_o    <= '0;
      blk_done_joint_o   <= '0;
      tid_mismatch_o     <= 1'b0;
      len_error_o        <= 1'b0;
    end else begin
      if (beat2_q.valid) begin
        max_q  <= new_max;
        any_q  <= new_any;
        last_q <= new_last;
        sat_q  <= new_sat;
        orth_q <= new_orth;
        psum_q <= new_psum;
      end
      blk_done_valid_o   <= beat2_q.valid && beat2_q.stop;
      blk_done_job_o     <= beat2_q.job;
      blk_done_len_err_o <= beat2_q.len_err;
      blk_done_info_o    <= '0;
      blk_done_joint_o   <= '0;
      if (beat2_q.hold) begin
        blk_done_info_o.max_mag <= new_max[CoefW-1] ? MagW'(LevelMax) : new_max[MagW-1:0];
        blk_done_info_o.any_sig <= new_any;
        blk_done_info_o.last_cg <= new_last;
        blk_done_joint_o.sat    <= new_sat;
        blk_done_joint_o.orth   <= new_orth;
        blk_done_joint_o.psum   <= new_psum;
      end
      tid_mismatch_o <= accept && mismatch;
      len_error_o    <= end_valid && len_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Block start, last tile and write completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_start_valid_o <= 1'b0;
      blk_start_job_o   <= '0;
    end else begin
      blk_start_valid_o <= accept && start_ok;
      blk_start_job_o   <= head.job;
    end
  end

  // The last beat of a whole block is the top tile in scan order. Both held
  // tiles leave from stage 4, where the joint tile is first complete, so that
  // they always belong to the latest whole block.
  assign last_tile_valid_o = beat3_q.valid && beat3_q.stop && beat3_q.hold && beat3_q.store;
  assign last_tile_job_o   = beat3_q.job;
  assign last_tile_o       = tile3_q;
  assign last_tile_rho_o   = rho3_q;

  // The first stored tile is CG 0, where a forward walk begins. It is kept
  // here and offered with the top tile when its block ends whole.
  logic [        TileW-1:0] first_tile_q;
  logic [JointRhoTileW-1:0] first_rho_q;

  always_ff @(posedge clk_i) begin
    if (joint2_q.first) begin
      first_tile_q <= coef3;
      first_rho_q  <= rho2_q;
    end
  end

  assign first_tile_valid_o = last_tile_valid_o;
  assign first_tile_job_o   = beat3_q.job;
  assign first_tile_o       = first_tile_q;
  assign first_tile_rho_o   = first_rho_q;

  assign written_valid_o    = beat5_q.valid && beat5_q.stop;
  assign written_job_o      = beat5_q.job;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT(JobQueueNeverFull, blk_job_valid_i |-> jobs_ready)
  `DTQ_ASSERT(PageAvailable, coef_tvalid_i && need_page |-> spare_valid_i)
  `DTQ_ASSERT(EndHasJob, end_valid |-> head_valid)
  `DTQ_ASSERT(BlockHasJob, in_block |-> head_valid)
  `DTQ_ASSERT(CountInRange, in_block && !dropping |-> count_q < expected)
  `DTQ_ASSERT(HoldTookAllPages, end_valid && hold |-> (32'(taken_base) + 32'(take_o)) == 32'(need))
  `DTQ_ASSERT(NoReadyInFirstCycle, $rose(alive_q) |-> !$past(coef_tready_o))
  `DTQ_ASSERT_KNOWN(ReadyKnown, coef_tready_o)
  `DTQ_ASSERT_KNOWN(DoneKnown, blk_done_valid_o)
  `DTQ_ASSERT(CbBeatNotStored, joint0_q.cb |-> !beat0_q.store)
  `DTQ_ASSERT(JointBlockEven, end_valid && head_joint && !dropping && !len_err |-> index[0])
  `DTQ_ASSERT(JointTileHasMode, joint1_q.cr |-> joint1_q.joint != JointNone)
  `DTQ_ASSERT(HalvesNeverMeet, !(joint0_q.cr && joint1_q.cr))
  `DTQ_ASSERT(SquarersFree, joint1_q.cr |-> !beat2_q.store)
  `DTQ_ASSERT(SatFromMagnitude, joint2_q.cr && (joint2_q.joint != JointMode2) |-> sat3 == sat2_q)
  `DTQ_ASSERT(OrdinaryRhoZero, beat2_q.valid && !joint2_q.cr |-> rho2_q == '0)

`ifndef SYNTHESIS
  // A Cr beat pairs with the Cb beat of its own tile. The Cb terms are
  // overwritten by the first beat of every joint block, so nothing of an
  // earlier block can pair.
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (beat0_q.valid && beat0_q.stop) begin
      held_q <= 1'b0;
    end else if (joint0_q.cb) begin
      held_q <= 1'b1;
    end else if (joint0_q.cr) begin
      held_q <= 1'b0;
    end
  end

  `DTQ_ASSERT(CrBeatHasCb, joint0_q.cr |-> held_q)
`endif

  `DTQ_COVER(TidMismatch, accept && mismatch)
  `DTQ_COVER(CloseByStart, close_end)
  `DTQ_COVER(ShortBlock, beat_end && coef_tlast_i && !last_beat && !dropping)
  `DTQ_COVER(LongBlock, beat_end && !coef_tlast_i)
  `DTQ_COVER(CancelInBlock, in_block && cancel_head && !head.drop)
  `DTQ_COVER(JointEndOnCb, end_valid && head_joint && !dropping && cb_beat && accept)
  `DTQ_COVER(JointSaturated, joint2_q.cr && (|sat3) && (joint2_q.joint != JointMode2))
  `DTQ_COVER(JointMode2Clipped, joint2_q.cr && (|sat3) && (joint2_q.joint == JointMode2))

endmodule
