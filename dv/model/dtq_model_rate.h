// =============================================================================
// dtq_model_rate.h : rate model helpers of the reference model
// =============================================================================

#ifndef DTQ_MODEL_RATE_H
#define DTQ_MODEL_RATE_H

#include "dtq_model_int.h"

// -----------------------------------------------------------------------------
// Context classes
// -----------------------------------------------------------------------------
typedef struct {
  int sig;
  int gtx;
  int rice;
  int diag;
} dtq_class_t;

typedef struct {
  int nl;
  int pred;
  int sign;
} dtq_ts_class_t;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
uint32_t dtq_rate_entry(const dtq_set_t *set, int row, int entry);
int      dtq_diag_class(int x, int y);
int      dtq_rem_len(int value, int rice);
int      dtq_cg_index(const dtq_job_ctx_t *ctx, int cx, int cy);

// Sum of rate terms, raw U8.8 (fb < 0) or cost domain with fb fraction bits
typedef struct {
  int      fb;
  uint64_t total;
} dtq_meter_t;

void     dtq_template(const dtq_job_ctx_t *ctx, const int16_t *path_level, int x, int y,
                      dtq_class_t *cls);
uint32_t dtq_coef_rate(const dtq_job_ctx_t *ctx, const dtq_class_t *cls, int state_set,
                       int magnitude, int with_sig);
uint32_t dtq_last_rate(const dtq_job_ctx_t *ctx, int x, int y);
uint64_t dtq_coef_cost(const dtq_job_ctx_t *ctx, const dtq_class_t *cls, int state_set,
                       int magnitude, int with_sig);
uint64_t dtq_last_cost(const dtq_job_ctx_t *ctx, int x, int y);
uint64_t dtq_rate_block_cost(const dtq_job_ctx_t *ctx, const int16_t *level);
uint64_t dtq_ts_coef_cost(const dtq_job_ctx_t *ctx, const dtq_ts_class_t *cls, int level);
uint32_t dtq_group_rate(const dtq_job_ctx_t *ctx, int context, int coded);
int      dtq_group_ctx(const dtq_job_ctx_t *ctx, const uint8_t *coded, int cg);

void     dtq_ts_template(const dtq_job_ctx_t *ctx, const int16_t *path_level, int x, int y,
                         dtq_ts_class_t *cls);
uint32_t dtq_ts_coef_rate(const dtq_job_ctx_t *ctx, const dtq_ts_class_t *cls, int level);
uint32_t dtq_ts_group_rate(const dtq_job_ctx_t *ctx, int context, int coded);
int      dtq_ts_group_ctx(const dtq_job_ctx_t *ctx, const uint8_t *coded, int cg);

#endif
