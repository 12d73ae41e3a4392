// =============================================================================
// dtq_tb_joint.svh : directed joint Cb-Cr tests
// =============================================================================

// =============================================================================
// Joint table sets
// =============================================================================
// Set id, bit depth and CbCr QP offset of each committed joint image
localparam int JointSets = 3;
localparam int JointSetId[JointSets] = '{3, 4, 5};
localparam int JointBitDepth[JointSets] = '{10, 10, 8};
localparam int JointCbcrOffset[JointSets] = '{-2, 6, 3};

localparam int JointImage[JointSets] = '{ImageB10Joint, ImageB10JointP6, ImageB8Joint};

function automatic int joint_index(int set_id);
  /*verilator no_inline_task*/
  for (int k = 0; k < JointSets; k++) if (JointSetId[k] == set_id) return k;
  return -1;
endfunction

// Image of a joint set, with the fields the expectations were worked from
function automatic dtq_tb_tables make_joint_set(int set_id);
  /*verilator no_inline_task*/
  int           k = joint_index(set_id);
  dtq_tb_tables t;
  if (k < 0) begin
    dtq_tb_log::error($sformatf("set %0d has no joint image", set_id));
    return null;
  end
  t = make_set(set_id, JointImage[k]);
  if (t.bit_depth != JointBitDepth[k] || !t.joint || t.cbcr_offset != JointCbcrOffset[k])
    dtq_tb_log::error($sformatf(
                      "joint image of set %0d: bit depth %0d, CbCr table %0d, CbCr offset %0d",
                      set_id,
                      t.bit_depth,
                      t.joint,
                      t.cbcr_offset
                      ));
  return t;
endfunction

function automatic int joint_cbcr_offset(int set_id);
  /*verilator no_inline_task*/
  int k = joint_index(set_id);
  if (k < 0) begin
    dtq_tb_log::error($sformatf("set %0d has no CbCr QP offset", set_id));
    return 0;
  end
  return JointCbcrOffset[k];
endfunction

// Reset, load a joint set and leave it to the first slice start
task automatic bring_up_joint(int set_id);
  int result;
  env.reset(8);
  wait_cycles(4);
  env.load(make_joint_set(set_id), set_id, result);
  if (result != LoadOk)
    dtq_tb_log::error($sformatf("LOAD of joint set %0d gave result %0d", set_id, result));
endtask

task automatic load_joint(int set_id);
  int result;
  env.load(make_joint_set(set_id), set_id, result);
  if (result != LoadOk)
    dtq_tb_log::error($sformatf("LOAD of joint set %0d gave result %0d", set_id, result));
endtask

// =============================================================================
// Joint coefficient, QP and reconstruction from the specification
// =============================================================================
function automatic int joint_clip3(int low, int high, int value);
  /*verilator no_inline_task*/
  return (value < low) ? low : (value > high) ? high : value;
endfunction

// One joint coefficient before saturation and its orthogonal numerator
function automatic void joint_pair(int mode, bit csign, int a, int b, output int c,
                                   output longint u2);
  /*verilator no_inline_task*/
  int s = csign ? -1 : 1;
  int t;
  int u;
  int mag;
  case (mode)
    2: begin
      t   = a + s * b;
      u   = a - s * b;
      mag = ((t < 0 ? -t : t) + 1) / 2;
    end
    3: begin
      t   = 4 * b + 2 * s * a;
      u   = b - 2 * s * a;
      mag = ((t < 0 ? -t : t) + 2) / 5;
    end
    default: begin
      t   = 4 * a + 2 * s * b;
      u   = a - 2 * s * b;
      mag = ((t < 0 ? -t : t) + 2) / 5;
    end
  endcase
  c  = (t < 0) ? -mag : (t > 0) ? mag : 0;
  u2 = longint'(u) * longint'(u);
endfunction

// Joint block of a job: stored coefficients, saturation flag, orthogonal total.
// Mode 2 keeps the remainder of its one clipped value and never saturates.
function automatic void joint_form(dtq_tb_job job, ref dtq_tb_block_t joint, output bit sat,
                                   output longint orth);
  /*verilator no_inline_task*/
  sat  = 0;
  orth = 0;
  foreach (joint[i]) joint[i] = 0;
  for (int i = 0; i < job.count; i++) begin
    int     c;
    longint u2;
    joint_pair(int'(job.desc.joint), job.desc.csign, job.coef[i], job.coef_cr[i], c, u2);
    joint[i] = shortint'(joint_clip3(-32768, 32767, c));
    if (int'(joint[i]) != c && job.desc.joint != JointMode2) sat = 1;
    orth += u2;
  end
endfunction

// CbCr table of the joint images: pivots (30, 30) and (42, 36)
function automatic int joint_cbcr_entry(int qpi);
  /*verilator no_inline_task*/
  if (qpi <= 30) return qpi;
  if (qpi <= 42) return 30 + (6 + (qpi - 30) * 6) / 12;
  return 36 + (qpi - 42);
endfunction

// Step QP of a joint job: Qp'CbCr for mode 2, Qp'Cb or Qp'Cr otherwise
function automatic int joint_step_qp(dtq_tb_tables t, dtq_desc_t d);
  /*verilator no_inline_task*/
  int offset = 6 * (t.bit_depth - 8);
  int qpi = joint_clip3(-offset, 63, int'(d.qp));
  int result;
  if (d.joint != JointMode2) return dtq_tb_decoder::job_qp(t, d);
  result = joint_clip3(-offset, 63, joint_cbcr_entry(qpi) + joint_cbcr_offset(t.set_id)) + offset;
  if (d.ts && result < t.ts_min_qp) result = t.ts_min_qp;
  return result;
endfunction

// Normative reconstruction of flat-list levels at a given step QP
function automatic void joint_decode(int bit_depth, dtq_tb_job j, int qp_prime,
                                     ref dtq_tb_block_t levels, ref dtq_tb_block_t recon);
  /*verilator no_inline_task*/
  int     order                                                          [$];
  bit     dq = (j.desc.method == MethodDq) && !j.desc.ts;
  int     qp_q = dq ? qp_prime + 1 : qp_prime;
  int     sum = int'(j.desc.log2w) + int'(j.desc.log2h);
  int     gamma = (!j.desc.ts && sum[0]) ? 1 : 0;
  int     shift = j.desc.ts ? 10 : bit_depth + gamma + sum / 2 - 5;
  int     shift_q = dq ? shift + 1 : shift;
  longint scale = 16 * (longint'(LevScale[gamma][qp_q%6]) << (qp_q / 6));
  int     last = -1;
  int     state = 0;
  scan_order(j.width, j.height, order);
  for (int k = 0; k < order.size(); k++) if (levels[order[k]] != 0) last = k;
  foreach (recon[i]) recon[i] = 0;
  for (int k = last; k >= 0; k--) begin
    int     q = levels[order[k]];
    int     mag = (q < 0) ? -q : q;
    longint dz;
    longint value;
    if (dq) dz = (q == 0) ? 0 : (q > 0 ? 1 : -1) * (2 * mag - (state > 1 ? 1 : 0));
    else dz = q;
    value           = (dz * scale + (longint'(1) << (shift_q - 1))) >>> shift_q;
    recon[order[k]] = shortint'((value < -32768) ? -32768 : (value > 32767) ? 32767 : value);
    if (dq) state = StateNext[state][mag&1];
  end
endfunction

// Flat scalar step of a job in coefficient units at a step QP
function automatic real joint_step(dtq_desc_t d, int bit_depth, int qp_prime);
  /*verilator no_inline_task*/
  int sum = int'(d.log2w) + int'(d.log2h);
  int gamma = (!d.ts && sum[0]) ? 1 : 0;
  int shift = d.ts ? 10 : bit_depth + gamma + sum / 2 - 5;
  return 16.0 * LevScale[gamma][qp_prime%6] * (2.0 ** (qp_prime / 6)) / (2.0 ** shift);
endfunction

// =============================================================================
// Joint jobs
// =============================================================================
// Every joint job of a test is watched, with an optional expected status
// and saturation flag, and checked once the test has drained
dtq_tb_job joint_watch[$];
int joint_want[$];
int joint_want_sat[$];
int joint_ok_checked;
int joint_err_checked;
int joint_sat_seen;
int joint_rate_seen;

function automatic void joint_begin();
  /*verilator no_inline_task*/
  joint_watch       = {};
  joint_want        = {};
  joint_want_sat    = {};
  joint_ok_checked  = 0;
  joint_err_checked = 0;
  joint_sat_seen    = 0;
  joint_rate_seen   = 0;
endfunction

// Joint job with Cb and Cr drawn from a profile. The component follows the
// mode unless the caller names one, so illegal pairs can be built.
function automatic dtq_tb_job joint_test_job(
    dtq_tb_profile_e profile, int log2w, int log2h, int mode, bit csign, int qp, int method,
    bit ts = 0, bit intra = 1, bit slice_start = 0, int set_id = 3, int comp = -1, int tag = -1);
  /*verilator no_inline_task*/
  if (comp < 0) comp = (mode == JointMode3) ? CompCr : CompCb;
  return new_job(
      profile, log2w, log2h, comp, qp, method, ts, intra, 31, slice_start, set_id, tag, mode, csign
  );
endfunction

function automatic void joint_push(dtq_tb_job job, int want = -1, int want_sat = -1);
  /*verilator no_inline_task*/
  joint_watch.push_back(job);
  joint_want.push_back(want);
  joint_want_sat.push_back(want_sat);
  env.issuer.push(job);
endfunction

function automatic dtq_tb_job joint_test_issue(
    dtq_tb_profile_e profile, int log2w, int log2h, int mode, bit csign, int qp, int method,
    bit ts = 0, bit intra = 1, bit slice_start = 0, int set_id = 3, int want = -1);
  /*verilator no_inline_task*/
  dtq_tb_job job = joint_test_job(
      profile, log2w, log2h, mode, csign, qp, method, ts, intra, slice_start, set_id
  );
  joint_push(job, want);
  return job;
endfunction

function automatic string joint_name(dtq_tb_job job);
  /*verilator no_inline_task*/
  return $sformatf(
      "%s joint %0d csign %0d", job.name(), int'(job.desc.joint), int'(job.desc.csign)
  );
endfunction

// Lambda of the ordinary job whose lambda the joint job must use: Cb for
// modes 1 and 2, Cr for mode 3
function automatic longint unsigned joint_twin_lambda(dtq_tb_job job, int comp);
  /*verilator no_inline_task*/
`ifdef DTQ_TB_MODEL
  return dtq_model_lambda(
      int'(job.desc.table_set),
      int'(job.desc.log2w),
      int'(job.desc.log2h),
      comp,
      int'(job.desc.qp),
      int'(job.desc.intra),
      int'(job.desc.ts),
      int'(job.desc.scaling_id),
      int'(job.desc.method)
  );
`else
  return 0;
`endif
endfunction

function automatic bit joint_model_rate(dtq_tb_job job, output int unsigned rate);
  /*verilator no_inline_task*/
`ifdef DTQ_TB_MODEL
  int status = dtq_model_joint_rate(
      int'(job.desc.table_set),
      int'(job.desc.log2w),
      int'(job.desc.log2h),
      int'(job.desc.comp),
      int'(job.desc.qp),
      int'(job.desc.intra),
      int'(job.desc.ts),
      int'(job.desc.scaling_id),
      int'(job.desc.method),
      int'(job.desc.joint),
      int'(job.desc.csign),
      job.got_level,
      rate
  );
  return status == 0;
`else
  rate = 0;
  return 0;
`endif
endfunction

// The model's joint block against the rule above
function automatic void joint_check_model_block(dtq_tb_job job, ref dtq_tb_block_t joint,
                                                input bit sat, input longint orth);
  /*verilator no_inline_task*/
`ifdef DTQ_TB_MODEL
  dtq_tb_block_t   model_coef;
  int              model_sat;
  longint unsigned model_orth;
  dtq_model_joint_block(int'(job.desc.joint), int'(job.desc.csign), job.count, job.coef,
                        job.coef_cr, model_coef, model_sat, model_orth);
  for (int i = 0; i < job.count; i++)
  if (model_coef[i] != joint[i]) begin
    dtq_tb_log::error($sformatf(
                      "model joint coefficient %0d at %0d, rule gives %0d (Cb %0d Cr %0d), %s",
                      model_coef[i],
                      i,
                      joint[i],
                      job.coef[i],
                      job.coef_cr[i],
                      joint_name(
                          job
                      )
                      ));
    break;
  end
  if ((model_sat != 0) != sat || model_orth != longint'(orth))
    dtq_tb_log::error($sformatf(
                      "model joint block sat %0d orth %0d, rule gives %0d and %0d, %s",
                      model_sat,
                      model_orth,
                      sat,
                      orth,
                      joint_name(
                          job
                      )
                      ));
`else
  dtq_tb_log::error("no reference model linked, joint block not compared");
`endif
endfunction

// Metric of one completed job against the specification: status, joint
// and sat fields, D from E and the orthogonal total, the reconstruction at
// the step QP, and J from the lambda of the ordinary twin
function automatic void joint_check(dtq_tb_job job, int want, int want_sat);
  /*verilator no_inline_task*/
  dtq_metric_t             got;
  dtq_tb_block_t           joint;
  dtq_tb_block_t           recon;
  bit                      sat;
  longint                  orth;
  longint                  distortion;
  int unsigned             rate;
  longint unsigned         lambda;
  logic            [127:0] cost;
  int                      qp_prime;
  if (!job.met_done) begin
    dtq_tb_log::error($sformatf("no metric beat seen, %s", joint_name(job)));
    return;
  end
  got = dtq_tb_scoreboard::unpack_metric(job.got_metric);
  if (want >= 0 && int'(got.status) != want)
    dtq_tb_log::error($sformatf("status %0d, expected %0d, %s", got.status, want, joint_name(job)));
  // A cancel is not part of admission, so the model's status of a
  // cancelled job is the one it was admitted with
  if (want >= 0 && job.exp_status != ((want == StatusCancelled) ? StatusOk : want))
    dtq_tb_log::error(
        $sformatf("model gives status %0d, expected %0d, %s", job.exp_status, want, joint_name(job)
        ));
  if (got.reserved != 0)
    dtq_tb_log::error($sformatf("metric reserved bits 0x%0h, %s", got.reserved, joint_name(job)));
  if (got.status != StatusOk) begin
    joint_err_checked++;
    if (got.joint != 0 || got.sat != 0)
      dtq_tb_log::error(
          $sformatf(
          "status %0d with joint %0d sat %0d, %s", got.status, got.joint, got.sat, joint_name(job)
          ));
    return;
  end
  joint_ok_checked++;

  // An ordinary job with csign set is checked by the scoreboard alone
  if (job.desc.joint == JointNone) begin
    if (got.joint != 0 || got.sat != 0)
      dtq_tb_log::error(
          $sformatf("ordinary job with joint %0d sat %0d, %s", got.joint, got.sat, joint_name(job)
          ));
    return;
  end
  if (got.joint != job.desc.joint)
    dtq_tb_log::error($sformatf("metric joint %0d, %s", got.joint, joint_name(job)));

  // Joint block and saturation flag
  joint_form(job, joint, sat, orth);
  joint_check_model_block(job, joint, sat, orth);
  if (got.sat != sat)
    dtq_tb_log::error($sformatf("metric sat %0d, block gives %0d, %s", got.sat, sat, joint_name(job)
                      ));
  if (want_sat >= 0 && sat != want_sat)
    dtq_tb_log::error($sformatf(
                      "test block sat %0d, built for %0d, %s", sat, want_sat, joint_name(job)));
  if (got.sat) joint_sat_seen++;

  // D: the scoreboard holds it to the two components' error and keeps the
  // specification's value for J
  if (!job.joint_d_checked) begin
    dtq_tb_log::error($sformatf("D not checked by the scoreboard, %s", joint_name(job)));
    return;
  end
  distortion = job.joint_d_expected;

  // Reconstruction at the step QP
  if (job.tables == null || !job.tables.flat_lists) begin
    dtq_tb_log::error($sformatf(
                      "no flat table set bound, reconstruction not checked, %s", joint_name(job)));
  end else begin
    qp_prime = joint_step_qp(job.tables, job.desc);
    joint_decode(job.tables.bit_depth, job, qp_prime, job.got_level, recon);
    for (int i = 0; i < job.count; i++)
    if (recon[i] != job.got_recon[i]) begin
      dtq_tb_log::error($sformatf(
                        "recon %0d at (%0d,%0d), level %0d decodes at Qp' %0d to %0d, %s",
                        job.got_recon[i],
                        i % job.width,
                        i / job.width,
                        job.got_level[i],
                        qp_prime,
                        recon[i],
                        joint_name(
                            job
                        )
                        ));
      break;
    end
  end

  // J from the lambda of the twin and the model's rate of the emitted levels
  if (!env.sb.use_image(int'(job.desc.table_set), job.tables) || !joint_model_rate(job, rate)) begin
    dtq_tb_log::error($sformatf("model rate unavailable, %s", joint_name(job)));
    return;
  end
  if (got.rate != rate)
    dtq_tb_log::error(
        $sformatf("R %0d, model rate of the emitted levels %0d, %s", got.rate, rate, joint_name(job)
        ));
  if (rate != 0) joint_rate_seen++;
  lambda = joint_twin_lambda(job, job.desc.joint == JointMode3 ? CompCr : CompCb);
  cost   = (128'(distortion) << JFracW) + ((128'(lambda) * 128'(got.rate)) >> LambdaFracW);
  if (got.cost != cost[JW-1:0])
    dtq_tb_log::error($sformatf(
                      "J %0d, D %0d with the %s lambda %0d and R %0d gives %0d, %s",
                      got.cost,
                      distortion,
                      job.desc.joint == JointMode3 ? "Cr" : "Cb",
                      lambda,
                      got.rate,
                      cost[JW-1:0],
                      joint_name(
                          job
                      )
                      ));
endfunction

// Check every watched job and report what was checked
function automatic void joint_end(string name, int least_ok);
  /*verilator no_inline_task*/
  foreach (joint_watch[i]) joint_check(joint_watch[i], joint_want[i], joint_want_sat[i]);
  $display(
      "NOTE: %s checked %0d joint jobs with status OK (%0d with sat, %0d with nonzero rate) and %0d with an error status",
      name, joint_ok_checked, joint_sat_seen, joint_rate_seen, joint_err_checked);
  if (joint_ok_checked < least_ok)
    dtq_tb_log::error($sformatf(
                      "%s: %0d joint jobs with status OK checked, expected at least %0d",
                      name,
                      joint_ok_checked,
                      least_ok
                      ));
endfunction

// =============================================================================
// Tests
// =============================================================================
// Every mode, sign and method, intra, random sizes
task automatic test_joint_modes();
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, 30, MethodDq, 0, 1, 1));
  for (int round = 0; round < 2; round++)
    for (int mode = 1; mode <= 3; mode++)
      for (int csign = 0; csign < 2; csign++)
        for (int method = 0; method < 4; method++)
          void'(joint_test_issue(
              round == 0 ? ProfileDense : ProfileRandom,
              $urandom_range(
                  5, 2
              ),
              $urandom_range(
                  5, 2
              ),
              mode,
              1'(csign),
              $urandom_range(
                  42, 22
              ),
              method
          ));
  env.wait_idle(400000);
  joint_end("joint_modes", 49);
endtask

// Every chroma size in each mode
task automatic test_joint_sizes();
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode1, 0, 30, MethodDq, 0, 1, 1));
  for (int mode = 1; mode <= 3; mode++)
    for (int log2w = 2; log2w <= 5; log2w++)
      for (int log2h = 2; log2h <= 5; log2h++) begin
        void'(joint_test_issue(ProfileDense, log2w, log2h, mode, 1'(n % 2), 27 + n % 8, n % 4));
        n++;
      end
  env.wait_idle(400000);
  joint_end("joint_sizes", 49);
endtask

// Transform skip in every mode, sign and size, at QPs below and above the minimum
task automatic test_joint_ts();
  int qps   [5] = '{-12, -6, 20, 30, 37};
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodRdoq, 1, 1, 1));
  for (int mode = 1; mode <= 3; mode++)
    for (int csign = 0; csign < 2; csign++)
      for (int log2w = 2; log2w <= 5; log2w++)
        for (int log2h = 2; log2h <= 5; log2h++) begin
          void'(joint_test_issue(
              n % 3 == 0 ? ProfileRandom : ProfileDense,
              log2w,
              log2h,
              mode,
              1'(csign),
              qps[n%5],
              n % 4,
              1
          ));
          n++;
        end
  env.wait_idle(600000);
  joint_end("joint_ts", 97);
endtask

// Inter jobs allow mode 2 only
task automatic test_joint_inter();
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, 30, MethodDz, 0, 0, 1));
  for (int round = 0; round < 2; round++)
    for (int csign = 0; csign < 2; csign++)
      for (int method = 0; method < 4; method++) begin
        void'(joint_test_issue(
            round == 0 ? ProfileDense : ProfileRandom,
            2 + n % 4,
            5 - (n / 2) % 4,
            JointMode2,
            1'(csign),
            24 + 2 * n,
            method,
            0,
            0
        ));
        n++;
      end
  for (int csign = 0; csign < 2; csign++)
    void'(joint_test_issue(ProfileDense, 3, 2, JointMode2, 1'(csign), 32, MethodRdoq, 1, 0));
  env.wait_idle(300000);
  joint_end("joint_inter", 19);
endtask

// Illegal joint descriptors and the check order against table, size and QP errors
task automatic test_joint_validation();
  dtq_tb_job held;
  dtq_tb_job job;
  joint_begin();

  // Set 1 carries no CbCr table, so every joint job bound to it is a field error
  bring_up();
  void'(issue(ProfileRandom, 3, 3, 0, 30, MethodDz, 0, 1, 31, 1, 1));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode2, 0, 30, MethodDz, 0, 1, 0, 1, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode1, 1, 30, MethodRdoq, 0, 1, 0, 1, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 2, 3, JointMode3, 0, 30, MethodDq, 0, 1, 0, 1, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 6, 3, JointMode2, 0, 30, MethodDz, 0, 1, 0, 1, StatusSizeError
  ));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode2, 0, -13, MethodDz, 0, 1, 0, 1, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode2, 0, 30, MethodDz, 0, 1, 0, 7, StatusTableError
  ));
  env.wait_idle(100000);

  // Set 3 holds the CbCr table
  load_joint(3);
  job = issue(ProfileDense, 3, 3, 0, 30, MethodDq, 0, 1, 31, 1, 3);
  job = joint_test_job(ProfileDense, 3, 3, 0, 1, 30, MethodDq, 0, 1, 0, 3, CompY);
  joint_push(job, StatusOk);
  job = joint_test_job(ProfileDense, 3, 2, 0, 1, 30, MethodRdoq, 0, 0, 0, 3, CompCr);
  joint_push(job, StatusOk);

  // Inter jobs: modes 1 and 3 refused, mode 2 taken
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode1, 0, 30, MethodRdoq, 0, 0, 0, 3, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode3, 1, 30, MethodRdoq, 0, 0, 0, 3, StatusFieldError
  ));
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 1, 30, MethodRdoq, 0, 0, 0, 3, StatusOk));
  void'(joint_test_issue(
      ProfileDense, 2, 2, JointMode1, 0, 30, MethodRdoq, 1, 0, 0, 3, StatusFieldError
  ));

  // Wrong component
  for (int mode = 1; mode <= 3; mode++) begin
    job = joint_test_job(ProfileDense, 3, 3, mode, 0, 30, MethodDz, 0, 1, 0, 3, CompY);
    joint_push(job, StatusFieldError);
    job = joint_test_job(ProfileDense, 3, 3, mode, 1, 30, MethodDz, 0, 1, 0, 3, CompRsvd);
    joint_push(job, StatusFieldError);
    job = joint_test_job(ProfileDense, 3, 3, mode, 0, 30, MethodDz, 0, 1, 0, 3,
                         mode == JointMode3 ? CompCb : CompCr);
    joint_push(job, StatusFieldError);
  end

  // Check order: table and size errors come first, the field error before
  // the QP error. A 64x64 luma job has a legal size, so a joint mode on it is
  // a field error.
  job = joint_test_job(ProfileDense, 3, 3, JointMode3, 0, 30, MethodDz, 0, 1, 0, 9, CompCb);
  joint_push(job, StatusTableError);
  job = joint_test_job(ProfileDense, 3, 6, JointMode3, 0, 30, MethodDz, 0, 1, 0, 3, CompCb);
  joint_push(job, StatusSizeError);
  job = joint_test_job(ProfileDense, 3, 3, JointMode1, 0, 30, MethodDz, 0, 1, 0, 3, CompY);
  job.desc.log2w = 3'd1;
  joint_push(job, StatusSizeError);
  job = joint_test_job(ProfileDense, 6, 6, JointMode1, 0, 30, MethodDz, 0, 1, 0, 3, CompY);
  joint_push(job, StatusFieldError);
  job = joint_test_job(ProfileDense, 3, 3, JointMode3, 0, -13, MethodDz, 0, 1, 0, 3, CompCb);
  joint_push(job, StatusFieldError);
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode1, 0, -13, MethodDz, 0, 0, 0, 3, StatusFieldError
  ));
  void'(joint_test_issue(
      ProfileDense, 3, 3, JointMode2, 0, -13, MethodDz, 0, 1, 0, 3, StatusQpError
  ));
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, -12, MethodDz, 0, 1, 0, 3, StatusOk));
  env.wait_idle(200000);

  // Against a duplicate tag: the field error comes first
  env.src.hold = 1;
  held = joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, 30, MethodRdoq, 0, 1, 0, 3, StatusOk);
  job = joint_test_job(ProfileDense, 3, 3, JointMode1, 0, 30, MethodRdoq, 0, 0, 0, 3, -1,
                       int'(held.desc.tag));
  joint_push(job, StatusFieldError);
  job = joint_test_job(ProfileDense, 3, 3, JointMode2, 1, 30, MethodRdoq, 0, 1, 0, 3, -1,
                       int'(held.desc.tag));
  job.force_status = StatusDupTag;
  joint_push(job, StatusDupTag);
  wait_cycles(200);
  env.src.hold = 0;
  void'(joint_test_issue(ProfileDense, 4, 3, JointMode3, 1, 30, MethodSdh));
  env.wait_idle(100000);
  joint_end("joint_validation", 6);
endtask

// QP -12 and 63 at 10 bits with offsets -2 and +6, 0 and 63 at 8 bits with +3
task automatic test_joint_qp_extremes();
  int sets  [3] = '{3, 4, 5};
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  foreach (sets[k]) begin
    int low = (JointBitDepth[k] == 10) ? -12 : 0;
    if (k > 0) begin
      env.wait_idle(400000);
      load_joint(sets[k]);
    end
    void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, low, MethodDq, 0, 1, 1, sets[k]));
    for (int mode = 1; mode <= 3; mode++)
    for (int method = 0; method < 4; method++) begin
      void'(joint_test_issue(
          ProfileDense, 3, 2 + n % 2, mode, 1'(n % 2), low, method, 0, 1, 0, sets[k]
      ));
      void'(joint_test_issue(
          ProfileDense, 2 + n % 2, 3, mode, 1'(n / 2 % 2), 63, method, 0, 1, 0, sets[k]
      ));
      n++;
    end
    void'(joint_test_issue(
        ProfileFullScale, 3, 3, JointMode1, 0, low, MethodRdoq, 0, 1, 0, sets[k]
    ));
    void'(joint_test_issue(ProfileFullScale, 2, 2, JointMode2, 1, 63, MethodDq, 0, 1, 0, sets[k]));
    void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 63, MethodDz, 1, 1, 0, sets[k]));
    void'(joint_test_issue(ProfileDense, 2, 2, JointMode3, 1, low, MethodDz, 1, 1, 0, sets[k]));
    void'(joint_test_issue(
        ProfileDense, 2, 2, JointMode2, 0, low - 1, MethodDz, 0, 1, 0, sets[k], StatusQpError
    ));
  end
  env.wait_idle(400000);
  joint_end("joint_qp_extremes", 3 * 29);
endtask

// -----------------------------------------------------------------------------
// Joint QP order, worked by hand
// -----------------------------------------------------------------------------
// Both joint images keep the default Cb and Cr tables (Cb[qPi] = 36 at 40
// and qPi - 6 above 43, Cr one above Cb) with zero Cb and Cr offsets
localparam int QpOrderCases = 9;
localparam int QpOrderSet[QpOrderCases] = '{3, 3, 3, 4, 4, 4, 5, 5, 5};
localparam int QpOrderQpY[QpOrderCases] = '{40, 40, 40, 63, 63, 63, 40, 63, 40};
localparam int QpOrderMode[QpOrderCases] = '{2, 1, 3, 2, 1, 3, 2, 2, 1};

// 10 bits, offset -2: CbCr[40] = 30 + floor((6 + 10 * 6) / 12) = 35, 35 - 2 = 33, 33 + 12 = 45
//   (offset first: CbCr[38] = 34, 34 + 12 = 46)
// 10 bits, offset +6: CbCr[63] = 36 + 21 = 57, Clip3(-12, 63, 57 + 6) = 63, 63 + 12 = 75
//   (offset first: CbCr[Clip3(-12, 63, 69)] = 57, 57 + 12 = 69)
// 8 bits, offset +3: CbCr[40] = 35, 35 + 3 = 38 (offset first: CbCr[43] = 37), and
//   CbCr[63] = 57, Clip3(0, 63, 60) = 60 (offset first: CbCr[63] = 57)
// Modes 1 and 3 take Qp'Cb and Qp'Cr, and the wrong value is then Qp'CbCr. At 10 bits
//   Cb[40] = 36 and Cr[40] = 37 give 48 and 49, Cb[63] = 57 and Cr[63] = 58 give 69 and 70,
//   and at 8 bits Cb[40] = 36 gives 36.
localparam int QpOrderExpect[QpOrderCases] = '{45, 48, 49, 75, 69, 70, 38, 60, 36};
localparam int QpOrderWrong[QpOrderCases] = '{46, 45, 45, 69, 75, 75, 37, 57, 38};

// Joint block whose joint coefficient is k steps at chosen positions and
// zero elsewhere, with no orthogonal part
function automatic dtq_tb_job qp_order_job(int set_id, int qp, int mode, bit csign, int method,
                                           int qp_prime, bit slice_start);
  /*verilator no_inline_task*/
  int places[6] = '{0, 1, 8, 9, 18, 27};
  real steps[6] = '{2.0, 1.0, 1.0, 2.0, 1.0, 1.0};
  int s = csign ? -1 : 1;
  dtq_tb_job job = joint_test_job(
      ProfileZero, 3, 3, mode, csign, qp, method, 0, 1, slice_start, set_id
  );
  real step = joint_step(job.desc, bit_depth_of(set_id), qp_prime);
  foreach (places[i]) begin
    int target = 2 * ($rtoi(steps[i] * step / 2.0 + 0.5));
    if (target > 30000) target = 30000;
    if (i % 2 == 1) target = -target;
    case (mode)
      2: begin
        job.coef[places[i]]    = shortint'(target);
        job.coef_cr[places[i]] = shortint'(s * target);
      end
      3: begin
        job.coef_cr[places[i]] = shortint'(target);
        job.coef[places[i]]    = shortint'(s * target / 2);
      end
      default: begin
        job.coef[places[i]]    = shortint'(target);
        job.coef_cr[places[i]] = shortint'(s * target / 2);
      end
    endcase
  end
  return job;
endfunction

// The reconstruction must follow the hand-worked Qp' and not the offset-first one
function automatic void qp_order_check(dtq_tb_job job, int expect_qp, int wrong_qp);
  /*verilator no_inline_task*/
  dtq_tb_block_t right;
  dtq_tb_block_t wrong;
  dtq_metric_t   got;
  int            checked = 0;
  int            differ = 0;
  if (!job.met_done || job.tables == null) begin
    dtq_tb_log::error($sformatf("qp_order: no result, %s", joint_name(job)));
    return;
  end
  got = dtq_tb_scoreboard::unpack_metric(job.got_metric);
  if (got.status != StatusOk) begin
    dtq_tb_log::error($sformatf("qp_order: status %0d, %s", got.status, joint_name(job)));
    return;
  end
  if (joint_step_qp(job.tables, job.desc) != expect_qp)
    dtq_tb_log::error($sformatf(
                      "qp_order: derivation gives Qp' %0d, worked by hand %0d, %s",
                      joint_step_qp(
                          job.tables, job.desc
                      ),
                      expect_qp,
                      joint_name(
                          job
                      )
                      ));
  joint_decode(job.tables.bit_depth, job, expect_qp, job.got_level, right);
  joint_decode(job.tables.bit_depth, job, wrong_qp, job.got_level, wrong);
  for (int i = 0; i < job.count; i++) begin
    if (job.got_level[i] == 0) continue;
    checked++;
    if (right[i] != wrong[i]) differ++;
    if (job.got_recon[i] != right[i])
      dtq_tb_log::error($sformatf(
                        "qp_order: level %0d at %0d reconstructs to %0d, Qp' %0d gives %0d (offset first %0d gives %0d), %s",
                        job.got_level[i],
                        i,
                        job.got_recon[i],
                        expect_qp,
                        right[i],
                        wrong_qp,
                        wrong[i],
                        joint_name(
                            job
                        )
                        ));
  end
  if (checked < 3 || differ == 0)
    dtq_tb_log::error($sformatf(
                      "qp_order: %0d nonzero levels, %0d of them tell Qp' %0d from %0d, %s",
                      checked,
                      differ,
                      expect_qp,
                      wrong_qp,
                      joint_name(
                          job
                      )
                      ));
endfunction

task automatic test_joint_qp_order();
  dtq_tb_job    jobs         [$];
  int           cases        [$];
  int           methods      [3] = '{MethodDz, MethodRdoq, MethodDq};
  dtq_tb_tables t;
  int           current = -1;
  joint_begin();
  bring_up_joint(3);
  for (int c = 0; c < QpOrderCases; c++) begin
    bit first = QpOrderSet[c] != current;
    if (first && current >= 0) begin
      env.wait_idle(200000);
      load_joint(QpOrderSet[c]);
    end
    current = QpOrderSet[c];

    // The hand working holds for these tables only
    t       = env.sb.sets[current];
    if (t == null || t.cb_offset != 0 || t.cr_offset != 0 ||
          t.chroma_qp[0][40+6*(t.bit_depth-8)] != 36 || t.chroma_qp[1][40+6*(t.bit_depth-8)] != 37 ||
          t.chroma_qp[0][63+6*(t.bit_depth-8)] != 57 || t.chroma_qp[1][63+6*(t.bit_depth-8)] != 58)
      dtq_tb_log::error(
          $sformatf(
          "qp_order: set %0d does not hold the tables the expected Qp' was worked from", current));
    for (int m = 0; m < 3; m++)
    for (int csign = 0; csign < 2; csign++) begin
      dtq_tb_job job = qp_order_job(
          current,
          QpOrderQpY[c],
          QpOrderMode[c],
          1'(csign),
          methods[m],
          QpOrderExpect[c],
          first && m == 0 && csign == 0
      );
      joint_push(job, StatusOk, 0);
      jobs.push_back(job);
      cases.push_back(c);
    end
  end
  env.wait_idle(200000);
  foreach (jobs[i]) qp_order_check(jobs[i], QpOrderExpect[cases[i]], QpOrderWrong[cases[i]]);
  joint_end("joint_qp_order", QpOrderCases * 6);
endtask

// -----------------------------------------------------------------------------
// Lambda with a nonzero joint offset
// -----------------------------------------------------------------------------
// The generic check holds J to the twin's lambda. Here mode 2 jobs must also
// tell that lambda from the one at Qp'CbCr, so the test can see a fault.
task automatic test_joint_lambda();
  int        qps      [3] = '{30, 40, 50};
  int        sets     [2] = '{3, 5};
  dtq_tb_job jobs     [$];
  int        told = 0;
  int        n = 0;
  joint_begin();
  bring_up_joint(3);
  foreach (sets[k]) begin
    if (k > 0) begin
      env.wait_idle(300000);
      load_joint(sets[k]);
    end
    void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, 30, MethodDq, 0, 1, 1, sets[k]));
    foreach (qps[q])
    for (int mode = 1; mode <= 3; mode++)
    for (int csign = 0; csign < 2; csign++) begin
      jobs.push_back(joint_test_issue(
                     ProfileDense,
                     2 + n % 3,
                     3 + n % 2,
                     mode,
                     1'(csign),
                     qps[q],
                     n % 4,
                     0,
                     1,
                     0,
                     sets[k],
                     StatusOk
                     ));
      n++;
    end
  end
  env.wait_idle(300000);

  // Lambda at Qp'CbCr, from the ordinary Cb job whose Qp'Cb equals it
  foreach (jobs[i]) begin
    dtq_tb_job       job = jobs[i];
    dtq_tb_tables    t = job.tables;
    dtq_metric_t     got;
    longint unsigned lambda_cb;
    longint unsigned lambda_joint = 0;
    bit              found = 0;
    int              target;
    int              offset;
    if (job.desc.joint != JointMode2 || t == null || !job.met_done) continue;
    got    = dtq_tb_scoreboard::unpack_metric(job.got_metric);
    target = joint_step_qp(t, job.desc);
    offset = 6 * (t.bit_depth - 8);
    for (int qp = -offset; qp <= 63 && !found; qp++) begin
      dtq_desc_t d = job.desc;
      d.qp    = 7'(qp);
      d.joint = JointNone;
      if (dtq_tb_decoder::job_qp(t, d) == target) begin
        dtq_tb_job twin = new(d);
        found        = 1;
        lambda_joint = dtq_tb_model::lambda(twin, int'(d.table_set));
      end
    end
    lambda_cb = joint_twin_lambda(job, CompCb);
    if (found && lambda_joint != lambda_cb && got.rate != 0) told++;
  end
  $display("NOTE: joint_lambda: %0d mode 2 jobs with a Cb lambda apart from the Qp'CbCr lambda",
           told);
  if (told < 6)
    dtq_tb_log::error(
        $sformatf(
        "joint_lambda: %0d mode 2 jobs tell the Cb lambda from the Qp'CbCr one, expected 6", told));
  joint_end("joint_lambda", 2 * 19);
endtask

// -----------------------------------------------------------------------------
// Saturation
// -----------------------------------------------------------------------------
// Every position of the block takes the pair (a, b), or only raster position 5
function automatic dtq_tb_job saturation_job(int log2w, int log2h, int mode, bit csign, int qp,
                                             int method, int a, int b, bit one_place);
  /*verilator no_inline_task*/
  dtq_tb_job job = joint_test_job(
      one_place ? ProfileRandom : ProfileZero, log2w, log2h, mode, csign, qp, method
  );
  for (int i = 0; i < job.count; i++) begin
    if (one_place && i != 5) continue;
    job.coef[i]    = shortint'(a);
    job.coef_cr[i] = shortint'(b);
  end
  return job;
endfunction

task automatic test_joint_saturation();
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode1, 0, 30, MethodDz, 0, 1, 1));

  // Modes 1 and 3: equal signs for CSign +1, opposite for -1 (4a + 2sb = 180000 and more)
  for (int mode = 1; mode <= 3; mode += 2)
    for (int method = 0; method < 4; method++) begin
      int qp = (method % 2 == 0) ? -12 : 30;
      joint_push(saturation_job(2, 2, mode, 0, qp, method, 30000, 30000, 0), StatusOk, 1);
      joint_push(saturation_job(3, 3, mode, 0, qp, method, 32767, 32767, 0), StatusOk, 1);
      joint_push(saturation_job(3, 2, mode, 0, qp, method, -32768, -32768, 0), StatusOk, 1);
      joint_push(saturation_job(2, 3, mode, 1, qp, method, 30000, -30000, 0), StatusOk, 1);
      joint_push(saturation_job(3, 3, mode, 1, qp, method, -32768, 32767, 1), StatusOk, 1);

      // Boundary: 4 x 27306 + 2 x 27306 gives 32767, one more gives 32768
      joint_push(saturation_job(2, 2, mode, 0, qp, method, 27306, 27306, 0), StatusOk, 0);
      joint_push(saturation_job(2, 2, mode, 0, qp, method, 27307, 27307, 1), StatusOk, 1);
    end

  // Mode 2 never saturates: its one clipped value, at a - b = 65535 with
  // CSign -1, keeps its remainder
  for (int method = 0; method < 4; method++) begin
    int qp = (method % 2 == 0) ? -12 : 30;
    joint_push(saturation_job(2, 2, JointMode2, 1, qp, method, 32767, -32768, 0), StatusOk, 0);
    joint_push(saturation_job(3, 3, JointMode2, 1, qp, method, 32767, -32768, 1), StatusOk, 0);
    joint_push(saturation_job(2, 2, JointMode2, 0, qp, method, 32767, 32767, 0), StatusOk, 0);
    joint_push(saturation_job(2, 2, JointMode2, 1, qp, method, -32768, 32767, 0), StatusOk, 0);
    joint_push(saturation_job(2, 2, JointMode2, 0, qp, method, -32768, -32768, 0), StatusOk, 0);
  end

  // A clean block right after each saturated one
  for (int mode = 1; mode <= 3; mode++) begin
    joint_push(saturation_job(4, 4, mode, 1'(n), 30, MethodDq, 32767, 32767, 0), StatusOk, -1);
    void'(joint_test_issue(ProfileDense, 4, 4, mode, 1'(n), 30, MethodDq, 0, 1, 0, 3, StatusOk));
    n++;
  end
  env.wait_idle(300000);
  joint_end("joint_saturation", 1 + 2 * 4 * 7 + 4 * 5 + 6);
endtask

// -----------------------------------------------------------------------------
// Sparse blocks with sub-threshold coefficients above the last possible CG
// -----------------------------------------------------------------------------
// Cb and Cr at a fifth of the step, one joint coefficient of three steps at
// scan position 5. With cancel set, the tiles beyond CG 0 also hold Cb and
// Cr of three steps that cancel in the joint coefficient, so only the
// orthogonal total sees them.
function automatic dtq_tb_job sparse_job(int log2w, int log2h, int mode, bit csign, int method,
                                         int qp, bit cancel);
  /*verilator no_inline_task*/
  int        order                                                                    [$];
  int        s = csign ? -1 : 1;
  dtq_tb_job job = joint_test_job(ProfileZero, log2w, log2h, mode, csign, qp, method);
  real       step;
  int        big;
  step = joint_step(job.desc, 10, joint_step_qp(env.sb.sets[3], job.desc));
  big  = 2 * $rtoi(1.5 * step);
  if (big > 16000) big = 16000;
  scan_order(job.width, job.height, order);
  for (int k = 0; k < job.count; k++) begin
    int i = order[k];
    job.coef[i] = shortint
        '($urandom_range(2) == 0 ? 0 : $rtoi(step * 0.2) - $urandom_range($rtoi(step * 0.4)));
    job.coef_cr[i] = shortint
        '($urandom_range(2) == 0 ? 0 : $rtoi(step * 0.2) - $urandom_range($rtoi(step * 0.4)));
    if (cancel && k >= 16 && k % 3 == 0) begin
      case (mode)
        2: begin
          job.coef[i]    = shortint'(big);
          job.coef_cr[i] = shortint'(-s * big);
        end
        3: begin
          job.coef_cr[i] = shortint'(big / 2);
          job.coef[i]    = shortint'(-s * big);
        end
        default: begin
          job.coef[i]    = shortint'(big / 2);
          job.coef_cr[i] = shortint'(-s * big);
        end
      endcase
    end
  end
  begin
    int i = order[5];
    int target = 2 * $rtoi(1.5 * step);
    if (target > 30000) target = 30000;
    case (mode)
      2: begin
        job.coef[i]    = shortint'(target);
        job.coef_cr[i] = shortint'(s * target);
      end
      3: begin
        job.coef_cr[i] = shortint'(target);
        job.coef[i]    = shortint'(s * target / 2);
      end
      default: begin
        job.coef[i]    = shortint'(target);
        job.coef_cr[i] = shortint'(s * target / 2);
      end
    endcase
  end
  return job;
endfunction

task automatic test_joint_sparse();
  int n = 0;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileSubThreshold, 3, 3, JointMode2, 0, 30, MethodRdoq, 0, 1, 1));
  for (int mode = 1; mode <= 3; mode++)
    for (int csign = 0; csign < 2; csign++)
      for (int method = 0; method < 4; method++) begin
        joint_push(sparse_job(3 + n % 3, 3 + (n / 3) % 3, mode, 1'(csign), method, 28 + n % 8, n % 2
                   ), StatusOk);
        n++;
      end
  env.wait_idle(400000);
  joint_end("joint_sparse", 25);
endtask

// -----------------------------------------------------------------------------
// Framing of joint blocks
// -----------------------------------------------------------------------------
task automatic test_joint_framing();
  dtq_tb_job        job;
  dtq_tb_job        good;
  dtq_tb_job        rogue;
  logic      [31:0] count;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDz, 0, 1, 1));
  env.wait_idle(20000);
  env.apb.write(RegCntTidMismatch, 0);
  env.apb.write(RegCntLenError, 0);

  // TLAST on the third beat of an 8x8 joint block (a Cb beat), then on its first
  job              = joint_test_job(ProfileDense, 3, 3, JointMode1, 0, 30, MethodRdoq);
  job.coef_beats   = 3;
  job.force_status = StatusLenError;
  joint_push(job, StatusLenError);
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode1, 0, 30, MethodRdoq, 0, 1, 0, 3, StatusOk));
  job              = joint_test_job(ProfileDense, 4, 4, JointMode3, 1, 30, MethodDq);
  job.coef_beats   = 1;
  job.force_status = StatusLenError;
  joint_push(job, StatusLenError);
  void'(joint_test_issue(ProfileDense, 4, 4, JointMode3, 1, 30, MethodDq, 0, 1, 0, 3, StatusOk));
  env.wait_idle(50000);

  // The next block's TUSER beat closes a joint block after its third beat (a Cb beat)
  job              = joint_test_job(ProfileDense, 3, 3, JointMode2, 1, 30, MethodSdh);
  job.coef_beats   = 3;
  job.coef_open    = 1;
  job.force_status = StatusLenError;
  joint_push(job, StatusLenError);
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 1, 30, MethodSdh, 0, 1, 0, 3, StatusOk));
  env.wait_idle(50000);

  // Wrong TID on the first beat of a joint block, then the right block
  env.src.hold = 1;
  good = joint_test_issue(ProfileDense, 3, 3, JointMode3, 0, 30, MethodDq, 0, 1, 0, 3, StatusOk);
  wait_cycles(100);
  rogue          = joint_test_job(ProfileDense, 3, 3, JointMode3, 0, 30, MethodDq);
  rogue.coef_tid = good.desc.tag + 8'd1;
  env.src.blocks = new();
  env.src.push(rogue);
  env.src.push(good);
  env.src.hold = 0;
  env.wait_idle(50000);
  void'(joint_test_issue(ProfileDense, 5, 5, JointMode1, 1, 32, MethodDq, 0, 1, 0, 3, StatusOk));
  env.wait_idle(50000);

  env.apb.read(RegCntTidMismatch, count);
  if (count != 1) dtq_tb_log::error($sformatf("CNT_TID_MISMATCH %0d, expected 1", count));
  env.apb.read(RegCntLenError, count);
  if (count != 3) dtq_tb_log::error($sformatf("CNT_LEN_ERROR %0d, expected 3", count));
  joint_end("joint_framing", 6);
endtask

// A reset while a joint block streams with its Cb beat held, the source going on
task automatic test_joint_reset_mid_block();
  dtq_tb_job job;
  int        result;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode2, 0, 30, MethodDq, 0, 1, 1));
  for (int i = 0; i < 4; i++)
    void'(joint_test_issue(ProfileDense, 4, 4, 1 + i % 3, 1'(i), 30, i % 4));

  // The source waits before beat 9 (a Cr beat), so the Cb beat before it is held
  job            = joint_test_job(ProfileDense, 4, 4, JointMode1, 0, 30, MethodDq);
  job.pause_beat = 9;
  job.pause_hold = 1;
  env.issuer.push(job);
  begin
    longint deadline = now() + 40000;
    while (!(env.src.busy && job.first_coef_cycle >= 0 && !tb_if.coef_tvalid) && now() < deadline)
    @(negedge clk);
    if (now() >= deadline) dtq_tb_log::error("joint_reset_mid_block: block never paused");
  end
  wait_cycles(3);
  env.reset(6, 1);
  job.pause_hold = 0;
  joint_begin();
  wait_cycles(3);
  env.load(make_joint_set(3), 3, result);
  if (result != LoadOk) dtq_tb_log::error($sformatf("reload gave %0d", result));

  // Good joint blocks, the first with the held block's mode and the stale tag
  job = joint_test_job(ProfileDense, 4, 4, JointMode1, 0, 30, MethodDq, 0, 1, 1, 3, -1,
                       int'(job.desc.tag));
  joint_push(job, StatusOk);
  for (int i = 0; i < 9; i++)
    void'(joint_test_issue(
        ProfileDense,
        2 + i % 4,
        5 - i % 4,
        1 + i % 3,
        1'(i / 3),
        26 + i,
        i % 4,
        0,
        1,
        0,
        3,
        StatusOk
    ));
  env.wait_idle(300000);
  joint_end("joint_reset_mid_block", 10);
endtask

// Cancel of a joint job while its Cr beats arrive, and of the one behind it
task automatic test_joint_cancel();
  dtq_tb_job        victim;
  dtq_tb_job        behind;
  logic      [31:0] count;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDz, 0, 1, 1));
  env.wait_idle(20000);
  env.apb.write(RegCntCancelDone, 0);
  env.apb.write(RegCntCancelDrop, 0);

  for (int round = 0; round < 3; round++) begin
    int mode = 1 + round;
    victim            = joint_test_job(ProfileDense, 4, 4, mode, 1'(round), 30, round + 1);
    victim.pause_beat = 9 + 4 * round;
    victim.pause_hold = 1;
    joint_push(victim, StatusCancelled);
    behind = joint_test_issue(ProfileDense, 3, 4, mode, 1'(round), 30, MethodDq, 0, 1, 0, 3,
                              StatusCancelled);
    begin
      longint deadline = now() + 20000;
      while (!(victim.first_coef_cycle >= 0 && behind.accept_cycle >= 0 && !tb_if.coef_tvalid) &&
               now() < deadline)
      @(negedge clk);
      if (now() >= deadline) dtq_tb_log::error("joint_cancel: victim block never paused");
    end
    env.issuer.cancel(victim.desc.tag, victim, 0, 0);
    env.issuer.cancel(behind.desc.tag, behind, 0, 0);
    while (!behind.cancel_sent) @(negedge clk);
    wait_cycles(20);
    victim.pause_hold = 0;
    void'(joint_test_issue(ProfileDense, 4, 3, mode, 1'(round), 30, round, 0, 1, 0, 3, StatusOk));
    env.wait_idle(100000);
  end
  env.apb.read(RegCntCancelDone, count);
  if (count != 6) dtq_tb_log::error($sformatf("CNT_CANCEL_DONE %0d, expected 6", count));
  env.apb.read(RegCntCancelDrop, count);
  if (count != 0) dtq_tb_log::error($sformatf("CNT_CANCEL_DROP %0d, expected 0", count));
  joint_end("joint_cancel", 4);
endtask

// -----------------------------------------------------------------------------
// Slice-start swaps between a bank with the joint table and one without
// -----------------------------------------------------------------------------
// BANKn_JOINT in STATUS against the set each bank holds ready
task automatic expect_joint_bits(string what);
  logic [31:0] value;
  env.apb.read(RegStatus, value);
  for (int b = 0; b < NumBanks; b++) begin
    bit want = env.sb.bank_state[b] == BankReady && joint_index(env.sb.bank_set[b]) >= 0;
    if (value[2+8*b] !== want)
      dtq_tb_log::error($sformatf(
                        "%s: STATUS 0x%08x, BANK%0d_JOINT %b, bank holds set %0d (state %0d)",
                        what,
                        value,
                        b,
                        value[2+8*b],
                        env.sb.bank_set[b],
                        env.sb.bank_state[b]
                        ));
  end
endtask

task automatic test_joint_table_swap();
  int result;
  joint_begin();
  bring_up_joint(3);
  expect_joint_bits("after the LOAD of set 3");

  // Joint jobs of set 3 in flight while set 1 becomes active
  env.set_ready(ReadyStall);
  void'(joint_test_issue(ProfileDense, 4, 4, JointMode2, 0, 30, MethodDq, 0, 1, 1, 3, StatusOk));
  for (int i = 0; i < 8; i++)
    void'(joint_test_issue(
        ProfileDense, 4, 4, 1 + i % 3, 1'(i % 2), 30, i % 4, 0, 1, 0, 3, StatusOk
    ));
  env.load(make_set(1, 10), 1, result);
  if (result != LoadOk) dtq_tb_log::error($sformatf("LOAD of set 1 gave %0d", result));
  expect_joint_bits("sets 3 and 1 ready");
  env.apb.write(RegStatus, 32'h0008_0000);
  void'(issue(ProfileDense, 4, 4, 1, 30, MethodDq, 0, 1, 31, 1, 1));
  for (int i = 0; i < 6; i++) begin
    void'(joint_test_issue(
        ProfileDense, 4, 3, 1 + i % 3, 1'(i % 2), 30, i % 4, 0, 1, 0, 1, StatusFieldError
    ));
    void'(issue(ProfileDense, 4, 3, 1 + i % 2, 30, i % 4, 0, 1, 31, 0, 1));
  end
  wait_cycles(2000);
  env.set_ready(ReadyNinety);
  env.wait_idle(300000);
  expect_reg(RegStatus, 32'h0008_0000, 32'h0008_0000, "swap to set 1 seen");

  // Back to set 3, then set 4 over set 1 with set 3's joint jobs in flight
  void'(joint_test_issue(ProfileDense, 3, 3, JointMode3, 1, 30, MethodRdoq, 0, 1, 1, 3, StatusOk));
  env.set_ready(ReadyStall);
  for (int i = 0; i < 8; i++)
    void'(joint_test_issue(
        ProfileDense, 4, 4, 1 + i % 3, 1'(i / 4), 34, i % 4, 0, 1, 0, 3, StatusOk
    ));
  load_joint(4);
  expect_joint_bits("sets 3 and 4 ready");
  env.apb.write(RegStatus, 32'h0008_0000);
  for (int i = 0; i < 8; i++)
    void'(joint_test_issue(
        ProfileDense, 4, 4, 1 + i % 3, 1'(i / 4), 34, i % 4, 0, 1, i == 0, 4, StatusOk
    ));
  wait_cycles(2000);
  env.set_ready(ReadyNinety);
  env.wait_idle(300000);
  expect_reg(RegStatus, 32'h0008_0000, 32'h0008_0000, "swap to set 4 seen");
  expect_joint_bits("at the end");
  joint_end("joint_table_swap", 26);
endtask

// Residence of a dense joint 32x32 in an idle design, from its last Cr beat
task automatic test_joint_residence_32x32();
  longint accepts          [ArrivalPhases] = '{-1, -1};
  longint worst_entry = -1;
  longint worst_exit = -1;
  joint_begin();
  bring_up_joint(3);
  env.set_ready(ReadyAlways);
  void'(joint_test_issue(ProfileRandom, 2, 2, JointMode2, 0, 30, MethodDq, 0, 1, 1));
  env.wait_idle(20000);
  for (int phase = 0; phase < ArrivalPhases; phase++) begin
    dtq_tb_job job;
    longint    entry;
    longint    exit_cycles;
    wait_arrival_phase(phase);
    job = joint_test_issue(ProfileDense, 5, 5, JointMode2, 1'(phase), 30, MethodDq, 0, 1, 0, 3,
                           StatusOk);
    env.wait_idle(20000);
    accepts[phase] = job.accept_cycle;
    if (job.last_coef_cycle - job.first_coef_cycle + 1 < 2 * job.tiles)
      dtq_tb_log::error($sformatf(
                        "joint_residence_32x32 phase %0d: input took %0d cycles for %0d beats",
                        phase,
                        job.last_coef_cycle - job.first_coef_cycle + 1,
                        2 * job.tiles
                        ));
    if (!check_residence(
            $sformatf("joint_residence_32x32 phase %0d", phase), job, entry, exit_cycles
        ))
      continue;
    $display(
        "MEASURE: joint_residence_32x32 phase %0d, last Cr beat to first loop position %0d cycles (budget %0d), last loop position to metric beat %0d cycles, descriptor to metric beat %0d cycles",
        phase, entry, EntryBudget, exit_cycles, job.met_cycle - job.accept_cycle);
    if (entry > worst_entry) worst_entry = entry;
    if (exit_cycles > worst_exit) worst_exit = exit_cycles;
  end
  check_arrival_phases("joint_residence_32x32", accepts);
  $display(
      "MEASURE: joint_residence_32x32 seed %0d, worse of both phases: last Cr beat to first loop position %0d cycles (budget %0d), last loop position to metric beat %0d cycles",
      seed, worst_entry, EntryBudget, worst_exit);
  joint_end("joint_residence_32x32", 3);
endtask

// -----------------------------------------------------------------------------
// Remainder of the joint coefficient
// -----------------------------------------------------------------------------
// Joint block with the same Cb and Cr at every position
function automatic dtq_tb_job joint_flat_job(int log2w, int log2h, int mode, bit csign, int qp,
                                             int method, int a, int b, bit ts = 0);
  /*verilator no_inline_task*/
  dtq_tb_job job = joint_test_job(ProfileZero, log2w, log2h, mode, csign, qp, method, ts);
  for (int i = 0; i < job.count; i++) begin
    job.coef[i]    = shortint'(a);
    job.coef_cr[i] = shortint'(b);
  end
  return job;
endfunction

// Luma QP of a joint job whose step QP is the given Qp', or -99 when none is
function automatic int joint_qp_for_step(dtq_tb_tables t, dtq_desc_t d, int qp_prime);
  /*verilator no_inline_task*/
  for (int qp = -6 * (t.bit_depth - 8); qp <= 63; qp++) begin
    dtq_desc_t probe = d;
    probe.qp = 7'(qp);
    if (joint_step_qp(t, probe) == qp_prime) return qp;
  end
  dtq_tb_log::error($sformatf("no luma QP gives a step QP of %0d", qp_prime));
  return -99;
endfunction

// Every emitted level and reconstruction of a job against one value each
function automatic void joint_expect_flat(string name, dtq_tb_job job, int level, int recon);
  /*verilator no_inline_task*/
  for (int i = 0; i < job.count; i++)
  if (job.got_level[i] != level || job.got_recon[i] != recon) begin
    dtq_tb_log::error($sformatf(
                      "%s: level %0d recon %0d at %0d, the hand case needs %0d and %0d, %s",
                      name,
                      job.got_level[i],
                      job.got_recon[i],
                      i,
                      level,
                      recon,
                      joint_name(
                          job
                      )
                      ));
    return;
  end
endfunction

// The four worked blocks of the specification. Per position, with r the
// joint reconstruction:
//   mode 2, s = +1, a = 1, b = 0: t = 1, c' = 1, rho = -1, u = 1, r = 0:
//     E 1, P 2 x 2 x (-1) x 1 + 1 = -3, Q 0, orth 1; 16 positions give
//     D = (4 x 16 - 48 - 0 + 16) / 2 = 16, the error 16 x (1 + 0)
//   mode 2, s = -1, a = 1, b = 0: t = 1, the same, D = 16
//   mode 1, s = +1, a = 1, b = 0: t = 4, c' = 1, rho = -1, u = 1, r = 0:
//     E 1, P 2 x 5 x (-1) x 1 + 1 = -9, Q 0, orth 1;
//     D = (25 x 16 - 144 - 0 + 4 x 16) / 20 = 16, the error 16 x (1 + 0)
//   mode 3, s = -1, a = 1, b = 2: t = 8 - 2 = 6, c' = 1, rho = 1, u = 4, r = 2:
//     E 1, P 2 x 5 x 1 x 1 + 1 = 11, Q 2, orth 16; rCr = 2, rCb = -1,
//     error (1 + 1)^2 + 0 = 4; D = (25 x 16 + 176 - 320 + 4 x 256) / 20 = 64
// Levels are 0 in the first three at QP 30 under every method (x is below a
// hundredth of a step). The fourth is a transform-skip 4x4 at Qp'Cr 10, where
// the step is 16 x 64 x 2 / 2^10 = 2, x = 1.2 is 0.6 steps, and DZ with an
// intra dead-zone offset of 256/512 takes floor(0.6 + 0.5) = 1, so r = 2.
localparam int WorkedCases = 4;
localparam int WorkedMode[WorkedCases] = '{2, 2, 1, 3};
localparam bit WorkedSign[WorkedCases] = '{0, 1, 0, 1};
localparam int WorkedCb[WorkedCases] = '{1, 1, 1, 1};
localparam int WorkedCr[WorkedCases] = '{0, 0, 0, 2};
localparam int WorkedE[WorkedCases] = '{1, 1, 1, 1};
localparam int WorkedP[WorkedCases] = '{-3, -3, -9, 11};
localparam int WorkedQ[WorkedCases] = '{0, 0, 0, 2};
localparam int WorkedOrth[WorkedCases] = '{1, 1, 1, 16};
localparam int WorkedLevel[WorkedCases] = '{0, 0, 0, 1};
localparam int WorkedRecon[WorkedCases] = '{0, 0, 0, 2};
localparam int WorkedD[WorkedCases] = '{16, 16, 16, 64};
localparam int WorkedStepQp = 10;

task automatic test_joint_d_worked();
  dtq_tb_job jobs [$];
  int        cases[$];
  joint_begin();
  bring_up_joint(3);
  env.apb.write(RegDzOffset, {7'd0, 9'd85, 7'd0, 9'd256});
  dtq_tb_model::set_dz(256, 85);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDz, 0, 1, 1));
  for (int c = 0; c < WorkedCases; c++) begin
    if (WorkedMode[c] == JointMode3) begin
      dtq_tb_job job = joint_flat_job(
          2, 2, WorkedMode[c], WorkedSign[c], 30, MethodDz, WorkedCb[c], WorkedCr[c], 1
      );
      job.desc.qp = 7'(joint_qp_for_step(env.sb.sets[3], job.desc, WorkedStepQp));
      joint_push(job, StatusOk, 0);
      jobs.push_back(job);
      cases.push_back(c);
    end else begin
      for (int method = 0; method < 4; method++) begin
        dtq_tb_job job = joint_flat_job(
            2, 2, WorkedMode[c], WorkedSign[c], 30, method, WorkedCb[c], WorkedCr[c]
        );
        joint_push(job, StatusOk, 0);
        jobs.push_back(job);
        cases.push_back(c);
      end
    end
  end
  env.wait_idle(100000);

  foreach (jobs[i]) begin
    dtq_tb_job   job = jobs[i];
    int          c = cases[i];
    dtq_metric_t got;
    longint      error;
    longint      formula;
    longint      e;
    longint      p;
    longint      q;
    longint      orth;
    bit          sat;
    if (!job.met_done) continue;
    got = dtq_tb_scoreboard::unpack_metric(job.got_metric);
    joint_expect_flat("joint_d_worked", job, WorkedLevel[c], WorkedRecon[c]);
    dtq_tb_joint::distortion(job, job.got_recon, error, formula, sat, e, p, q, orth);
    if (e != 16 * WorkedE[c] || p != 16 * WorkedP[c] || q != 16 * WorkedQ[c] ||
          orth != 16 * WorkedOrth[c] || error != WorkedD[c] || formula != WorkedD[c])
      dtq_tb_log::error($sformatf(
                        "joint_d_worked case %0d: testbench gives E %0d P %0d Q %0d orth %0d, D %0d, error %0d, the hand working %0d %0d %0d %0d and %0d, %s",
                        c,
                        e,
                        p,
                        q,
                        orth,
                        formula,
                        error,
                        16 * WorkedE[c],
                        16 * WorkedP[c],
                        16 * WorkedQ[c],
                        16 * WorkedOrth[c],
                        WorkedD[c],
                        joint_name(
                            job
                        )
                        ));
    if (got.status == StatusOk && got.distortion != DistW'(WorkedD[c]))
      dtq_tb_log::error($sformatf(
                        "joint_d_worked case %0d: D %0d, worked by hand %0d, %s",
                        c,
                        got.distortion,
                        WorkedD[c],
                        joint_name(
                            job
                        )
                        ));
    else if (got.status == StatusOk)
      $display(
          "NOTE: joint_d_worked case %0d: D %0d as worked by hand, %s",
          c,
          got.distortion,
          joint_name(
              job
          )
      );
  end
  joint_end("joint_d_worked", 1 + 3 * 4 + 1);
endtask

// -----------------------------------------------------------------------------
// Joint chains over freed coefficient-buffer pages
// -----------------------------------------------------------------------------
// A 32x32 takes a slot. Once it has issued LongLead positions, eleven 32x32
// jobs take the other slots, a first joint job takes the second entry of the
// first slot, and eleven luma jobs take the second entries of the others.
// Their blocks are in before the first 32x32 ends. They hold every page and
// 24 of the 32 ring entries, so the joint chain behind them runs in the
// first slot and each of its jobs is admitted on pages that an earlier job
// has just returned. Its block then overwrites those pages while the job
// that returned them is still in its lane.
localparam int LongLead = 450;
localparam int ChainPagesWaves = 4;
localparam int ChainPagesJobs = 12;
localparam int ChainPagesLeast = 2;

// Cycles between a job's return of its pages and its loop positions: a
// one-tile job is read just before its first position, and the last tile of
// a larger one no earlier than a few tiles before its last position
localparam int ReleaseOneTile = 16;
localparam int ReleaseLastTile = 112;

function automatic int job_pages(dtq_tb_job job);
  /*verilator no_inline_task*/
  return (job.tiles + 15) / 16;
endfunction

// Earliest cycle at which a job can have returned its pages
function automatic longint release_low(dtq_tb_job job);
  /*verilator no_inline_task*/
  if (job.tiles == 1) return job.first_pos_cycle - ReleaseOneTile;
  return job.last_pos_cycle - ReleaseLastTile;
endfunction

// Chain jobs written over pages that another chain job had just returned,
// before that job's traceback hand-off. The jobs are in issue order, sent
// back to back, so a descriptor is admitted in the cycle the next one is
// taken. If at that cycle the pages held for certain by earlier jobs leave
// only the new job's, its pages are the ones returned last, by the job that
// returned its pages last.
function automatic void chain_page_reuse(ref dtq_tb_job all[$], ref dtq_tb_job chain[$],
                                         ref int reused[2]);
  /*verilator no_inline_task*/
  for (int n = 0; n + 1 < all.size(); n++) begin
    dtq_tb_job job = all[n];
    dtq_tb_job owner = null;
    longint    admitted = all[n+1].accept_cycle;
    int        held = 0;
    bit        in_chain = 0;
    bit        owner_in_chain = 0;
    foreach (chain[k]) if (chain[k] == job) in_chain = 1;
    if (!in_chain || admitted < 0 || job.first_coef_cycle < 0) continue;
    foreach (all[k]) begin
      dtq_tb_job other = all[k];
      if (other == job || other.accept_cycle < 0 || other.accept_cycle >= admitted) continue;
      if (other.last_pos_cycle < 0 || release_low(other) > admitted) begin
        held += job_pages(other);
      end else if (owner == null || release_low(other) > release_low(owner)) begin
        owner = other;
      end
    end
    if (held + job_pages(job) != NumPages || owner == null) continue;
    foreach (chain[k]) if (chain[k] == owner) owner_in_chain = 1;
    if (!owner_in_chain || owner.tb_push_cycle < 0 || owner.tb_push_cycle <= job.first_coef_cycle)
      continue;
    reused[owner.tiles>1]++;
    $display(
        "NOTE: joint_chain_pages: %s admitted at cycle %0d on the pages of %s (returned from cycle %0d on), block written at cycles %0d to %0d, before that job's traceback hand-off at %0d",
        job.name(), admitted, owner.name(), release_low(owner), job.first_coef_cycle,
        job.last_coef_cycle, owner.tb_push_cycle);
  end
endfunction

task automatic test_joint_chain_pages();
  int reused      [2] = '{0, 0};
  int in_slot = 0;
  int total = 0;
  joint_begin();
  bring_up_joint(3);
  env.set_ready(ReadyNinety);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDq, 0, 1, 1));
  env.wait_idle(20000);
  for (int wave = 0; wave < ChainPagesWaves; wave++) begin
    dtq_tb_job first;
    dtq_tb_job all   [$];
    dtq_tb_job chain [$];
    first = issue(ProfileDense, 5, 5, 0, 30, MethodCycle[wave%4], 0, 1, 31, 0, 3);
    all.push_back(first);
    wait_started(first, 6000);
    if (first.lane < 0) return;
    wait_positions(first, LongLead, 4 * LongLead);
    issue_long(11, all, 3);

    // The chain: 4x4 and 16x16 joint jobs of every method, mode and sign
    for (int i = 0; i < ChainPagesJobs; i++) begin
      int n = ChainPagesJobs * wave + i;
      int size = (i % 3 == 1) ? 4 : 2;
      chain.push_back(
          joint_test_job(
          ProfileDense, size, size, 1 + n % 3, 1'(n / 3 % 2), 26 + n % 12, MethodCycle[n%4]));
    end
    joint_push(chain[0], StatusOk);
    all.push_back(chain[0]);

    // Second entries of the other slots: four 32x16 and seven 16x16
    for (int i = 0; i < 11; i++)
    all.push_back(
        issue(
        ProfileDense, i < 4 ? 5 : 4, 4, 0, 28 + i % 10, MethodCycle[(i+1)%4], 0, 1'(i % 2), 31, 0, 3
        ));
    for (int i = 1; i < ChainPagesJobs; i++) begin
      joint_push(chain[i], StatusOk);
      all.push_back(chain[i]);
    end
    env.wait_idle(400000);

    foreach (all[i])
    $display(
        "NOTE: joint_chain_pages wave %0d: %s%s in %s, descriptor %0d, block %0d to %0d, loop %0d to %0d, traceback hand-off %0d",
        wave,
        all[i].name(),
        all[i].is_joint() ? " (chain)" : "",
        slot_name(
            all[i].lane, all[i].slot
        ),
        all[i].accept_cycle,
        all[i].first_coef_cycle,
        all[i].last_coef_cycle,
        all[i].first_pos_cycle,
        all[i].last_pos_cycle,
        all[i].tb_push_cycle
    );
    foreach (chain[i]) begin
      total++;
      if (chain[i].lane == first.lane && chain[i].slot == first.slot) in_slot++;
    end
    chain_page_reuse(all, chain, reused);
  end
  $display(
      "NOTE: joint_chain_pages: %0d of %0d chain jobs ran in the slot of the first 32x32; a chain block was written over the pages of a 4x4 before its traceback hand-off %0d times, of a 16x16 %0d times",
      in_slot, total, reused[0], reused[1]);
  if (reused[0] < ChainPagesLeast || reused[1] < ChainPagesLeast)
    dtq_tb_log::error($sformatf(
                      "joint_chain_pages: pages of a 4x4 overwritten %0d times and of a 16x16 %0d times before the traceback hand-off, expected %0d each, so the case was not reached",
                      reused[0],
                      reused[1],
                      ChainPagesLeast
                      ));
  joint_end("joint_chain_pages", 1 + ChainPagesWaves * ChainPagesJobs);
endtask

// -----------------------------------------------------------------------------
// Cost binary point of joint jobs
// -----------------------------------------------------------------------------
// fb of a joint job by the specification, from the bit length of its
// largest stored magnitude plus one and the model's inverse-lambda exponent,
// before the clip to 0..24
function automatic int joint_cost_point(dtq_tb_job job, int qp);
  /*verilator no_inline_task*/
  int fields      [16];
  int largest = 0;
  int length = 0;
  int lr;
  for (int i = 0; i < job.count; i++) begin
    int     t;
    int     k;
    int     coef;
    int     rho;
    bit     sat;
    longint u;
    dtq_tb_joint::remainder(int'(job.desc.joint), job.desc.csign, int'(job.coef[i]),
                            int'(job.coef_cr[i]), t, k, coef, rho, sat, u);
    if (coef < 0) coef = -coef;
    if (coef > 32767) coef = 32767;
    if (coef > largest) largest = coef;
  end
  while ((largest + 1) >> length != 0) length++;
  lr = ((job.desc.log2w > 5) ? 5 : int'(job.desc.log2w)) +
      ((job.desc.log2h > 5) ? 5 : int'(job.desc.log2h));
`ifdef DTQ_TB_MODEL
  void'(dtq_model_joint_qparams(
      int'(job.desc.table_set),
      int'(job.desc.log2w),
      int'(job.desc.log2h),
      int'(job.desc.comp),
      qp,
      int'(job.desc.intra),
      int'(job.desc.ts),
      int'(job.desc.scaling_id),
      int'(job.desc.method),
      int'(job.desc.joint),
      int'(job.desc.csign),
      fields
  ));
`else
  dtq_tb_log::error("no reference model linked, inverse lambda unavailable");
  fields[11] = 0;
`endif
  return 29 - lr - 2 * length - fields[11];
endfunction

// 32x32 mode-1 block of a = b = 1 (c' = 1, x = 1.2 everywhere), or of small
// random Cb and Cr with one position at t = 34 (c' = 7, x = 6.8), where the
// joint bound 8 takes one more bit than the largest stored magnitude
function automatic dtq_tb_job point_job(bit scattered, int mode, bit csign, int qp, int method);
  /*verilator no_inline_task*/
  dtq_tb_job job = joint_flat_job(
      5, 5, mode, csign, qp, method, scattered ? 0 : 1, scattered ? 0 : 1
  );
  if (scattered) begin
    int s = csign ? -1 : 1;
    for (int i = 0; i < job.count; i++) begin
      job.coef[i]    = shortint'(int'($urandom_range(8)) - 4);
      job.coef_cr[i] = shortint'(int'($urandom_range(8)) - 4);
    end
    if (mode == JointMode3) begin
      job.coef_cr[37] = 16'sd8;
      job.coef[37]    = shortint'(s);
    end else begin
      job.coef[37]    = 16'sd8;
      job.coef_cr[37] = shortint'(s);
    end
  end
  return job;
endfunction

task automatic test_joint_binary_point();
  dtq_tb_job probe;
  int        finest = -99;
  int        qps          [2];
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode1, 0, 30, MethodDq, 0, 1, 1));
  env.wait_idle(20000);

  // The lowest QP at which the small block's binary point reaches 24
  probe = point_job(1, JointMode1, 0, -12, MethodRdoq);
  for (int qp = -12; qp <= 63 && finest == -99; qp++)
    if (joint_cost_point(probe, qp) >= 24) finest = qp;
  if (finest == -99) begin
    dtq_tb_log::error("joint_binary_point: no QP gives the small block a binary point of 24");
    return;
  end
  qps = '{-12, finest};
  foreach (qps[k]) begin
    dtq_tb_job ones = point_job(0, JointMode1, 0, qps[k], MethodRdoq);
    $display(
        "NOTE: joint_binary_point: QP %0d, fb before the clip %0d for a = b = 1 and %0d for the small block",
        qps[k], joint_cost_point(ones, qps[k]), joint_cost_point(probe, qps[k]));
    for (int method = 0; method < 4; method++) begin
      joint_push(point_job(0, JointMode1, 0, qps[k], method), StatusOk, 0);
      joint_push(point_job(1, JointMode1, 0, qps[k], method), StatusOk, 0);
      joint_push(point_job(1, JointMode3, 1'(method % 2), qps[k], method), StatusOk, 0);
    end
  end
  env.wait_idle(400000);
  joint_end("joint_binary_point", 1 + 2 * 4 * 3);
endtask

// -----------------------------------------------------------------------------
// Sign of a raised zero in the sign-hiding fix-up
// -----------------------------------------------------------------------------
// One CG of a 32x32 at a step of exactly 1 (Qp' 4: 16 x 64 / 2^10), coded
// at scan positions 0 to 5 with x = 2, 2, -0.4, 2, 2 and 2.8 and zero
// elsewhere. The path takes levels 2, 2, 0, 2, 2, 3, whose sum 11 is odd
// while the first level is positive, so the fix-up must move one level.
// Moving a level on its step costs a whole squared step, and moving the 3
// (x = 2.8) down 0.64 - 0.04 = 0.6 of one, while raising the zero at
// x = -0.4 (0.4 steps) to -1 costs 0.6^2 - 0.4^2 = 0.2 of one. With
// wj / lambda at about 17 bits per squared step the raise is cheaper by more
// than six bits, which no rate difference of these moves reaches. The raised
// zero takes the sign of x: -1 where t < 0.
localparam int RaiseCases = 4;
localparam int RaiseMode[RaiseCases] = '{1, 1, 3, 1};
localparam bit RaiseSign[RaiseCases] = '{0, 1, 0, 0};

// Cb and Cr of one position for t = 4 major + 2 m, with major the coded
// component (Cb in mode 1, Cr in mode 3) and s x m the other one
function automatic void raise_pair(int mode, bit csign, int t, output int a, output int b);
  /*verilator no_inline_task*/
  int s = csign ? -1 : 1;
  int m = (t < 0) ? -1 : 1;
  int major = (t - 2 * m) / 4;
  if (mode == JointMode3) begin
    b = major;
    a = s * m;
  end else begin
    a = major;
    b = s * m;
  end
endfunction

task automatic test_joint_sdh_raise();
  int        ts   [6] = '{10, 10, -2, 10, 10, 14};
  int        want [6] = '{2, 2, -1, 2, 2, 3};
  dtq_tb_job jobs [$];
  int        cases[$];
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode1, 0, 30, MethodSdh, 0, 1, 1));
  env.wait_idle(20000);
  for (int c = 0; c < RaiseCases; c++) begin
    int order[$];
    dtq_tb_job job = joint_test_job(ProfileZero, 5, 5, RaiseMode[c], RaiseSign[c], 30, MethodSdh);
    job.desc.qp = 7'(joint_qp_for_step(env.sb.sets[3], job.desc, 4));
    scan_order(job.width, job.height, order);
    foreach (ts[p]) begin
      int a;
      int b;
      int t = ts[p];
      // The last case raises a zero at x = +0.4
      if (c == RaiseCases - 1 && p == 2) t = 2;
      raise_pair(RaiseMode[c], RaiseSign[c], t, a, b);
      job.coef[order[p]]    = shortint'(a);
      job.coef_cr[order[p]] = shortint'(b);
    end
    joint_push(job, StatusOk, 0);
    jobs.push_back(job);
    cases.push_back(c);
  end
  env.wait_idle(100000);

  foreach (jobs[i]) begin
    dtq_tb_job job = jobs[i];
    int        order         [$];
    int        bad = 0;
    if (!job.met_done) continue;
    scan_order(job.width, job.height, order);
    for (int k = 0; k < job.count; k++) begin
      int expect_level = (k < 6) ? want[k] : 0;
      if (cases[i] == RaiseCases - 1 && k == 2) expect_level = 1;
      if (job.got_level[order[k]] != expect_level) begin
        if (bad == 0)
          dtq_tb_log::error($sformatf(
                            "joint_sdh_raise: level %0d at scan position %0d, the fix-up must give %0d, %s",
                            job.got_level[order[k]],
                            k,
                            expect_level,
                            joint_name(
                                job
                            )
                            ));
        bad++;
      end
    end
    if (bad == 0)
      $display(
          "NOTE: joint_sdh_raise: the zero at scan position 2 was raised to %0d, %s",
          job.got_level[order[2]],
          joint_name(
              job
          )
      );
  end
  joint_end("joint_sdh_raise", 1 + RaiseCases);
endtask

// -----------------------------------------------------------------------------
// The clipped value of mode 2
// -----------------------------------------------------------------------------
// s = -1, a = 32767, b = -32768: t = 65535, c = 32768 is stored as 32767
// with rho = 1, so x = 32767.5 is exact, no sat, and D is the error
task automatic test_joint_mode2_clip();
  int qps[3] = '{-12, 30, 63};
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDq, 0, 1, 1));
  begin
    int     t;
    int     k;
    int     coef;
    int     rho;
    bit     sat;
    longint u;
    dtq_tb_joint::remainder(JointMode2, 1, 32767, -32768, t, k, coef, rho, sat, u);
    if (t != 65535 || coef != 32767 || rho != 1 || sat)
      dtq_tb_log::error(
          $sformatf(
          "joint_mode2_clip: remainder rule gives t %0d c' %0d rho %0d sat %0d", t, coef, rho, sat
          ));
  end
  foreach (qps[q])
    for (int method = 0; method < 4; method++) begin
      joint_push(saturation_job(2, 2, JointMode2, 1, qps[q], method, 32767, -32768, 0), StatusOk,
                 0);
      joint_push(saturation_job(3, 3, JointMode2, 1, qps[q], method, 32767, -32768, 1), StatusOk,
                 0);
      joint_push(saturation_job(3, 2, JointMode2, 1, qps[q], method, -32768, 32767, 0), StatusOk,
                 0);
    end
  env.wait_idle(300000);
  joint_end("joint_mode2_clip", 1 + 3 * 4 * 3);
endtask

// -----------------------------------------------------------------------------
// Short joint blocks that end on a Cr beat
// -----------------------------------------------------------------------------
// Each is a length error followed by a good joint block. The last two store
// a single joint tile before their TLAST.
localparam int ShortCases = 5;
localparam int ShortLog2W[ShortCases] = '{3, 4, 4, 2, 4};
localparam int ShortLog2H[ShortCases] = '{3, 4, 4, 3, 4};
localparam int ShortBeats[ShortCases] = '{4, 4, 30, 2, 2};

task automatic test_joint_short_cr();
  logic [31:0] count;
  joint_begin();
  bring_up_joint(3);
  void'(joint_test_issue(ProfileDense, 2, 2, JointMode2, 0, 30, MethodDz, 0, 1, 1));
  env.wait_idle(20000);
  env.apb.write(RegCntLenError, 0);
  for (int i = 0; i < ShortCases; i++) begin
    int mode = 1 + i % 3;
    dtq_tb_job job = joint_test_job(
        ProfileDense, ShortLog2W[i], ShortLog2H[i], mode, 1'(i % 2), 30, MethodCycle[i%4]
    );
    job.coef_beats   = ShortBeats[i];
    job.force_status = StatusLenError;
    joint_push(job, StatusLenError);
    void'(joint_test_issue(
        ProfileDense,
        ShortLog2W[i],
        ShortLog2H[i],
        mode,
        1'(i % 2),
        30,
        MethodCycle[i%4],
        0,
        1,
        0,
        3,
        StatusOk
    ));
    env.wait_idle(50000);
  end
  env.apb.read(RegCntLenError, count);
  if (count != ShortCases)
    dtq_tb_log::error($sformatf("CNT_LEN_ERROR %0d, expected %0d", count, ShortCases));
  joint_end("joint_short_cr", 1 + ShortCases);
endtask

// =============================================================================
// Test selection
// =============================================================================
task automatic run_joint_test(input string name, output bit found);
  found = 1;
  case (name)
    "joint_modes":           test_joint_modes();
    "joint_sizes":           test_joint_sizes();
    "joint_ts":              test_joint_ts();
    "joint_inter":           test_joint_inter();
    "joint_validation":      test_joint_validation();
    "joint_qp_extremes":     test_joint_qp_extremes();
    "joint_qp_order":        test_joint_qp_order();
    "joint_lambda":          test_joint_lambda();
    "joint_saturation":      test_joint_saturation();
    "joint_sparse":          test_joint_sparse();
    "joint_framing":         test_joint_framing();
    "joint_reset_mid_block": test_joint_reset_mid_block();
    "joint_cancel":          test_joint_cancel();
    "joint_table_swap":      test_joint_table_swap();
    "joint_residence_32x32": test_joint_residence_32x32();
    "joint_d_worked":        test_joint_d_worked();
    "joint_chain_pages":     test_joint_chain_pages();
    "joint_binary_point":    test_joint_binary_point();
    "joint_sdh_raise":       test_joint_sdh_raise();
    "joint_mode2_clip":      test_joint_mode2_clip();
    "joint_short_cr":        test_joint_short_cr();
    default:                 found = 0;
  endcase
endtask
