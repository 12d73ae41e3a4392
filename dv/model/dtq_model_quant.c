// =============================================================================
// dtq_model_quant.c : quantizer parameters, lambda and candidates
// =============================================================================

#include "dtq_model_int.h"

// -----------------------------------------------------------------------------
// Cost-domain shifts
// -----------------------------------------------------------------------------
uint64_t dtq_shl48(uint64_t value, int shift) {
  if (shift < 0) {
    value = shift <= -64 ? 0 : value >> -shift;
    return value > DTQ_COST_MAX ? DTQ_COST_MAX : value;
  }
  if (value == 0) return 0;
  if (shift >= 48) return DTQ_COST_MAX;
  if (value > (DTQ_COST_MAX >> shift)) return DTQ_COST_MAX;
  return value << shift;
}

int64_t dtq_shl49s(int64_t value, int shift) {
  const int64_t limit = (int64_t)DTQ_COST_MAX;
  if (shift < 0) {
    if (shift <= -63) return value < 0 ? -1 : 0;
    return value >> -shift;
  }
  if (value == 0) return 0;
  if (shift >= 48) return value < 0 ? -limit : limit;
  if (value > (limit >> shift)) return limit;
  if (value < -(limit >> shift)) return -limit;
  return value * ((int64_t)1 << shift);
}

// Table entry into the cost domain, floor(e * 2^fb / 2^8)
uint64_t dtq_conv_entry(uint32_t entry, int fb) {
  return fb >= 8 ? (uint64_t)entry << (fb - 8) : (uint64_t)(entry >> (8 - fb));
}

// Signed rate change into the cost domain, rounding towards minus infinity
int64_t dtq_conv_signed(int rate, int fb) {
  if (fb >= 8) return (int64_t)rate * ((int64_t)1 << (fb - 8));
  if (rate >= 0) return (int64_t)rate >> (8 - fb);
  return -(int64_t)((-(int64_t)rate + ((int64_t)1 << (8 - fb)) - 1) >> (8 - fb));
}

static int floor_log2(uint64_t value) {
  int n = -1;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

// 16-bit mantissa and shift with value close to mant * 2^shift
static void norm16(uint64_t value, int *mant, int *shift) {
  int n;
  if (value == 0) {
    *mant  = 0;
    *shift = 0;
    return;
  }
  n = floor_log2(value);
  if (n >= 15)
    *mant = (int)(value >> (n - 15));
  else
    *mant = (int)(value << (15 - n));
  *shift = n - 15;
}

// round(num / den) for positive den
static uint64_t round_div(uint64_t num, uint64_t den) {
  return (2 * num + den) / (2 * den);
}

// -----------------------------------------------------------------------------
// Derived constant tables
// -----------------------------------------------------------------------------
static uint64_t table_a2(int g, int m) {
  return (uint64_t)(dtq_level_scale[g][m] * dtq_level_scale[g][m]);
}

static uint64_t table_ia2(int g, int m) {
  return round_div(UINT64_C(1) << 30, table_a2(g, m));
}

static uint64_t table_rho(int g, int m) {
  uint64_t next = m < 5 ? (uint64_t)dtq_level_scale[g][m + 1] : 2 * (uint64_t)dtq_level_scale[g][0];
  return round_div((UINT64_C(1) << 14) * next * next, table_a2(g, m));
}

uint64_t dtq_table_ra(int g, int m) {
  return (UINT64_C(1) << 24) / (uint64_t)dtq_level_scale[g][m];
}

uint64_t dtq_table_rw(int w) {
  int sw = floor_log2((uint64_t)w);
  return (UINT64_C(1) << (19 + sw)) / (uint64_t)w;
}

// norm16 of a product times W4. A zero product of an ordinary job keeps the
// shift of 2 that its exponent had before the weight was added to the rule.
static void weighted_norm16(uint64_t value, uint64_t w4, int *mant, int *shift) {
  norm16(value * w4, mant, shift);
  if (value == 0 && w4 == 4)
    *shift = 2;
}

// -----------------------------------------------------------------------------
// Quantizer values, lambda and cost scales
// -----------------------------------------------------------------------------
void dtq_qparams(dtq_job_ctx_t *ctx) {
  const dtq_set_t *set = ctx->set;
  int              qp  = ctx->qp_prime;
  int              ql  = ctx->qp_lambda;
  int              m   = qp % 6;
  int              ml  = ql % 6;
  int              el  = ql / 6 + 4 - ctx->bd_shift;
  int              qpq = qp + ctx->dq;
  int              g   = ctx->gamma;
  uint64_t         w4  = (uint64_t)ctx->weight4;
  uint64_t         kappa;
  uint64_t         ikappa;
  uint64_t         scale;
  int              mant;
  int              shift;
  int              wmin;
  uint64_t         r1;

  ctx->pq    = qpq / 6;
  ctx->mq    = qpq % 6;
  ctx->bdq   = ctx->bd_shift + ctx->dq;
  ctx->exp_e = qp / 6 + 4 - ctx->bd_shift;

  // Lambda (U32.16) at the lambda QP
  kappa       = set->lambda_scale[ql];
  ikappa      = set->lambda_inverse[ql];
  ctx->lambda = dtq_shl48(kappa * table_a2(g, ml), 2 * el - 8);

  // Inverse lambda with the joint weight
  weighted_norm16(ikappa * table_ia2(g, ml), w4, &mant, &shift);
  ctx->inv_lambda_mant = mant;
  ctx->inv_lambda_exp  = shift - 56 - 2 * el;

  // Distortion scale; mode 2 takes the step of its own QP against the Cb lambda
  if (ctx->desc.joint == DTQ_JOINT_MODE2) {
    norm16((uint64_t)ctx->inv_lambda_mant * table_a2(g, ctx->mq), &mant, &shift);
    ctx->dist_scale_mant = mant;
    ctx->dist_scale_exp  = ctx->inv_lambda_exp + shift + 2 * (ctx->pq - ctx->bdq);
  } else {
    scale = ctx->dq ? table_rho(g, m) : (UINT64_C(1) << 14);
    weighted_norm16(ikappa * scale, w4, &mant, &shift);
    ctx->dist_scale_mant = mant;
    ctx->dist_scale_exp  = shift - 48 - 2 * ctx->dq;
  }

  // Zero threshold
  wmin = 16;
  if (!ctx->desc.ts && ctx->desc.scaling_id < DTQ_NUM_LISTS) wmin = set->list_min[ctx->desc.scaling_id];
  r1 = ((uint64_t)wmin * ((uint64_t)dtq_level_scale[g][ctx->mq] << ctx->pq) +
        (UINT64_C(1) << (ctx->bdq - 1))) >> ctx->bdq;
  if (r1 > 32767) r1 = 32767;
  ctx->zero_thr = (int)((r1 + 1) >> 1);
}

// -----------------------------------------------------------------------------
// Block summary and cost binary point
// -----------------------------------------------------------------------------
void dtq_block_info(dtq_job_ctx_t *ctx, const int16_t *coef) {
  int lm;
  int lr;
  int fb;

  ctx->max_mag = 0;
  ctx->any_sig = 0;
  ctx->last_cg = 0;
  for (int scan = 0; scan < ctx->count; scan++) {
    int magnitude = coef[ctx->scan_to_raster[scan]];
    if (magnitude < 0) magnitude = -magnitude;
    if (magnitude > 32767) magnitude = 32767;
    if (magnitude > ctx->max_mag) ctx->max_mag = magnitude;
    if (magnitude >= ctx->zero_thr) {
      ctx->any_sig = 1;
      ctx->last_cg = scan >> 4;
    }
  }

  // A joint job bounds |x| by max_mag + 1
  {
    int bound = ctx->max_mag + (ctx->desc.joint != DTQ_JOINT_NONE);
    lm        = bound ? floor_log2((uint64_t)bound) + 1 : 0;
  }
  lr = (ctx->desc.log2w > 5 ? 5 : ctx->desc.log2w) + (ctx->desc.log2h > 5 ? 5 : ctx->desc.log2h);
  fb = 29 - lr - 2 * lm - ctx->inv_lambda_exp;
  ctx->fb = fb < 0 ? 0 : (fb > 24 ? 24 : fb);
}

// -----------------------------------------------------------------------------
// Candidate levels and distortions
// -----------------------------------------------------------------------------
static void set_cand(dtq_cand_rec_t *rec, int64_t v, int qz, int level, int recon_steps) {
  dtq_cand_t *cand = &rec->cand[qz][level & 1];
  int64_t     d;
  int64_t     dc;
  int64_t     d2;
  int64_t     qerr;

  if (level < 1) return;
  d  = v - (int64_t)recon_steps * 4096;
  dc = d < 0 ? -d : d;
  if (dc > 16383) dc = 16383;
  d2   = (dc * dc) >> 12;
  qerr = d < -32768 ? -32768 : (d > 32767 ? 32767 : d);

  cand->valid = 1;
  cand->level = level;
  cand->cost  = dtq_shl48((uint64_t)d2 * (uint64_t)rec->sp, rec->shd);
  cand->qerr  = (int)qerr;
}

void dtq_candidates(const dtq_job_ctx_t *ctx, int coef, int weight, dtq_cand_rec_t *rec) {
  dtq_candidates_x(ctx, 64 * (int64_t)coef, weight, rec);
}

// jr of a remainder: exact halves in mode 2, round(64 rho / 5) in modes 1 and 3
static int64_t joint_fraction(int joint, int rem) {
  int magnitude = rem < 0 ? -rem : rem;
  int fraction;
  if (joint == DTQ_JOINT_MODE2) return 32 * (int64_t)rem;
  if (joint != DTQ_JOINT_MODE1 && joint != DTQ_JOINT_MODE3) return 0;
  fraction = magnitude == 1 ? 13 : (magnitude == 2 ? 26 : 0);
  return rem < 0 ? -fraction : fraction;
}

int32_t dtq_ref_joint_x(int joint, int coef, int rem) {
  return (int32_t)(64 * (int64_t)coef + joint_fraction(joint, rem));
}

int64_t dtq_joint_xq(const dtq_job_ctx_t *ctx, int coef, int raster) {
  return dtq_ref_joint_x(ctx->desc.joint, coef, ctx->rem[raster]);
}

// Every decision is taken on xq = 64 x; an ordinary job's xq = 64 c gives the
// rules on c bit for bit
void dtq_candidates_x(const dtq_job_ctx_t *ctx, int64_t xq, int weight, dtq_cand_rec_t *rec) {
  int      w         = weight ? weight : 1;
  int      sw        = floor_log2((uint64_t)w);
  uint64_t magnitude = (uint64_t)(xq < 0 ? -xq : xq);
  uint64_t mult      = (dtq_table_rw(w) * dtq_table_ra(ctx->gamma, ctx->mq)) >> 14;
  int      sv        = 17 + sw + ctx->pq - ctx->bdq + 6;
  uint64_t v;
  int      wn        = w << (7 - sw);
  int      method    = ctx->scalar_method;

  for (int q = 0; q < 2; q++) {
    for (int p = 0; p < 2; p++) {
      rec->cand[q][p].valid = 0;
      rec->cand[q][p].level = 0;
      rec->cand[q][p].cost  = 0;
      rec->cand[q][p].qerr  = 0;
    }
  }

  v = sv >= 0 ? (magnitude * mult) >> sv : (magnitude * mult) << -sv;
  if (v > (UINT64_C(1) << 29) - 1) v = (UINT64_C(1) << 29) - 1;

  rec->sp  = (int)(((uint64_t)wn * (uint64_t)wn * (uint64_t)ctx->dist_scale_mant) >> 16);
  rec->shd = 2 * sw + ctx->dist_scale_exp + ctx->fb - 10;

  rec->dist_zero = dtq_shl48(magnitude * magnitude * (uint64_t)ctx->inv_lambda_mant,
                             ctx->inv_lambda_exp + ctx->fb - 12);
  rec->qerr_zero = v > 32767 ? 32767 : (int)v;
  rec->zero_ok   = 1;

  // Exact indices: x = X / (1024 W), with X and W both times 64
  {
    uint64_t big_w = 64 * (uint64_t)w * (uint64_t)dtq_level_scale[ctx->gamma][ctx->mq];
    uint64_t big_x = magnitude << (ctx->bdq - ctx->pq + 10);
    uint64_t ls    = (big_x + 512 * big_w) / (1024 * big_w);
    uint64_t lz    = (big_x + 2 * (uint64_t)ctx->dz_offset * big_w) / (1024 * big_w);
    uint64_t k0    = big_x / (2048 * big_w);
    uint64_t k1    = (big_x + 1024 * big_w) / (2048 * big_w);

    if (ls > 32767) ls = 32767;
    if (lz > 32767) lz = 32767;
    if (k0 > 32766) k0 = 32766;
    if (k1 > 32766) k1 = 32766;

    if (ctx->dq) {
      set_cand(rec, (int64_t)v, 0, (int)k0, 2 * (int)k0);
      set_cand(rec, (int64_t)v, 0, (int)k0 + 1, 2 * ((int)k0 + 1));
      set_cand(rec, (int64_t)v, 1, (int)k1, 2 * (int)k1 - 1);
      set_cand(rec, (int64_t)v, 1, (int)k1 + 1, 2 * ((int)k1 + 1) - 1);
    } else if (method == DTQ_METHOD_DZ) {
      set_cand(rec, (int64_t)v, 0, (int)lz, (int)lz);
      rec->zero_ok = lz == 0;
    } else {
      set_cand(rec, (int64_t)v, 0, (int)ls, (int)ls);
      set_cand(rec, (int64_t)v, 0, (int)ls - 1, (int)ls - 1);
    }
  }
}
