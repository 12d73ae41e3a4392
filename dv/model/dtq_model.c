// =============================================================================
// dtq_model.c : job validation, QP, scan, dequantizer and metrics
// =============================================================================

#include <string.h>

#include "dtq_model_int.h"

// -----------------------------------------------------------------------------
// Normative constants
// -----------------------------------------------------------------------------
const int dtq_level_scale[2][6] = {
  {40, 45, 51, 57, 64, 72},
  {57, 64, 72, 80, 90, 102}
};

// Up-right diagonal scan of a 4x4 group, (x, y) by scan index
const int dtq_diag4x4[16][2] = {
  {0, 0}, {0, 1}, {1, 0}, {0, 2}, {1, 1}, {2, 0}, {0, 3}, {1, 2},
  {2, 1}, {3, 0}, {1, 3}, {2, 2}, {3, 1}, {2, 3}, {3, 2}, {3, 3}
};

const int dtq_state_next[4][2] = {
  {0, 2},
  {2, 0},
  {1, 3},
  {3, 1}
};

// -----------------------------------------------------------------------------
// Model state
// -----------------------------------------------------------------------------
static dtq_set_t model_sets[DTQ_REF_NUM_SETS];
static int       model_dz_intra = 171;
static int       model_dz_inter = 85;

const dtq_set_t *dtq_get_set(int set_id) {
  if (set_id < 0 || set_id >= DTQ_REF_NUM_SETS) return 0;
  return model_sets[set_id].valid ? &model_sets[set_id] : 0;
}

void dtq_ref_reset(void) {
  memset(model_sets, 0, sizeof(model_sets));
  model_dz_intra = 171;
  model_dz_inter = 85;
}

int dtq_ref_load_image(int set_id, const uint32_t *words, int num_words) {
  dtq_set_t parsed;
  int       result;
  if (set_id < 0 || set_id >= DTQ_REF_NUM_SETS) return DTQ_IMAGE_BAD_SET;
  model_sets[set_id].valid = 0;
  memset(&parsed, 0, sizeof(parsed));
  result = dtq_parse_image(&parsed, set_id, words, num_words);
  if (result != DTQ_IMAGE_OK) return result;
  parsed.valid        = 1;
  model_sets[set_id]  = parsed;
  return DTQ_IMAGE_OK;
}

// The register stores an offset above 256 as 256
void dtq_ref_set_dz(int intra, int inter) {
  intra &= 0x1ff;
  inter &= 0x1ff;
  model_dz_intra = intra > 256 ? 256 : intra;
  model_dz_inter = inter > 256 ? 256 : inter;
}

// -----------------------------------------------------------------------------
// Region and scan
// -----------------------------------------------------------------------------
int dtq_ref_region(const dtq_ref_desc_t *desc, int *width, int *height) {
  int log2w = desc->log2w > 5 ? 5 : desc->log2w;
  int log2h = desc->log2h > 5 ? 5 : desc->log2h;
  *width  = 1 << log2w;
  *height = 1 << log2h;
  return *width * *height;
}

// CGs by up-right diagonals, then positions inside each CG the same way
static void build_scan(dtq_job_ctx_t *ctx) {
  int scan = 0;
  for (int diag = 0; diag < ctx->cgs_w + ctx->cgs_h - 1; diag++) {
    for (int cg_y = ctx->cgs_h - 1; cg_y >= 0; cg_y--) {
      int cg_x = diag - cg_y;
      if (cg_x < 0 || cg_x >= ctx->cgs_w) continue;
      for (int pos = 0; pos < 16; pos++) {
        int x      = 4 * cg_x + dtq_diag4x4[pos][0];
        int y      = 4 * cg_y + dtq_diag4x4[pos][1];
        int raster = y * ctx->width + x;
        ctx->cg_x[scan >> 4] = cg_x;
        ctx->cg_y[scan >> 4] = cg_y;
        ctx->scan_to_raster[scan] = raster;
        ctx->raster_to_scan[raster] = scan;
        scan++;
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Validation
// -----------------------------------------------------------------------------
int dtq_ref_validate(int set_id, const dtq_ref_desc_t *desc) {
  const dtq_set_t *set = dtq_get_set(set_id);
  int              qp_bd_offset;

  // Table set
  if (!set) return DTQ_STATUS_TABLE_ERROR;

  // Size
  if (desc->log2w < 2 || desc->log2w > 6 || desc->log2h < 2 || desc->log2h > 6)
    return DTQ_STATUS_SIZE_ERROR;
  if ((desc->comp == 1 || desc->comp == 2) && (desc->log2w > 5 || desc->log2h > 5))
    return DTQ_STATUS_SIZE_ERROR;
  if (desc->ts && (desc->log2w > 5 || desc->log2h > 5))
    return DTQ_STATUS_SIZE_ERROR;

  // Fields
  if (desc->comp < 0 || desc->comp > 2) return DTQ_STATUS_FIELD_ERROR;
  if (desc->method < 0 || desc->method > 3) return DTQ_STATUS_FIELD_ERROR;
  if (!(desc->scaling_id >= 0 && desc->scaling_id < DTQ_NUM_LISTS) && desc->scaling_id != 31)
    return DTQ_STATUS_FIELD_ERROR;

  // Joint fields: coding component, inter jobs take mode 2 only, bank's CbCr table
  if (desc->joint != DTQ_JOINT_NONE) {
    if (desc->joint < 0 || desc->joint > DTQ_JOINT_MODE3) return DTQ_STATUS_FIELD_ERROR;
    if (desc->comp != (desc->joint == DTQ_JOINT_MODE3 ? 2 : 1)) return DTQ_STATUS_FIELD_ERROR;
    if (desc->joint != DTQ_JOINT_MODE2 && !desc->intra) return DTQ_STATUS_FIELD_ERROR;
    if (!set->joint) return DTQ_STATUS_FIELD_ERROR;
  }

  // QP
  qp_bd_offset = 6 * (set->bit_depth - 8);
  if (desc->qp < -qp_bd_offset || desc->qp > 63) return DTQ_STATUS_QP_ERROR;

  return DTQ_STATUS_OK;
}

// -----------------------------------------------------------------------------
// QP derivation
// -----------------------------------------------------------------------------
static int clip3(int low, int high, int value) {
  return value < low ? low : (value > high ? high : value);
}

// Chroma QP' from a table and offset: table at the clipped QP, then offset, then clip
static int chroma_qp_prime(const dtq_set_t *set, int table, int offset, int qp) {
  int qp_bd_offset = 6 * (set->bit_depth - 8);
  int qpi          = clip3(-qp_bd_offset, 63, qp);
  int qpc          = set->chroma_qp[table][qpi + qp_bd_offset];
  return clip3(-qp_bd_offset, 63, qpc + offset) + qp_bd_offset;
}

// Step QP and lambda QP of a job
static void derive_qp_prime(const dtq_set_t *set, const dtq_ref_desc_t *desc, int *qp_step,
                            int *qp_lambda) {
  int qp_bd_offset = 6 * (set->bit_depth - 8);

  if (desc->comp == 0)
    *qp_step = desc->qp + qp_bd_offset;
  else if (desc->comp == 1)
    *qp_step = chroma_qp_prime(set, 0, set->cb_qp_offset, desc->qp);
  else
    *qp_step = chroma_qp_prime(set, 1, set->cr_qp_offset, desc->qp);
  *qp_lambda = *qp_step;
  if (desc->joint == DTQ_JOINT_MODE2)
    *qp_step = chroma_qp_prime(set, 2, set->cbcr_qp_offset, desc->qp);

  if (desc->ts && *qp_step < set->ts_min_qp) *qp_step = set->ts_min_qp;
  if (desc->ts && *qp_lambda < set->ts_min_qp) *qp_lambda = set->ts_min_qp;
}

// -----------------------------------------------------------------------------
// Scaling weights by nearest neighbour
// -----------------------------------------------------------------------------
static void derive_weights(dtq_job_ctx_t *ctx) {
  const dtq_set_t *set = ctx->set;
  int              id  = ctx->desc.scaling_id;

  for (int y = 0; y < ctx->height; y++) {
    for (int x = 0; x < ctx->width; x++) {
      int weight = 16;
      if (!ctx->desc.ts && id < DTQ_NUM_LISTS) {
        int log2m = set->list_log2[id];
        int i     = (x << log2m) >> ctx->desc.log2w;
        int j     = (y << log2m) >> ctx->desc.log2h;
        weight    = set->list_coef[id][8 * j + i];
        if (id > 13 && x == 0 && y == 0) weight = set->list_dc[id];
      }
      ctx->weight[y * ctx->width + x] = (uint8_t)weight;
    }
  }
}

// -----------------------------------------------------------------------------
// Job set-up
// -----------------------------------------------------------------------------
int dtq_job_setup(int set_id, const dtq_ref_desc_t *desc, dtq_job_ctx_t *ctx) {
  int status = dtq_ref_validate(set_id, desc);
  int log2_sum;

  memset(ctx, 0, sizeof(*ctx));
  ctx->desc = *desc;
  if (status != DTQ_STATUS_OK) return status;

  ctx->set       = dtq_get_set(set_id);
  ctx->count     = dtq_ref_region(desc, &ctx->width, &ctx->height);
  ctx->cgs_w     = ctx->width >> 2;
  ctx->cgs_h     = ctx->height >> 2;
  ctx->num_cgs   = ctx->cgs_w * ctx->cgs_h;
  ctx->bit_depth = ctx->set->bit_depth;
  derive_qp_prime(ctx->set, desc, &ctx->qp_prime, &ctx->qp_lambda);

  // Joint weight on the distortion, times 4
  if (desc->joint == DTQ_JOINT_MODE2)
    ctx->weight4 = 8;
  else if (desc->joint == DTQ_JOINT_MODE1 || desc->joint == DTQ_JOINT_MODE3)
    ctx->weight4 = 5;
  else
    ctx->weight4 = 4;

  log2_sum = desc->log2w + desc->log2h;
  if (desc->ts) {
    ctx->gamma    = 0;
    ctx->bd_shift = 10;
  } else {
    ctx->gamma    = log2_sum & 1;
    ctx->bd_shift = ctx->bit_depth + ctx->gamma + (log2_sum >> 1) - 5;
  }

  ctx->dq            = desc->method == DTQ_METHOD_DQ && !desc->ts;
  ctx->scalar_method = desc->method;
  if (desc->ts && (desc->method == DTQ_METHOD_DQ || desc->method == DTQ_METHOD_SDH))
    ctx->scalar_method = DTQ_METHOD_RDOQ;
  ctx->dz_offset = desc->intra ? model_dz_intra : model_dz_inter;

  build_scan(ctx);
  derive_weights(ctx);
  dtq_qparams(ctx);
  return DTQ_STATUS_OK;
}

// -----------------------------------------------------------------------------
// Normative dequantizer
// -----------------------------------------------------------------------------
int dtq_recon_one(const dtq_job_ctx_t *ctx, int raster, int level, int state) {
  int     bd_shift = ctx->bdq;
  int64_t dz;
  int64_t scale;
  int64_t value;

  if (level == 0) return 0;
  if (ctx->dq) {
    int magnitude = level < 0 ? -level : level;
    dz = 2 * magnitude - (state > 1 ? 1 : 0);
    if (level < 0) dz = -dz;
  } else {
    dz = level;
  }
  scale = (int64_t)ctx->weight[raster] *
          ((int64_t)dtq_level_scale[ctx->gamma][ctx->mq] << ctx->pq);
  value = (dz * scale + ((int64_t)1 << (bd_shift - 1))) >> bd_shift;
  if (value < -32768) value = -32768;
  if (value > 32767) value = 32767;
  return (int)value;
}

void dtq_dequant_block(const dtq_job_ctx_t *ctx, const int16_t *level, int16_t *recon) {
  int state = 0;
  int last  = -1;

  for (int scan = ctx->count - 1; scan >= 0; scan--) {
    if (level[ctx->scan_to_raster[scan]] != 0) {
      last = scan;
      break;
    }
  }
  memset(recon, 0, sizeof(int16_t) * (size_t)ctx->count);
  for (int scan = last; scan >= 0; scan--) {
    int raster = ctx->scan_to_raster[scan];
    int value  = level[raster];
    recon[raster] = (int16_t)dtq_recon_one(ctx, raster, value, state);
    if (ctx->dq) state = dtq_state_next[state][value & 1];
  }
}

// -----------------------------------------------------------------------------
// Joint Cb-Cr block
// -----------------------------------------------------------------------------
static int64_t magnitude64(int64_t value) { return value < 0 ? -value : value; }

// sign(t) * floor((abs(t) + k / 2) / k), so half away from zero for k = 2
static int64_t joint_round(int64_t t, int k) {
  int64_t magnitude = (magnitude64(t) + k / 2) / k;
  return t < 0 ? -magnitude : magnitude;
}

void dtq_ref_joint_remainder(int joint, int csign, int count, const int16_t *cb,
                             const int16_t *cr, int16_t *coef, int8_t *rem, int *sat,
                             uint64_t *orth, int64_t *psum) {
  int s = csign ? -1 : 1;

  *sat  = 0;
  *orth = 0;
  *psum = 0;
  for (int i = 0; i < count; i++) {
    int64_t a = cb[i];
    int64_t b = cr ? cr[i] : 0;
    int64_t t;
    int64_t u;
    int64_t c;
    int64_t clipped;
    int64_t rho;
    int     k;

    switch (joint) {
      case DTQ_JOINT_MODE1:
        t = 4 * a + 2 * s * b;
        u = a - 2 * s * b;
        k = 5;
        break;
      case DTQ_JOINT_MODE2:
        t = a + s * b;
        u = a - s * b;
        k = 2;
        break;
      case DTQ_JOINT_MODE3:
        t = 4 * b + 2 * s * a;
        u = b - 2 * s * a;
        k = 5;
        break;
      default:
        t = a;
        u = 0;
        k = 1;
        break;
    }
    c       = joint_round(t, k);
    clipped = c > 32767 ? 32767 : (c < -32768 ? -32768 : c);
    rho     = t - k * clipped;

    // Mode 2 keeps rho = 1 at its one clipped value, so only modes 1 and 3 saturate
    if (clipped != c && k == 5) {
      *sat = 1;
      rho  = 0;
    }

    coef[i] = (int16_t)clipped;
    if (rem) rem[i] = (int8_t)rho;
    *orth += (uint64_t)(u * u);
    *psum += 2 * k * rho * clipped + rho * rho;
  }
}

void dtq_ref_joint_block(int joint, int csign, int count, const int16_t *cb,
                         const int16_t *cr, int16_t *coef, int *sat, uint64_t *orth) {
  int64_t psum;
  dtq_ref_joint_remainder(joint, csign, count, cb, cr, coef, 0, sat, orth, &psum);
}

// Floor of the numerators of a joint job's D, which are never negative
uint64_t dtq_ref_joint_distortion(int joint, uint64_t energy, int64_t psum, int64_t qsum,
                                  uint64_t orth) {
  int64_t numerator;
  switch (joint) {
    case DTQ_JOINT_MODE2:
      numerator = 4 * (int64_t)energy + psum - 4 * qsum + (int64_t)orth;
      return numerator < 0 ? 0 : (uint64_t)numerator / 2;
    case DTQ_JOINT_MODE1:
    case DTQ_JOINT_MODE3:
      numerator = 25 * (int64_t)energy + psum - 10 * qsum + 4 * (int64_t)orth;
      return numerator < 0 ? 0 : (uint64_t)numerator / 20;
    default:
      return energy;
  }
}

// -----------------------------------------------------------------------------
// Metric record
// -----------------------------------------------------------------------------
// The 80-bit product is split at bit 16, and the sum wraps at 2^64 like J
uint64_t dtq_ref_cost(uint64_t distortion, uint32_t rate, uint64_t lambda) {
  uint64_t high = (lambda >> 16) * rate;
  uint64_t low  = ((lambda & 0xffff) * rate) >> 16;
  return (distortion << 8) + high + low;
}

// Set bits [low + width - 1 : low] of the 256-bit beat
static void put_field(uint32_t *words, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = low + bit;
    if ((value >> bit) & 1) words[index >> 5] |= UINT32_C(1) << (index & 31);
  }
}

void dtq_ref_pack_metric(dtq_ref_result_t *result) {
  memset(result->metric, 0, sizeof(result->metric));
  put_field(result->metric, 0, 8, (uint64_t)result->tag);
  put_field(result->metric, 8, 4, (uint64_t)result->status);
  put_field(result->metric, 12, 11, (uint64_t)result->nonzero);
  put_field(result->metric, 23, 5, (uint64_t)result->last_x);
  put_field(result->metric, 28, 5, (uint64_t)result->last_y);
  put_field(result->metric, 33, 1, (uint64_t)result->any_nonzero);
  put_field(result->metric, 34, 48, result->distortion);
  put_field(result->metric, 82, 32, result->rate);
  put_field(result->metric, 114, 64, result->cost);
  put_field(result->metric, 178, 2, (uint64_t)result->joint);
  put_field(result->metric, 180, 1, (uint64_t)result->sat);
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
int dtq_ref_joint_job(int set_id, const dtq_ref_desc_t *desc, const int16_t *cb,
                      const int16_t *cr, int16_t *level, int16_t *recon,
                      dtq_ref_result_t *result) {
  static dtq_job_ctx_t ctx;
  static int16_t       joint_coef[DTQ_REF_MAX_COEFS];
  const int16_t       *coef   = cb;
  int                  status = dtq_job_setup(set_id, desc, &ctx);
  int                  count;
  int                  width;
  int                  height;
  int                  sat    = 0;
  uint64_t             orth   = 0;
  uint64_t             energy = 0;
  int64_t              psum   = 0;
  int64_t              qsum   = 0;

  memset(result, 0, sizeof(*result));
  result->tag    = desc->tag & 0xff;
  result->status = status;
  if (status != DTQ_STATUS_OK) {
    if (desc->log2w >= 2 && desc->log2w <= 6 && desc->log2h >= 2 && desc->log2h <= 6) {
      count = dtq_ref_region(desc, &width, &height);
      memset(level, 0, sizeof(int16_t) * (size_t)count);
      memset(recon, 0, sizeof(int16_t) * (size_t)count);
    }
    dtq_ref_pack_metric(result);
    return status;
  }

  // Joint coefficients and their remainders
  if (desc->joint != DTQ_JOINT_NONE) {
    dtq_ref_joint_remainder(desc->joint, desc->csign, ctx.count, cb, cr, joint_coef, ctx.rem,
                            &sat, &orth, &psum);
    coef = joint_coef;
  }

  // Quantize and reconstruct
  dtq_block_info(&ctx, coef);
  dtq_quant_block(&ctx, coef, level);
  dtq_dequant_block(&ctx, level, recon);

  // E on the stored coefficients and Q over the whole region
  for (int i = 0; i < ctx.count; i++) {
    int64_t error = (int64_t)coef[i] - recon[i];
    energy += (uint64_t)(error * error);
    qsum += (int64_t)ctx.rem[i] * recon[i];
  }

  result->distortion = dtq_ref_joint_distortion(desc->joint, energy, psum, qsum, orth);
  if (result->distortion > DTQ_DIST_MAX) result->distortion = DTQ_DIST_MAX;

  // Last position and nonzero count
  for (int scan = 0; scan < ctx.count; scan++) {
    int raster = ctx.scan_to_raster[scan];
    if (level[raster] != 0) {
      result->nonzero++;
      result->any_nonzero = 1;
      result->last_x      = raster % ctx.width;
      result->last_y      = raster / ctx.width;
    }
  }

  result->rate   = result->any_nonzero ? dtq_rate_block(&ctx, level) : 0;
  result->lambda = ctx.lambda;
  result->cost   = dtq_ref_cost(result->distortion, result->rate, ctx.lambda);
  result->joint  = desc->joint;
  result->sat    = sat;
  result->orth   = orth;
  result->energy = energy;
  result->qsum   = qsum;
  result->psum   = psum;
  dtq_ref_pack_metric(result);
  return status;
}

int dtq_ref_job(int set_id, const dtq_ref_desc_t *desc, const int16_t *coef,
                int16_t *level, int16_t *recon, dtq_ref_result_t *result) {
  return dtq_ref_joint_job(set_id, desc, coef, 0, level, recon, result);
}

int dtq_ref_rate(int set_id, const dtq_ref_desc_t *desc, const int16_t *level,
                 uint32_t *rate) {
  static dtq_job_ctx_t ctx;
  int                  status = dtq_job_setup(set_id, desc, &ctx);
  int                  any    = 0;

  *rate = 0;
  if (status != DTQ_STATUS_OK) return status;
  for (int i = 0; i < ctx.count; i++) any |= level[i] != 0;
  *rate = any ? dtq_rate_block(&ctx, level) : 0;
  return status;
}

int dtq_ref_dequant(int set_id, const dtq_ref_desc_t *desc, const int16_t *level,
                    int16_t *recon) {
  static dtq_job_ctx_t ctx;
  int                  status = dtq_job_setup(set_id, desc, &ctx);
  if (status != DTQ_STATUS_OK) return status;
  dtq_dequant_block(&ctx, level, recon);
  return status;
}

uint64_t dtq_ref_lambda(int set_id, const dtq_ref_desc_t *desc) {
  static dtq_job_ctx_t ctx;
  if (dtq_job_setup(set_id, desc, &ctx) != DTQ_STATUS_OK) return 0;
  return ctx.lambda;
}

// -----------------------------------------------------------------------------
// Unit-level views
// -----------------------------------------------------------------------------
int dtq_ref_qparams(int set_id, const dtq_ref_desc_t *desc, int32_t *fields) {
  static dtq_job_ctx_t ctx;
  int                  status = dtq_job_setup(set_id, desc, &ctx);

  for (int i = 0; i < DTQ_REF_QPARAM_FIELDS; i++) fields[i] = 0;
  if (status != DTQ_STATUS_OK) return status;
  fields[0]  = ctx.bit_depth;
  fields[1]  = ctx.qp_prime;
  fields[2]  = ctx.pq;
  fields[3]  = ctx.mq;
  fields[4]  = ctx.gamma;
  fields[5]  = ctx.bdq;
  fields[6]  = ctx.dz_offset;
  fields[7]  = ctx.zero_thr;
  fields[8]  = (int32_t)(uint32_t)(ctx.lambda & 0xffffffffu);
  fields[9]  = (int32_t)(ctx.lambda >> 32);
  fields[10] = ctx.inv_lambda_mant;
  fields[11] = ctx.inv_lambda_exp;
  fields[12] = ctx.dist_scale_mant;
  fields[13] = ctx.dist_scale_exp;
  return status;
}

int dtq_ref_weights(int set_id, const dtq_ref_desc_t *desc, int cg_x, int cg_y,
                    uint8_t *weights) {
  static dtq_job_ctx_t ctx;
  int                  status = dtq_job_setup(set_id, desc, &ctx);

  for (int i = 0; i < 16; i++) weights[i] = 0;
  if (status != DTQ_STATUS_OK) return status;
  if (cg_x < 0 || cg_y < 0 || cg_x >= ctx.cgs_w || cg_y >= ctx.cgs_h) return status;
  for (int i = 0; i < 16; i++)
    weights[i] = ctx.weight[(4 * cg_y + (i >> 2)) * ctx.width + 4 * cg_x + (i & 3)];
  return status;
}

int dtq_ref_candidates(int set_id, const dtq_ref_desc_t *desc, int max_mag, int coef,
                       int weight, dtq_ref_cand_t *cand) {
  return dtq_ref_joint_candidates(set_id, desc, max_mag, coef, 0, weight, cand);
}

int dtq_ref_joint_candidates(int set_id, const dtq_ref_desc_t *desc, int max_mag, int coef,
                             int rem, int weight, dtq_ref_cand_t *cand) {
  static dtq_job_ctx_t ctx;
  static int16_t       probe[DTQ_REF_MAX_COEFS];
  int                  status = dtq_job_setup(set_id, desc, &ctx);
  dtq_cand_rec_t       rec;

  memset(cand, 0, sizeof(*cand));
  if (status != DTQ_STATUS_OK) return status;

  // The binary point depends only on the block's largest magnitude
  memset(probe, 0, sizeof(probe));
  probe[0] = (int16_t)(max_mag > 32767 ? 32767 : max_mag);
  dtq_block_info(&ctx, probe);

  dtq_candidates_x(&ctx, dtq_ref_joint_x(desc->joint, coef, rem), weight, &rec);
  cand->fb = ctx.fb;
  for (int i = 0; i < 4; i++) {
    cand->valid[i] = rec.cand[i >> 1][i & 1].valid;
    cand->level[i] = rec.cand[i >> 1][i & 1].level;
    cand->cost[i]  = rec.cand[i >> 1][i & 1].cost;
    cand->qerr[i]  = rec.cand[i >> 1][i & 1].qerr;
  }
  cand->dist_zero = rec.dist_zero;
  cand->qerr_zero = rec.qerr_zero;
  cand->zero_ok   = rec.zero_ok;
  return status;
}
