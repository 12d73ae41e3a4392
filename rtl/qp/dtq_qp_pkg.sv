// =============================================================================
// dtq_qp_pkg.sv : QP unit constant tables and stage records
// =============================================================================

package dtq_qp_pkg;

  import dtq_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned NumScales = 12;
  localparam int unsigned ScaleW = 7;
  localparam int unsigned ScaleIdxW = 4;
  localparam int unsigned QpW = 7;
  localparam int unsigned A2W = 14;
  localparam int unsigned Ia2W = 20;
  localparam int unsigned RhoW = 15;
  localparam int unsigned LambdaEntryW = 64;

  // Answers: the early one to the job queue, the full one after the cost scales
  localparam int unsigned EarlyLatency = 7;
  localparam int unsigned RespLatency = 11;

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  function automatic int unsigned level_scale(logic [ScaleIdxW-1:0] idx);
    int unsigned table_a[NumScales] = '{40, 45, 51, 57, 64, 72, 57, 64, 72, 80, 90, 102};
    return table_a[idx];
  endfunction

  function automatic logic [NumScales*ScaleW-1:0] scale_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      scale_table[i*ScaleW+:ScaleW] = ScaleW'(level_scale(ScaleIdxW'(i)));
    end
  endfunction

  function automatic logic [NumScales*A2W-1:0] a2_table();
    for (int unsigned i = 0; i < NumScales; i++) begin
      a2_table[i*A2W+:A2W] = A2W'(level_scale(ScaleIdxW'(i)) * level_scale(ScaleIdxW'(i)));
    end
  endfunction

  function automatic logic [NumScales*Ia2W-1:0] ia2_table();
    longint unsigned square;
    for (int unsigned i = 0; i < NumScales; i++) begin
      square                  = longint'(level_scale(ScaleIdxW'(i)) * level_scale(ScaleIdxW'(i)));
      ia2_table[i*Ia2W+:Ia2W] = Ia2W'(((64'd1 << 31) / square + 64'd1) >> 1);
    end
  endfunction

  function automatic logic [NumScales*RhoW-1:0] rho_table();
    longint unsigned num;
    longint unsigned den;
    for (int unsigned i = 0; i < NumScales; i++) begin
      num = (i % 6 == 5) ? longint'(2 * level_scale(ScaleIdxW'(i - 5))) :
          longint'(level_scale(ScaleIdxW'(i + 1)));
      den = longint'(level_scale(ScaleIdxW'(i)));
      rho_table[i*RhoW+:RhoW] = RhoW'((((num * num) << 15) / (den * den) + 64'd1) >> 1);
    end
  endfunction

  localparam logic [NumScales*ScaleW-1:0] ScaleTable = scale_table();
  localparam logic [NumScales*A2W-1:0] A2Table = a2_table();
  localparam logic [NumScales*Ia2W-1:0] Ia2Table = ia2_table();
  localparam logic [NumScales*RhoW-1:0] RhoTable = rho_table();

  // ---------------------------------------------------------------------------
  // Records between the two parts
  // ---------------------------------------------------------------------------
  // Lambda QP and the quantizer values that the cost scales take, at stage 3
  typedef struct packed {
    logic                 bank;
    logic [QpW-1:0]       qp_lambda;
    logic                 dq;
    logic [3:0]           pq;
    logic [3:0]           bdq;
    logic signed [5:0]    exp_e;
    dtq_joint_e           joint;
    logic [ScaleIdxW-1:0] scale_idx;
    logic [ScaleIdxW-1:0] scale_q_idx;
  } qp_cost_req_t;

  // Lambda, inverse lambda and distortion scale, at stage 11
  typedef struct packed {
    logic [LambdaW-1:0] lambda;
    logic [15:0]        il_mant;
    logic signed [7:0]  il_exp;
    logic [15:0]        ds_mant;
    logic signed [7:0]  ds_exp;
  } qp_cost_t;

endpackage
