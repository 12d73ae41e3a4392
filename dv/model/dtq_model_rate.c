// =============================================================================
// dtq_model_rate.c : rate tables, context classes and accounting
// =============================================================================

#include <string.h>

#include "dtq_model_rate.h"

// -----------------------------------------------------------------------------
// Rate rows
// -----------------------------------------------------------------------------
#define ROW_COEF_LUMA   0
#define ROW_COEF_CHROMA 4
#define ROW_TS_LUMA     8
#define ROW_TS_CHROMA   9
#define ROW_LAST_X_LUMA 10
#define ROW_LAST_Y_LUMA 11
#define ROW_LAST_X_CHR  12
#define ROW_LAST_Y_CHR  13
#define ROW_GROUP       14

static const int group_idx[32] = {
  0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
  8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9
};

uint32_t dtq_rate_entry(const dtq_set_t *set, int row, int entry) {
  if (row >= set->rate_rows) return 0;
  return (set->rate_row[row][entry >> 1] >> (16 * (entry & 1))) & 0xffff;
}

// -----------------------------------------------------------------------------
// Rate sums
// -----------------------------------------------------------------------------
static void meter_entry(dtq_meter_t *meter, uint32_t entry) {
  if (meter->fb < 0) {
    meter->total += entry;
    return;
  }
  meter->total += dtq_conv_entry(entry, meter->fb);
  if (meter->total > DTQ_COST_MAX) meter->total = DTQ_COST_MAX;
}

static void meter_bypass(dtq_meter_t *meter, int bits) {
  if (meter->fb < 0) {
    meter->total += 256 * (uint64_t)bits;
    return;
  }
  meter->total += (uint64_t)bits << meter->fb;
  if (meter->total > DTQ_COST_MAX) meter->total = DTQ_COST_MAX;
}

// -----------------------------------------------------------------------------
// Classes
// -----------------------------------------------------------------------------
int dtq_diag_class(int x, int y) {
  int sum = x + y;
  if (sum < 2) return 0;
  if (sum < 5) return 1;
  if (sum < 10) return 2;
  return 3;
}

static int rice_table(int index) {
  if (index < 7) return 0;
  if (index < 14) return 1;
  if (index < 24) return 2;
  return 3;
}

static int magnitude_of(int value) { return value < 0 ? -value : value; }

// Template of (x, y) from a path's levels held by scan position
void dtq_template(const dtq_job_ctx_t *ctx, const int16_t *path_level, int x, int y,
                  dtq_class_t *cls) {
  static const int offset[5][2] = {{1, 0}, {2, 0}, {0, 1}, {0, 2}, {1, 1}};
  int sum_abs1 = 0;
  int num_sig  = 0;
  int sum_abs  = 0;
  int index;

  for (int n = 0; n < 5; n++) {
    int nx = x + offset[n][0];
    int ny = y + offset[n][1];
    int a;
    if (nx >= ctx->width || ny >= ctx->height) continue;
    if (n == 4 && (x & 3) == 3 && (y & 3) == 3) continue;
    a = magnitude_of(path_level[ctx->raster_to_scan[ny * ctx->width + nx]]);
    if (a > 63) a = 63;
    sum_abs1 += a < 4 + (a & 1) ? a : 4 + (a & 1);
    num_sig += a > 0;
    sum_abs += a;
  }

  cls->sig  = (sum_abs1 + 1) >> 1 > 3 ? 3 : (sum_abs1 + 1) >> 1;
  cls->gtx  = sum_abs1 - num_sig > 4 ? 4 : sum_abs1 - num_sig;
  index     = sum_abs - 20;
  index     = index < 0 ? 0 : (index > 31 ? 31 : index);
  cls->rice = rice_table(index);
  cls->diag = dtq_diag_class(x, y);
}

// -----------------------------------------------------------------------------
// Golomb-Rice remainder length in bits
// -----------------------------------------------------------------------------
int dtq_rem_len(int value, int rice) {
  int prefix = value >> rice;
  int escape;
  int n = 0;
  if (prefix < 5) return prefix + 1 + rice;
  escape = value - (5 << rice);
  escape = (escape >> rice) + 1;
  while (escape > 1) {
    escape >>= 1;
    n++;
  }
  return 6 + 2 * n + rice;
}

// -----------------------------------------------------------------------------
// Coefficient rate, U8.8 bits with 256 per bypass bit
// -----------------------------------------------------------------------------
static void coef_terms(const dtq_job_ctx_t *ctx, const dtq_class_t *cls, int state_set,
                       int magnitude, int with_sig, dtq_meter_t *meter) {
  const dtq_set_t *set  = ctx->set;
  int              row  = (ctx->desc.comp == 0 ? ROW_COEF_LUMA : ROW_COEF_CHROMA) + cls->diag;
  int              base = 24 + 6 * cls->gtx;

  if (with_sig) meter_entry(meter, dtq_rate_entry(set, row, 8 * state_set + 2 * cls->sig + (magnitude > 0)));
  if (magnitude > 0) {
    meter_entry(meter, dtq_rate_entry(set, row, base + (magnitude > 1)));
    meter_bypass(meter, 1);
  }
  if (magnitude > 1) {
    meter_entry(meter, dtq_rate_entry(set, row, base + 2 + (magnitude & 1)));
    meter_entry(meter, dtq_rate_entry(set, row, base + 4 + (magnitude > 3)));
  }
  if (magnitude > 3) meter_bypass(meter, dtq_rem_len((magnitude - 4) >> 1, cls->rice));
}

uint32_t dtq_coef_rate(const dtq_job_ctx_t *ctx, const dtq_class_t *cls, int state_set,
                       int magnitude, int with_sig) {
  dtq_meter_t meter = {-1, 0};
  coef_terms(ctx, cls, state_set, magnitude, with_sig, &meter);
  return (uint32_t)meter.total;
}

uint64_t dtq_coef_cost(const dtq_job_ctx_t *ctx, const dtq_class_t *cls, int state_set,
                       int magnitude, int with_sig) {
  dtq_meter_t meter = {ctx->fb, 0};
  coef_terms(ctx, cls, state_set, magnitude, with_sig, &meter);
  return meter.total;
}

// Last position prefixes and suffix bits
static void last_terms(const dtq_job_ctx_t *ctx, int x, int y, dtq_meter_t *meter) {
  const dtq_set_t *set  = ctx->set;
  int              luma = ctx->desc.comp == 0;
  int              gx   = group_idx[x];
  int              gy   = group_idx[y];

  meter_entry(meter, dtq_rate_entry(set, luma ? ROW_LAST_X_LUMA : ROW_LAST_X_CHR, 10 * (ctx->desc.log2w - 2) + gx));
  meter_entry(meter, dtq_rate_entry(set, luma ? ROW_LAST_Y_LUMA : ROW_LAST_Y_CHR, 10 * (ctx->desc.log2h - 2) + gy));
  if (gx > 3) meter_bypass(meter, (gx >> 1) - 1);
  if (gy > 3) meter_bypass(meter, (gy >> 1) - 1);
}

uint32_t dtq_last_rate(const dtq_job_ctx_t *ctx, int x, int y) {
  dtq_meter_t meter = {-1, 0};
  last_terms(ctx, x, y, &meter);
  return (uint32_t)meter.total;
}

uint64_t dtq_last_cost(const dtq_job_ctx_t *ctx, int x, int y) {
  dtq_meter_t meter = {ctx->fb, 0};
  last_terms(ctx, x, y, &meter);
  return meter.total;
}

// Group flag of a regular CG
uint32_t dtq_group_rate(const dtq_job_ctx_t *ctx, int context, int coded) {
  int base = ctx->desc.comp == 0 ? 0 : 4;
  return dtq_rate_entry(ctx->set, ROW_GROUP, base + 2 * context + coded);
}

// Group flag context from the coded flags of the CGs right and below
int dtq_group_ctx(const dtq_job_ctx_t *ctx, const uint8_t *coded, int cg) {
  int cx  = ctx->cg_x[cg];
  int cy  = ctx->cg_y[cg];
  int sig = 0;
  if (cx + 1 < ctx->cgs_w) sig |= coded[dtq_cg_index(ctx, cx + 1, cy)];
  if (cy + 1 < ctx->cgs_h) sig |= coded[dtq_cg_index(ctx, cx, cy + 1)];
  return sig;
}

int dtq_cg_index(const dtq_job_ctx_t *ctx, int cx, int cy) {
  return ctx->raster_to_scan[(4 * cy) * ctx->width + 4 * cx] >> 4;
}

// -----------------------------------------------------------------------------
// Transform-skip rate
// -----------------------------------------------------------------------------
void dtq_ts_template(const dtq_job_ctx_t *ctx, const int16_t *path_level, int x, int y,
                     dtq_ts_class_t *cls) {
  int left  = x > 0 ? path_level[ctx->raster_to_scan[y * ctx->width + x - 1]] : 0;
  int above = y > 0 ? path_level[ctx->raster_to_scan[(y - 1) * ctx->width + x]] : 0;
  int sign  = (left > 0) - (left < 0) + (above > 0) - (above < 0);
  int ml    = magnitude_of(left);
  int ma    = magnitude_of(above);

  cls->nl   = (ml > 0) + (ma > 0);
  cls->pred = ml > ma ? ml : ma;
  cls->sign = sign == 0 ? 0 : (sign > 0 ? 1 : 2);
}

static void ts_coef_terms(const dtq_job_ctx_t *ctx, const dtq_ts_class_t *cls, int level,
                          dtq_meter_t *meter) {
  int row       = ctx->desc.comp == 0 ? ROW_TS_LUMA : ROW_TS_CHROMA;
  int magnitude = magnitude_of(level);
  int coded;

  meter_entry(meter, dtq_rate_entry(ctx->set, row, 2 * cls->nl + (magnitude > 0)));
  if (magnitude == 0) return;

  if (magnitude == cls->pred)
    coded = 1;
  else if (magnitude < cls->pred)
    coded = magnitude + 1;
  else
    coded = magnitude;

  meter_entry(meter, dtq_rate_entry(ctx->set, row, 6 + 2 * cls->nl + (coded > 1)));
  if (coded > 1) {
    meter_entry(meter, dtq_rate_entry(ctx->set, row, 12 + (coded & 1)));
    meter_entry(meter, dtq_rate_entry(ctx->set, row, 14 + (coded > 3)));
  }
  if (coded > 3) meter_bypass(meter, dtq_rem_len((coded - 4) >> 1, 1));
  meter_entry(meter, dtq_rate_entry(ctx->set, row, 16 + 2 * cls->sign + (level < 0)));
}

uint32_t dtq_ts_coef_rate(const dtq_job_ctx_t *ctx, const dtq_ts_class_t *cls, int level) {
  dtq_meter_t meter = {-1, 0};
  ts_coef_terms(ctx, cls, level, &meter);
  return (uint32_t)meter.total;
}

uint64_t dtq_ts_coef_cost(const dtq_job_ctx_t *ctx, const dtq_ts_class_t *cls, int level) {
  dtq_meter_t meter = {ctx->fb, 0};
  ts_coef_terms(ctx, cls, level, &meter);
  return meter.total;
}

uint32_t dtq_ts_group_rate(const dtq_job_ctx_t *ctx, int context, int coded) {
  int row = ctx->desc.comp == 0 ? ROW_TS_LUMA : ROW_TS_CHROMA;
  return dtq_rate_entry(ctx->set, row, 22 + 2 * context + coded);
}

int dtq_ts_group_ctx(const dtq_job_ctx_t *ctx, const uint8_t *coded, int cg) {
  int cx = ctx->cg_x[cg];
  int cy = ctx->cg_y[cg];
  int nc = 0;
  if (cx > 0) nc += coded[dtq_cg_index(ctx, cx - 1, cy)];
  if (cy > 0) nc += coded[dtq_cg_index(ctx, cx, cy - 1)];
  return nc;
}

// -----------------------------------------------------------------------------
// Exact rate of final levels
// -----------------------------------------------------------------------------
static void rate_regular(const dtq_job_ctx_t *ctx, const int16_t *by_scan, dtq_meter_t *meter) {
  uint8_t  coded[64];
  int      last = -1;
  int      last_cg;
  int      state = 0;
  int      hide  = ctx->scalar_method == DTQ_METHOD_SDH && !ctx->dq;

  for (int k = ctx->count - 1; k >= 0 && last < 0; k--)
    if (by_scan[k] != 0) last = k;
  if (last < 0) return;
  last_cg = last >> 4;

  memset(coded, 0, sizeof(coded));
  for (int k = 0; k <= last; k++)
    if (by_scan[k] != 0) coded[k >> 4] = 1;

  {
    int raster = ctx->scan_to_raster[last];
    last_terms(ctx, raster % ctx->width, raster / ctx->width, meter);
  }

  for (int cg = last_cg; cg >= 0; cg--) {
    int top   = cg == last_cg ? (last & 15) : 15;
    int first = -1;
    int end   = -1;

    if (cg != last_cg && cg != 0) {
      meter_entry(meter, dtq_group_rate(ctx, dtq_group_ctx(ctx, coded, cg), coded[cg]));
      if (!coded[cg]) continue;
    }

    for (int pos = top; pos >= 0; pos--) {
      int         k      = 16 * cg + pos;
      int         raster = ctx->scan_to_raster[k];
      int         a      = by_scan[k] < 0 ? -by_scan[k] : by_scan[k];
      int         state_set = ctx->dq ? (state > 1 ? state - 1 : 0) : 0;
      dtq_class_t cls;

      dtq_template(ctx, by_scan, raster % ctx->width, raster / ctx->width, &cls);
      coef_terms(ctx, &cls, state_set, a, k != last, meter);
      if (ctx->dq) state = dtq_state_next[state][a & 1];
      if (a != 0) {
        if (end < 0) end = pos;
        first = pos;
      }
    }
    if (hide && first >= 0 && end - first > 3) meter->total -= meter->fb < 0 ? 256 : UINT64_C(1) << meter->fb;
  }
}

static void rate_ts(const dtq_job_ctx_t *ctx, const int16_t *by_scan, dtq_meter_t *meter) {
  uint8_t coded[64];
  int     any_before = 0;

  memset(coded, 0, sizeof(coded));
  for (int k = 0; k < ctx->count; k++)
    if (by_scan[k] != 0) coded[k >> 4] = 1;

  for (int cg = 0; cg < ctx->num_cgs; cg++) {
    int inferred = cg == ctx->num_cgs - 1 && !any_before;
    if (!inferred) {
      meter_entry(meter, dtq_ts_group_rate(ctx, dtq_ts_group_ctx(ctx, coded, cg), coded[cg]));
      if (!coded[cg]) continue;
    }
    any_before |= coded[cg];
    for (int pos = 0; pos < 16; pos++) {
      int            k      = 16 * cg + pos;
      int            raster = ctx->scan_to_raster[k];
      dtq_ts_class_t cls;
      dtq_ts_template(ctx, by_scan, raster % ctx->width, raster / ctx->width, &cls);
      ts_coef_terms(ctx, &cls, by_scan[k], meter);
    }
  }
}

static uint64_t measure_block(const dtq_job_ctx_t *ctx, const int16_t *level, int fb) {
  int16_t     by_scan[DTQ_REF_MAX_COEFS];
  dtq_meter_t meter = {fb, 0};
  for (int k = 0; k < ctx->count; k++) by_scan[k] = level[ctx->scan_to_raster[k]];
  if (ctx->desc.ts)
    rate_ts(ctx, by_scan, &meter);
  else
    rate_regular(ctx, by_scan, &meter);
  return meter.total;
}

uint32_t dtq_rate_block(const dtq_job_ctx_t *ctx, const int16_t *level) {
  return (uint32_t)measure_block(ctx, level, -1);
}

// Rate of final levels in the cost domain, every entry converted on its own
uint64_t dtq_rate_block_cost(const dtq_job_ctx_t *ctx, const int16_t *level) {
  return measure_block(ctx, level, ctx->fb);
}
