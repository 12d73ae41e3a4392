// =============================================================================
// dtq_pkg.sv : shared types, widths and constants
// =============================================================================

// Each build uses a subset of the shared constants
/* verilator lint_off UNUSEDPARAM */
package dtq_pkg;

  // ---------------------------------------------------------------------------
  // Block sizes
  // ---------------------------------------------------------------------------
  // A reduced lane count is only for synthesis runs that do not fit the full size
  // verilog_format: off
`ifdef DTQ_NUM_LANES
  localparam int unsigned NumLanes       = `DTQ_NUM_LANES;
`else
  localparam int unsigned NumLanes       = 6;
`endif
  localparam int unsigned NumSlots       = 2;
  localparam int unsigned NumLaneSlots   = NumLanes * NumSlots;
  localparam int unsigned LaneW          = 3;
  // Reduced job, page and survivor-page counts are only for proofs at small sizes
`ifdef DTQ_NUM_JOBS
  localparam int unsigned NumJobs        = `DTQ_NUM_JOBS;
`else
  localparam int unsigned NumJobs        = 32;
`endif
  localparam int unsigned JobIdW         = $clog2(NumJobs);
  localparam int unsigned TagW           = 8;
  localparam int unsigned SetIdW         = 4;
  localparam int unsigned NumBanks       = 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Coefficients and tiles
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CoefW          = 16;
  localparam int unsigned MagW           = 15;
  localparam int unsigned TileCoefs      = 16;
  localparam int unsigned TileW          = CoefW * TileCoefs;
  localparam int unsigned WeightW        = 8;
  localparam int unsigned SumSqW         = 35;
  localparam int unsigned MaxRegionCgs   = 64;
  localparam int unsigned CgIdxW         = 6;
  localparam int unsigned ScanPosW       = 10;
  localparam int unsigned PosW           = 5;
  localparam int unsigned CgPosW         = 3;
  localparam int unsigned CgCoordW       = 2;
  localparam int unsigned CgCoefIdxW     = 4;
  localparam int unsigned LevelMax       = 32767;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Coefficient buffer
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef DTQ_NUM_PAGES
  localparam int unsigned NumPages       = `DTQ_NUM_PAGES;
`else
  localparam int unsigned NumPages       = 64;
`endif
  localparam int unsigned PageW          = $clog2(NumPages);
  localparam int unsigned PageTiles      = 16;
  localparam int unsigned MaxJobPages    = 4;
  localparam int unsigned PageCountW     = 7;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Result rings
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned RingTiles      = 256;
  localparam int unsigned RingAddrW      = 8;
  localparam int unsigned RingCountW     = 9;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Costs and metrics
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CostW          = 48;
  localparam int unsigned RateW          = 16;
  localparam int unsigned RateFracW      = 8;
  localparam int unsigned RateTotalW     = 32;
  localparam int unsigned DistW          = 48;
  localparam int unsigned LambdaW        = 48;
  localparam int unsigned LambdaFracW    = 16;
  localparam int unsigned JW             = 64;
  localparam int unsigned JFracW         = 8;
  localparam int unsigned CountW         = 11;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stream and bus widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned AxisW          = 256;
  localparam int unsigned ApbAddrW       = 12;
  localparam int unsigned ApbDataW       = 32;
  localparam int unsigned AxiAddrW       = 40;
  localparam int unsigned AxiDataW       = 128;
  localparam int unsigned AxiIdW         = 4;
  localparam int unsigned AxiLenW        = 8;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Diagonal scan inside a CG
  // ---------------------------------------------------------------------------
  // By scan index: x, y and raster index 4 * y + x
  localparam logic [CgCoordW-1:0] CgScanX[TileCoefs] = '{
      2'd0,
      2'd0,
      2'd1,
      2'd0,
      2'd1,
      2'd2,
      2'd0,
      2'd1,
      2'd2,
      2'd3,
      2'd1,
      2'd2,
      2'd3,
      2'd2,
      2'd3,
      2'd3
  };
  localparam logic [CgCoordW-1:0] CgScanY[TileCoefs] = '{
      2'd0,
      2'd1,
      2'd0,
      2'd2,
      2'd1,
      2'd0,
      2'd3,
      2'd2,
      2'd1,
      2'd0,
      2'd3,
      2'd2,
      2'd1,
      2'd3,
      2'd2,
      2'd3
  };
  localparam logic [CgCoefIdxW-1:0] CgScanRaster[TileCoefs] = '{
      4'd0,
      4'd4,
      4'd1,
      4'd8,
      4'd5,
      4'd2,
      4'd12,
      4'd9,
      4'd6,
      4'd3,
      4'd13,
      4'd10,
      4'd7,
      4'd14,
      4'd11,
      4'd15
  };

  // By raster index: scan index
  localparam logic [CgCoefIdxW-1:0] CgRasterScan[TileCoefs] = '{
      4'd0,
      4'd2,
      4'd5,
      4'd9,
      4'd1,
      4'd4,
      4'd8,
      4'd12,
      4'd3,
      4'd7,
      4'd11,
      4'd14,
      4'd6,
      4'd10,
      4'd13,
      4'd15
  };

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CompY    = 2'd0,
    CompCb   = 2'd1,
    CompCr   = 2'd2,
    CompRsvd = 2'd3
  } dtq_comp_e;

  typedef enum logic [2:0] {
    MethodDz   = 3'd0,
    MethodRdoq = 3'd1,
    MethodSdh  = 3'd2,
    MethodDq   = 3'd3
  } dtq_method_e;

  typedef enum logic [3:0] {
    StatusOk         = 4'd0,
    StatusCancelled  = 4'd1,
    StatusSizeError  = 4'd2,
    StatusQpError    = 4'd3,
    StatusFieldError = 4'd4,
    StatusDupTag     = 4'd5,
    StatusTableError = 4'd6,
    StatusLenError   = 4'd7
  } dtq_status_e;

  // Jobs that take an error status in one cycle, at most one admitted and one
  // on a length error
  localparam int unsigned JobErrorCountW = 2;

  // Joint Cb-Cr mode, numbered as the standard's TuCResMode
  typedef enum logic [1:0] {
    JointNone  = 2'd0,
    JointMode1 = 2'd1,
    JointMode2 = 2'd2,
    JointMode3 = 2'd3
  } dtq_joint_e;

  // Flat scaling list id (no list applied)
  localparam logic [4:0] ScalingFlat = 5'd31;
  localparam int unsigned NumScalingLists = 28;

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              csign;
    logic [1:0]        joint;
    logic [SetIdW-1:0] table_set;
    logic              slice_start;
    logic [2:0]        method;
    logic [4:0]        scaling_id;
    logic              ts;
    logic              intra;
    logic signed [6:0] qp;
    logic [1:0]        comp;
    logic [2:0]        log2h;
    logic [2:0]        log2w;
    logic [TagW-1:0]   tag;
  } dtq_desc_t;

  localparam int unsigned DescW = $bits(dtq_desc_t);

  // ---------------------------------------------------------------------------
  // Job header: what every unit may read about a job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagW-1:0] tag;
    dtq_method_e     method;
    dtq_comp_e       comp;
    logic            ts;
    logic            intra;
    logic [2:0]      log2w;
    logic [2:0]      log2h;
    logic [CgPosW:0] cgs_w;
    logic [CgPosW:0] cgs_h;
    logic [4:0]      scaling_id;
    logic            bank;
    dtq_joint_e      joint;
    logic            csign;
  } dtq_job_hdr_t;

  // Flags the lane derives from a job header (dtq_job_flags)
  typedef struct packed {
    logic chroma;
    logic sdh;
    logic dq;
  } dtq_job_flags_t;

  // ---------------------------------------------------------------------------
  // Quantizer parameters of a job, filled by the QP and scaling unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]         bit_depth;
    logic [6:0]         qp_prime;
    logic               dq;
    logic [3:0]         shift_p;
    logic [2:0]         rem_m;
    logic               gamma;
    logic [3:0]         bd_shift;
    logic [8:0]         dz_offset;
    logic [CoefW-1:0]   zero_thr;
    logic [LambdaW-1:0] lambda;
    logic [15:0]        inv_lambda_mant;
    logic signed [7:0]  inv_lambda_exp;
    logic [15:0]        dist_scale_mant;
    logic signed [7:0]  dist_scale_exp;
  } dtq_qparam_t;

  typedef struct packed {
    dtq_job_hdr_t hdr;
    dtq_qparam_t  q;
  } dtq_job_t;

  // Fields of the parameters that a block announcement takes, answered early
  typedef struct packed {
    logic [CoefW-1:0] zero_thr;
    dtq_joint_e       joint;
    logic             csign;
  } dtq_qp_early_t;

  // ---------------------------------------------------------------------------
  // Block summary from the coefficient writer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MagW-1:0]   max_mag;
    logic              any_sig;
    logic [CgIdxW-1:0] last_cg;
  } dtq_blk_info_t;

  // Joint remainder rho = t - k c per position, and the exact joint value in
  // fixed point, |x| * 2^XFracW
  // verilog_format: off
  localparam int unsigned OrthW          = 44;
  localparam int unsigned JointRhoW           = 3;
  localparam int unsigned JointRhoTileW       = JointRhoW * TileCoefs;
  localparam int unsigned XFracW         = 6;
  localparam int unsigned XMagW          = 22;
  localparam int unsigned PSumW          = 32;
  localparam int unsigned QSumW          = 28;
  // verilog_format: on

  // Joint block totals: saturation flag, the sum of the orthogonal numerators
  // and the sum of 2k rho c + rho^2 over the coded region
  typedef struct packed {
    logic                    sat;
    logic [OrthW-1:0]        orth;
    logic signed [PSumW-1:0] psum;
  } dtq_blk_joint_t;

  // ---------------------------------------------------------------------------
  // Dispatch record to a lane slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]    job;
    dtq_job_t             params;
    dtq_blk_info_t        info;
    logic [RingAddrW-1:0] ring_base;
  } dtq_dispatch_t;

  // ---------------------------------------------------------------------------
  // Read request from a lane to its CG reader
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              slot;
    logic [JobIdW-1:0] job;
    dtq_job_hdr_t      hdr;
    dtq_blk_info_t     info;
  } dtq_rd_req_t;

  // ---------------------------------------------------------------------------
  // Scaling list of a job, sent beside its dispatch record
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned ListSide    = 8;
  localparam int unsigned ListEntries = ListSide * ListSide;
  // verilog_format: on

  // Entry 8 * row + column; a 2x2 or 4x4 matrix fills the top left corner
  typedef struct packed {
    logic [WeightW-1:0]                  dc;
    logic [ListEntries-1:0][WeightW-1:0] weight;
  } dtq_scaling_list_t;

  // ---------------------------------------------------------------------------
  // Block expected by the coefficient writer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0] job;
    logic [TagW-1:0]   tag;
    logic [CgPosW:0]   cgs_w;
    logic [CgPosW:0]   cgs_h;
    logic [CoefW-1:0]  zero_thr;
    dtq_joint_e        joint;
    logic              csign;
    logic              drop;
  } dtq_blk_job_t;

  // ---------------------------------------------------------------------------
  // Per-job view exported by the job queue to the output unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [TagW-1:0]      tag;
    logic [3:0]           status;
    logic                 dispatched;
    logic [LaneW-1:0]     lane;
    logic [RingAddrW-1:0] ring_base;
    logic [CgPosW:0]      cgs_w;
    logic [CgPosW:0]      cgs_h;
    dtq_joint_e           joint;
  } dtq_job_out_t;

  // ---------------------------------------------------------------------------
  // CG tile from a reader to its lane, in processing order
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]                   job;
    logic [CgIdxW-1:0]                   cg_scan;
    logic [CgPosW-1:0]                   cg_x;
    logic [CgPosW-1:0]                   cg_y;
    logic                                first;
    logic                                last;
    logic [SumSqW+CgIdxW-1:0]            skipped_sumsq;
    logic [TileCoefs-1:0][CoefW-1:0]     coef;
    logic [TileCoefs-1:0][JointRhoW-1:0] rho;
  } dtq_tile_t;

  // ---------------------------------------------------------------------------
  // Candidates of one coefficient, from the candidate generator to the loop
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned QErrW      = 16;
  localparam int unsigned CostPointW = 5;
  localparam int unsigned RateShiftW = CostPointW + 1;
  localparam int unsigned SetupSteps = 1;
  // verilog_format: on

  // Block set-up of the candidate generator, rate estimator and loop, carried
  // in band by the set-up records and held per slot and block parity
  typedef struct packed {
    logic [JobIdW-1:0]            job;
    logic                         bank;
    logic                         chroma;
    logic                         ts;
    logic                         sdh;
    logic                         dq;
    logic [2:0]                   log2w;
    logic [2:0]                   log2h;
    logic [CgPosW:0]              cgs_w;
    logic [CgPosW:0]              cgs_h;
    logic signed [RateShiftW-1:0] rate_shift;
  } dtq_lane_cfg_t;

  // A set-up record (setup set) takes one issue turn per step and carries no
  // coefficient. Every record names its slot and block parity.
  typedef struct packed {
    logic                        slot;
    logic                        parity;
    logic [JobIdW-1:0]           job;
    logic                        setup;
    logic [1:0]                  setup_step;
    logic [ScanPosW-1:0]         scan_pos;
    logic [PosW-1:0]             pos_x;
    logic [PosW-1:0]             pos_y;
    logic                        blk_first;
    logic                        cg_first;
    logic                        cg_last;
    logic                        blk_last;
    logic signed [CoefW-1:0]     coef;
    logic signed [JointRhoW-1:0] rho;
  } dtq_cand_in_t;

  typedef struct packed {
    logic                    valid;
    logic [MagW-1:0]         level;
    logic [CostW-1:0]        cost;
    logic signed [QErrW-1:0] qerr;
  } dtq_cand_t;

  typedef struct packed {
    logic                        slot;
    logic                        parity;
    logic [JobIdW-1:0]           job;
    logic                        setup;
    logic [1:0]                  setup_step;
    dtq_lane_cfg_t               cfg;
    logic [ScanPosW-1:0]         scan_pos;
    logic [PosW-1:0]             pos_x;
    logic [PosW-1:0]             pos_y;
    logic                        blk_first;
    logic                        cg_first;
    logic                        cg_last;
    logic                        blk_last;
    logic signed [CoefW-1:0]     coef;
    logic signed [JointRhoW-1:0] rho;
    logic [WeightW-1:0]          weight;
    dtq_cand_t [1:0][1:0]        cand;
    logic [CostW-1:0]            dist_zero;
    logic signed [QErrW-1:0]     qerr_zero;
    logic                        zero_ok;
  } dtq_cand_rec_t;

  // ---------------------------------------------------------------------------
  // Decided levels from traceback to group decision, eight per beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [CoefW-1:0]     coef;
    logic signed [JointRhoW-1:0] rho;
    logic [WeightW-1:0]          weight;
    logic signed [CoefW-1:0]     level;
    logic [1:0]                  state;
    logic signed [RateW-1:0]     rate_up;
    logic signed [RateW-1:0]     rate_down;
    logic signed [QErrW-1:0]     qerr;
  } dtq_decided_t;

  // verilog_format: off
  localparam int unsigned TbBeatItems = 8;
  localparam int unsigned TbCgBeats   = TileCoefs / TbBeatItems;
  // verilog_format: on

  typedef struct packed {
    logic [JobIdW-1:0]              job;
    logic [CgIdxW-1:0]              cg_scan;
    logic [CgPosW-1:0]              cg_x;
    logic [CgPosW-1:0]              cg_y;
    logic                           half;
    logic                           cg_coded;
    logic                           blk_last;
    dtq_decided_t [TbBeatItems-1:0] item;
  } dtq_decided_beat_t;

  // Block header taken with the first decided beat
  typedef struct packed {
    dtq_dispatch_t            disp;
    logic [SumSqW+CgIdxW-1:0] skipped_sumsq;
  } dtq_blk_hdr_t;

  // ---------------------------------------------------------------------------
  // Decided CG from group decision to the dequantizer, raster order
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]                   job;
    logic [CgPosW-1:0]                   cg_x;
    logic [CgPosW-1:0]                   cg_y;
    logic                                blk_first;
    logic                                blk_last;
    dtq_job_t                            params;
    logic [SumSqW+CgIdxW-1:0]            skipped_sumsq;
    logic [CountW-1:0]                   nonzero;
    logic [PosW-1:0]                     last_x;
    logic [PosW-1:0]                     last_y;
    logic [TileCoefs-1:0][CoefW-1:0]     coef;
    logic [TileCoefs-1:0][JointRhoW-1:0] rho;
    logic [TileCoefs-1:0][WeightW-1:0]   weight;
    logic [TileCoefs-1:0][CoefW-1:0]     level;
    logic [TileCoefs-1:0][1:0]           state;
  } dtq_cg_tile_t;

  // ---------------------------------------------------------------------------
  // Result tile from the dequantizer to the result rings
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdW-1:0]               job;
    logic [LaneW-1:0]                lane;
    logic [CgPosW-1:0]               cg_x;
    logic [CgPosW-1:0]               cg_y;
    logic [TileCoefs-1:0][CoefW-1:0] level;
    logic [TileCoefs-1:0][CoefW-1:0] recon;
    logic [TileCoefs-1:0][1:0]       state;
  } dtq_result_tile_t;

  // End-of-block summary from a lane
  typedef struct packed {
    logic [JobIdW-1:0]       job;
    dtq_job_hdr_t            hdr;
    logic [LambdaW-1:0]      lambda;
    logic [DistW-1:0]        distortion;
    logic signed [QSumW-1:0] qsum;
    logic [CountW-1:0]       nonzero;
    logic                    any_nonzero;
    logic [PosW-1:0]         last_x;
    logic [PosW-1:0]         last_y;
  } dtq_blk_done_t;

  // ---------------------------------------------------------------------------
  // Metric record (one beat of the metric stream)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AxisW-4-TagW-CountW-2*PosW-1-DistW-RateTotalW-JW-3-1:0] reserved;
    logic                                                          sat;
    logic [1:0]                                                    joint;
    logic [JW-1:0]                                                 cost;
    logic [RateTotalW-1:0]                                         rate;
    logic [DistW-1:0]                                              distortion;
    logic                                                          any_nonzero;
    logic [PosW-1:0]                                               last_y;
    logic [PosW-1:0]                                               last_x;
    logic [CountW-1:0]                                             nonzero;
    logic [3:0]                                                    status;
    logic [TagW-1:0]                                               tag;
  } dtq_metric_t;

  // ---------------------------------------------------------------------------
  // Output streams
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned NumOutStreams  = 3;
  localparam int unsigned StreamLevel    = 0;
  localparam int unsigned StreamRecon    = 1;
  localparam int unsigned StreamMetric   = 2;
  localparam int unsigned RegionTilesW   = CgIdxW + 1;
  // verilog_format: on

  // Accountant result, one per finished block
  typedef struct packed {
    logic [JobIdW-1:0]       job;
    logic [LambdaW-1:0]      lambda;
    logic [DistW-1:0]        distortion;
    logic signed [QSumW-1:0] qsum;
    logic [RateTotalW-1:0]   rate;
    logic [CountW-1:0]       nonzero;
    logic                    any_nonzero;
    logic [PosW-1:0]         last_x;
    logic [PosW-1:0]         last_y;
  } dtq_acct_result_t;

  // ---------------------------------------------------------------------------
  // Table banks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              ready;
    logic              loading;
    logic              joint;
    logic [SetIdW-1:0] set_id;
  } dtq_bank_state_t;

  // Slice parameters held beside each bank
  typedef struct packed {
    logic [3:0]        bit_depth;
    logic signed [4:0] cb_qp_offset;
    logic signed [4:0] cr_qp_offset;
    logic [6:0]        ts_min_qp;
    logic signed [4:0] cbcr_qp_offset;
  } dtq_slice_params_t;

  // Rate-row broadcast from the loader to every rate RAM
  // verilog_format: off
  localparam int unsigned RateRowW      = 864;
  localparam int unsigned RateRowAddrW  = 6;
  // verilog_format: on

  typedef struct packed {
    logic                    bank;
    logic [RateRowAddrW-1:0] row;
    logic [RateRowW-1:0]     data;
  } dtq_rate_wr_t;

  // ---------------------------------------------------------------------------
  // Table loader, table store and registers
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned LoadLenW       = 20;
  localparam int unsigned ImageVersion   = 1;
  localparam int unsigned RateRowBeats   = (RateRowW + AxiDataW - 1) / AxiDataW;
  localparam int unsigned MaxRateRows    = 2 ** RateRowAddrW;
  localparam int unsigned TblIndexW      = 7;
  // verilog_format: on

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [LoadLenW-1:0] length;
    logic [SetIdW-1:0]   set_id;
  } dtq_load_cmd_t;

  typedef enum logic [2:0] {
    LoadNone       = 3'd0,
    LoadOk         = 3'd1,
    LoadBusError   = 3'd2,
    LoadMalformed  = 3'd3,
    LoadBadCommand = 3'd4
  } dtq_load_result_e;

  // Image section of a table write
  typedef enum logic [2:0] {
    TblSecParams  = 3'd0,
    TblSecLambda  = 3'd1,
    TblSecChroma  = 3'd2,
    TblSecScaling = 3'd3,
    TblSecDc      = 3'd4,
    TblSecMin     = 3'd5
  } dtq_tbl_sec_e;

  // One image beat written into a bank, index counted from the section start
  typedef struct packed {
    logic                 bank;
    dtq_tbl_sec_e         sec;
    logic [TblIndexW-1:0] index;
    logic [AxiDataW-1:0]  data;
  } dtq_tbl_wr_t;

  // Loader state
  typedef enum logic [1:0] {
    LoaderIdle   = 2'd0,
    LoaderWait   = 2'd1,
    LoaderFetch  = 2'd2,
    LoaderFinish = 2'd3
  } dtq_loader_state_e;

  // Image section being received
  typedef enum logic [2:0] {
    ImgHeader  = 3'd0,
    ImgParams  = 3'd1,
    ImgLambda  = 3'd2,
    ImgChroma  = 3'd3,
    ImgScaling = 3'd4,
    ImgDc      = 3'd5,
    ImgMin     = 3'd6,
    ImgRate    = 3'd7
  } dtq_img_sec_e;

  // ---------------------------------------------------------------------------
  // Coefficient buffer internals
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CoefBanks      = 4;
  localparam int unsigned CoefBankW      = 2;
  localparam int unsigned CoefRowW       = 8;
  localparam int unsigned CoefRows       = 256;
  localparam int unsigned BeatCountW     = 7;
  localparam int unsigned ReaderDepth    = 2;
  // verilog_format: on

  typedef enum logic {
    WrSeek  = 1'b0,
    WrBlock = 1'b1
  } dtq_coef_wr_state_e;

  typedef enum logic [2:0] {
    WalkIdle  = 3'd0,
    WalkSum   = 3'd1,
    WalkRead  = 3'd2,
    WalkEmpty = 3'd3,
    WalkFree  = 3'd4,
    WalkDrain = 3'd5
  } dtq_coef_walk_e;

  // Beat record in the writer pipeline
  typedef struct packed {
    logic                 valid;
    logic                 store;
    logic                 start;
    logic                 stop;
    logic                 len_err;
    logic                 hold;
    logic [JobIdW-1:0]    job;
    logic [CoefW-1:0]     zero_thr;
    logic [CoefBankW-1:0] bank;
    logic [CoefRowW-1:0]  row;
    logic [CgIdxW-1:0]    cg_scan;
  } dtq_coef_beat_t;

  // Tile record queued in a reader slot
  typedef struct packed {
    logic [CgIdxW-1:0]                   cg_scan;
    logic [CgPosW-1:0]                   cg_x;
    logic [CgPosW-1:0]                   cg_y;
    logic                                first;
    logic                                last;
    logic [TileCoefs-1:0][CoefW-1:0]     coef;
    logic [TileCoefs-1:0][JointRhoW-1:0] rho;
  } dtq_coef_rd_entry_t;

  // ---------------------------------------------------------------------------
  // Lane internals: rate estimator, trellis, survivor memory, traceback
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned RateEntries    = RateRowW / RateW;
  localparam int unsigned RateBankRows   = 16;
  localparam int unsigned RateRamAddrW   = 5;
  localparam int unsigned RateSumW       = 34;
  localparam int unsigned RateRawW       = 20;
  localparam int unsigned TplMagW        = 6;
  localparam int unsigned TplTaps        = 5;
  localparam int unsigned HaloW          = 16;
  localparam int unsigned NumCodedStates = 4;
  localparam int unsigned NumStateSets   = 3;
  localparam int unsigned NumSigClasses  = 4;
  localparam int unsigned NumGtxClasses  = 5;
  localparam int unsigned NumRiceParams  = 4;
  localparam int unsigned NumCsbfClasses = 3;
  localparam int unsigned NumTsClasses   = 3;
  localparam int unsigned NumTsRemaps    = 3;
  localparam int unsigned NumLastGroups  = 10;
  localparam int unsigned NumGtxFlags    = 6;
  localparam int unsigned StageW         = 11;
`ifdef DTQ_SURV_PAGES
  localparam int unsigned SurvPages      = `DTQ_SURV_PAGES;
`else
  localparam int unsigned SurvPages      = 12;
`endif
  localparam int unsigned SurvPageW      = $clog2(SurvPages + 1);
  localparam int unsigned SurvPageStages = 256;
  localparam int unsigned SurvRowStages  = 4;
  localparam int unsigned SurvPageRows   = SurvPageStages / SurvRowStages;
  localparam int unsigned SurvRowW       = 6;
  localparam int unsigned SurvRows       = SurvPages * SurvPageRows;
  localparam int unsigned SurvAddrW      = 10;
  localparam int unsigned SurvRecW       = 96;
  localparam int unsigned SurvWordW      = SurvRecW * SurvRowStages;
  localparam int unsigned BlkPagesW      = 3;
  // verilog_format: on

  // Rate rows of one bank
  localparam logic [3:0] RateRowTs = 4'd8;
  localparam logic [3:0] RateRowLast = 4'd10;
  localparam logic [3:0] RateRowFlags = 4'd14;

  // Chosen edge into the coded state of a scalar trellis
  typedef enum logic [1:0] {
    EdgeNone  = 2'd0,
    EdgeCoded = 2'd1,
    EdgeFirst = 2'd2,
    EdgeSkip  = 2'd3
  } dtq_edge_e;

  // One survivor stage of a scalar job
  typedef struct packed {
    logic [SurvRecW-92-1:0]      spare;
    logic signed [JointRhoW-1:0] rho;
    logic signed [CoefW-1:0]     coef;
    logic [WeightW-1:0]          weight;
    dtq_edge_e                   edge_kind;
    logic [MagW-1:0]             level;
    logic signed [QErrW-1:0]     qerr;
    logic signed [RateW-1:0]     rate_up;
    logic signed [RateW-1:0]     rate_down;
  } dtq_surv_rec_t;

  // One survivor stage of a DQ job: per destination state the chosen edge,
  // the source among the two that reach it and whether the level is nonzero
  typedef struct packed {
    dtq_edge_e kind;
    logic      src;
    logic      nz;
  } dtq_dq_choice_t;

  typedef struct packed {
    logic [SurvRecW-JointRhoW-CoefW-WeightW-2*MagW-4*NumCodedStates-1:0] spare;
    logic signed [JointRhoW-1:0]                                         rho;
    logic signed [CoefW-1:0]                                             coef;
    logic [WeightW-1:0]                                                  weight;
    logic [1:0][MagW-1:0]                                                base;
    dtq_dq_choice_t [NumCodedStates-1:0]                                 choice;
  } dtq_surv_dq_t;


  // Position header, carried through the rate estimator into the loop
  typedef struct packed {
    logic                        slot;
    logic                        parity;
    logic [JobIdW-1:0]           job;
    logic                        setup;
    logic [1:0]                  setup_step;
    logic                        blk_first;
    logic [CgPosW-1:0]           cg_x;
    logic [CgPosW-1:0]           cg_y;
    logic                        dc_cg;
    logic [3:0]                  cg_pos;
    logic                        cg_first;
    logic                        cg_last;
    logic                        blk_last;
    logic signed [CoefW-1:0]     coef;
    logic signed [JointRhoW-1:0] rho;
    logic [WeightW-1:0]          weight;
    logic                        zero_ok;
  } dtq_pos_hdr_t;

  // Position record from the rate estimator to the trellis. Transform-skip
  // jobs hold cost_lvl[0][c][remap case][nl] and cost_sig[0][nl or sign
  // class][group-flag class][v] in the same fields.
  typedef struct packed {
    dtq_pos_hdr_t                                                                      hdr;
    dtq_lane_cfg_t                                                                     cfg;
    logic                                                                              skip_ok;
    logic [1:0][1:0]                                                                   lvl_valid;
    logic [1:0][1:0][MagW-1:0]                                                         lvl;
    logic [1:0][QErrW-1:0]                                                             qerr;
    logic [QErrW-1:0]                                                                  qerr_zero;
    logic [CostW-1:0]                                                                  dist_zero;
    logic [1:0][1:0][NumRiceParams-1:0][NumGtxClasses-1:0][CostW-1:0]                  cost_lvl;
    logic [NumStateSets-1:0][NumCsbfClasses-1:0][NumSigClasses-1:0][1:0][RateSumW-1:0] cost_sig;
    logic [1:0][CostW-1:0]                                                             cost_first;
    logic [NumCsbfClasses-1:0][CostW-1:0]                                              cost_skip;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]                                          sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0]                              gtx_entry;
  } dtq_pos_rec_t;

  // Finished loop handed to traceback
  typedef struct packed {
    logic [JobIdW-1:0]                     job;
    logic                                  empty;
    logic                                  final_coded;
    logic [1:0]                            final_state;
    logic                                  dq;
    logic [StageW-1:0]                     stages;
    logic [BlkPagesW-1:0]                  num_pages;
    logic [MaxJobPages-1:0][SurvPageW-1:0] pages;
    logic [CgPosW:0]                       cgs_w;
    logic [CgPosW:0]                       cgs_h;
  } dtq_tb_job_t;

  // Chroma, SDH and DQ flags of a job from its descriptor fields. Transform-skip
  // jobs are scalar, so neither SDH nor DQ is set for them.
  function automatic dtq_job_flags_t dtq_job_flags(input dtq_method_e method, input dtq_comp_e comp,
                                                   input logic ts);
    dtq_job_flags_t flags;
    flags.chroma = (comp != CompY);
    flags.sdh    = (method == MethodSdh) && !ts;
    flags.dq     = (method == MethodDq) && !ts;
    return flags;
  endfunction

  // Sign of the exact joint value x = c + rho / k. It follows c, and the
  // remainder where c is 0, so an ordinary job keeps the sign of c.
  function automatic logic dtq_x_negative(input logic signed [CoefW-1:0] coef,
                                          input logic signed [JointRhoW-1:0] rho);
    return coef[CoefW-1] || ((coef == '0) && rho[JointRhoW-1]);
  endfunction

  // Golomb-Rice remainder length in bits, prefix cutoff 5 then Exp-Golomb
  function automatic logic [5:0] dtq_rem_len(input logic [MagW-1:0] rem, input logic [1:0] k);
    logic [MagW-1:0] quot;
    logic [MagW-1:0] esc;
    logic [MagW-1:0] val;
    logic [     3:0] msb;
    quot = rem >> k;
    if (quot < MagW'(5)) begin
      return 6'(quot) + 6'd1 + 6'(k);
    end
    esc = rem - (MagW'(5) << k);
    val = (esc >> k) + MagW'(1);
    msb = '0;
    for (int b = 0; b < MagW; b++) begin
      if (val[b]) begin
        msb = 4'(b);
      end
    end
    return 6'd6 + 6'({msb, 1'b0}) + 6'(k);
  endfunction

  // Bypass bits of a level: sign and remainder
  function automatic logic [5:0] dtq_bypass_bits(input logic [MagW-1:0] level, input logic [1:0] k);
    if (level == '0) begin
      return 6'd0;
    end
    if (level < MagW'(4)) begin
      return 6'd1;
    end
    return 6'd1 + dtq_rem_len((level - MagW'(4)) >> 1, k);
  endfunction

  // Last-position group index of a coordinate
  function automatic logic [3:0] dtq_last_group(input logic [PosW-1:0] coord);
    if (coord < 5'd4) begin
      return 4'(coord);
    end
    if (coord < 5'd6) begin
      return 4'd4;
    end
    if (coord < 5'd8) begin
      return 4'd5;
    end
    if (coord < 5'd12) begin
      return 4'd6;
    end
    if (coord < 5'd16) begin
      return 4'd7;
    end
    if (coord < 5'd24) begin
      return 4'd8;
    end
    return 4'd9;
  endfunction

  // Suffix bits of a last-position group index
  function automatic logic [2:0] dtq_last_suffix(input logic [3:0] group);
    if (group < 4'd4) begin
      return 3'd0;
    end
    return 3'((group >> 1) - 4'd1);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
