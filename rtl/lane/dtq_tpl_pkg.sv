// =============================================================================
// dtq_tpl_pkg.sv : trellis template types and context classes
// =============================================================================

package dtq_tpl_pkg;
  import dtq_pkg::*;

  localparam int unsigned CgRegions = 8;
  localparam int unsigned FrontW = 8;
  localparam int unsigned SumAbs1W = 5;
  localparam int unsigned NumSigW = 3;
  localparam int unsigned SumAbsW = 9;

  typedef logic [TplMagW-1:0] mag_t;

  typedef struct packed {
    logic [SumAbs1W-1:0] sum_abs1;
    logic [NumSigW-1:0]  num_sig;
    logic [SumAbsW-1:0]  sum_abs;
  } tpl_sum_t;

  typedef struct packed {
    logic [1:0] sig_class;
    logic [2:0] gtx_class;
    logic [1:0] rice;
  } tpl_class_t;

  // ---------------------------------------------------------------------------
  // Template geometry
  // ---------------------------------------------------------------------------
  // Tap source of neighbour t of scan index n: {zero, halo, index}
  function automatic logic [5:0] tap_src(input logic [3:0] n, input int unsigned t);
    int unsigned tx;
    int unsigned ty;
    tx = 32'(CgScanX[n]) + ((t == 0 || t == 4) ? 1 : (t == 1) ? 2 : 0);
    ty = 32'(CgScanY[n]) + ((t == 2 || t == 4) ? 1 : (t == 3) ? 2 : 0);
    if (tx < 4 && ty < 4) begin
      return {2'b00, 4'(4 * ty + tx)};
    end
    if (tx >= 4 && ty >= 4) begin
      return 6'b100000;
    end
    if (tx >= 4) begin
      return {2'b01, 4'((tx - 4) * 4 + ty)};
    end
    return {2'b01, 4'(8 + (ty - 4) * 4 + tx)};
  endfunction

  // Scan index n + 1 is a neighbour of scan index n
  function automatic logic prev_is_tap(input int unsigned n);
    logic hit;
    hit = 1'b0;
    if (n < 15) begin
      for (int unsigned t = 0; t < TplTaps; t++) begin
        if (tap_src(4'(n), t) == {2'b00, CgScanRaster[n+1]}) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  function automatic tpl_sum_t tap_value(input mag_t a);
    tpl_sum_t v;
    v.sum_abs1 = SumAbs1W'((a < (mag_t'(4) + mag_t'(a[0]))) ? a : (mag_t'(4) + mag_t'(a[0])));
    v.num_sig  = NumSigW'(a != '0);
    v.sum_abs  = SumAbsW'(a);
    return v;
  endfunction

  function automatic tpl_sum_t sum_add(input tpl_sum_t x, input tpl_sum_t y);
    tpl_sum_t r;
    r.sum_abs1 = x.sum_abs1 + y.sum_abs1;
    r.num_sig  = x.num_sig + y.num_sig;
    r.sum_abs  = x.sum_abs + y.sum_abs;
    return r;
  endfunction

  function automatic tpl_class_t classes(input tpl_sum_t s);
    tpl_class_t                c;
    logic       [  SumAbs1W:0] half;
    logic       [SumAbs1W-1:0] excess;
    logic       [ SumAbsW-1:0] local_sum;
    half        = ({1'b0, s.sum_abs1} + 1'b1) >> 1;
    c.sig_class = (half > 3) ? 2'd3 : 2'(half);
    excess      = s.sum_abs1 - SumAbs1W'(s.num_sig);
    c.gtx_class = (excess > 4) ? 3'd4 : 3'(excess);
    local_sum   = (s.sum_abs < 20) ? '0 : s.sum_abs - SumAbsW'(20);
    if (local_sum < 7) begin
      c.rice = 2'd0;
    end else if (local_sum < 14) begin
      c.rice = 2'd1;
    end else if (local_sum < 24) begin
      c.rice = 2'd2;
    end else begin
      c.rice = 2'd3;
    end
    return c;
  endfunction

  function automatic mag_t clip_mag(input logic [MagW-1:0] level);
    return (level > MagW'(63)) ? mag_t'(63) : mag_t'(level);
  endfunction

  // ---------------------------------------------------------------------------
  // Transform-skip template
  // ---------------------------------------------------------------------------
  // Entries of the transform-skip row
  localparam int unsigned TsSigEntry = 0;
  localparam int unsigned TsGt1Entry = 6;
  localparam int unsigned TsParEntry = 12;
  localparam int unsigned TsGt3Entry = 14;
  localparam int unsigned TsSignEntry = 16;
  localparam int unsigned TsCsbfEntry = 22;

  // Coded value b of a magnitude a against the predictor
  typedef enum logic [1:0] {
    RemapAbove = 2'd0,
    RemapEqual = 2'd1,
    RemapBelow = 2'd2
  } ts_remap_e;

  // Group-flag class of a position that charges no flag
  localparam logic [1:0] TsFlagNone = 2'd3;

  typedef struct packed {
    logic            neg;
    logic [MagW-1:0] mag;
  } ts_level_t;

  typedef struct packed {
    logic [1:0]      nl;
    logic [MagW-1:0] pred;
    logic [1:0]      sc;
  } ts_class_t;

  // Sig and gt1 class, predictor and sign class from the left and above levels
  function automatic ts_class_t ts_classes(input ts_level_t left, input ts_level_t above);
    ts_class_t       c;
    logic      [1:0] plus;
    logic      [1:0] minus;
    plus   = 2'(left.mag != '0 && !left.neg) + 2'(above.mag != '0 && !above.neg);
    minus  = 2'(left.mag != '0 && left.neg) + 2'(above.mag != '0 && above.neg);
    c.nl   = plus + minus;
    c.pred = (left.mag > above.mag) ? left.mag : above.mag;
    c.sc   = (plus == minus) ? 2'd0 : (plus > minus) ? 2'd1 : 2'd2;
    return c;
  endfunction

  // Left neighbour of scan index n: {halo, index}, index into the CG or halo
  function automatic logic [4:0] ts_left_src(input logic [3:0] n);
    if (CgScanX[n] == 0) begin
      return {1'b1, 4'(CgScanY[n])};
    end
    return {1'b0, CgScanRaster[n] - 4'd1};
  endfunction

  // Above neighbour of scan index n
  function automatic logic [4:0] ts_above_src(input logic [3:0] n);
    if (CgScanY[n] == 0) begin
      return {1'b1, 4'(4 + CgScanX[n])};
    end
    return {1'b0, CgScanRaster[n] - 4'd4};
  endfunction

  // ---------------------------------------------------------------------------
  // Loop edges
  // ---------------------------------------------------------------------------
  // Coded edge of source s and candidate c (zero, first, second) is 3s + c,
  // the skip edge into t is 12 + t and the edge from U with candidate c is
  // 16 + c. Slots list the edges into one destination in tie-break rank.
  localparam int unsigned NumEdgeSrc = 19;
  localparam int unsigned EdgeSkip0 = 12;
  localparam int unsigned EdgeFirst0 = 16;
  localparam int unsigned EdgeAbsent = 18;
  localparam int unsigned NumSlotEdges = 6;

  localparam int unsigned MapScalar[NumSlotEdges] = '{12, 0, 1, 2, 16, 17};
  localparam int unsigned MapDq[NumCodedStates][NumSlotEdges] = '{
      '{12, 0, 1, 5, 16, 18},
      '{13, 6, 7, 11, 18, 18},
      '{2, 3, 4, 14, 17, 18},
      '{8, 15, 9, 10, 18, 18}
  };

  function automatic int unsigned slot_edge(input logic dq, input logic [1:0] t,
                                            input logic [2:0] i);
    if (dq) begin
      return MapDq[t][i];
    end
    return (t == 0) ? MapScalar[i] : EdgeAbsent;
  endfunction

  // Fields of a position record that stage 2 and the survivor record read
  typedef struct packed {
    dtq_pos_hdr_t                                         hdr;
    logic [1:0][1:0]                                      lvl_valid;
    logic [1:0][1:0][MagW-1:0]                            lvl;
    logic [1:0][QErrW-1:0]                                qerr;
    logic [QErrW-1:0]                                     qerr_zero;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]             sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0] gtx_entry;
  } stage2_pos_t;

  // Stage 1 result of one position
  typedef struct packed {
    logic                                                   slot;
    logic                                                   first;
    logic                                                   dq;
    logic                                                   ts;
    logic                                                   x_neg;
    dtq_pos_rec_t                                           pos;
    logic [CgPosW-1:0]                                      next_x;
    logic [CgPosW-1:0]                                      next_y;
    logic                                                   adj_r;
    logic                                                   adj_b;
    mag_t [NumCodedStates-1:0][HaloW-1:0]                   front_halo;
    logic [NumCodedStates-1:0]                              front_ctx;
    tpl_class_t [NumCodedStates-1:0]                        class15;
    logic [NumCodedStates-1:0]                              ctx15;
    tpl_class_t [NumCodedStates-1:0]                        skip_class15;
    logic [NumCodedStates-1:0][NumSlotEdges-1:0]            slot_valid;
    logic [NumCodedStates-1:0][NumSlotEdges-1:0][CostW-1:0] slot_cost;
    logic                                                   uu_valid;
    logic [CostW-1:0]                                       uu_cost;
    tpl_sum_t [NumCodedStates-1:0]                          base;
  } stage1_t;

  // One loop stage on its way to the survivor memory
  typedef struct packed {
    logic                                                 slot;
    logic                                                 last;
    logic                                                 sdh;
    logic                                                 dq;
    dtq_surv_rec_t                                        rec;
    tpl_class_t                                           src_class;
    logic [NumSigClasses-1:0][1:0][RateW-1:0]             sig_entry;
    logic [NumGtxClasses-1:0][NumGtxFlags-1:0][RateW-1:0] gtx_entry;
  } surv_stage_t;

endpackage
