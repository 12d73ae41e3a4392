// =============================================================================
// dtq_model_int.h : shared internals of the reference model
// =============================================================================

#ifndef DTQ_MODEL_INT_H
#define DTQ_MODEL_INT_H

#include <stdint.h>

#include "dtq_model.h"

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DTQ_NUM_QP       76
#define DTQ_NUM_LISTS    28
#define DTQ_LEVEL_MAX    32767
#define DTQ_DIST_MAX     ((UINT64_C(1) << 48) - 1)
#define DTQ_COST_MAX     ((UINT64_C(1) << 48) - 1)

// Image geometry
#define DTQ_RATE_ROW_BITS      864
#define DTQ_RATE_ROW_BEATS     7
#define DTQ_RATE_ROW_WORDS     (4 * DTQ_RATE_ROW_BEATS)
#define DTQ_MAX_RATE_ROWS      64
#define DTQ_IMAGE_FIXED_BEATS  167
#define DTQ_CHROMA_BEATS       10
#define DTQ_JOINT_CHROMA_BEATS 15

// -----------------------------------------------------------------------------
// One table set as held by a bank
// -----------------------------------------------------------------------------
typedef struct {
  int      valid;
  int      bit_depth;
  int      cb_qp_offset;
  int      cr_qp_offset;
  int      cbcr_qp_offset;
  int      ts_min_qp;
  int      joint;
  uint32_t lambda_scale[DTQ_NUM_QP];
  uint32_t lambda_inverse[DTQ_NUM_QP];
  int      chroma_qp[3][DTQ_NUM_QP];
  int      list_log2[DTQ_NUM_LISTS];
  uint8_t  list_coef[DTQ_NUM_LISTS][64];
  uint8_t  list_dc[DTQ_NUM_LISTS];
  uint8_t  list_min[DTQ_NUM_LISTS];
  int      rate_rows;
  uint32_t rate_row[DTQ_MAX_RATE_ROWS][DTQ_RATE_ROW_WORDS];
} dtq_set_t;

// -----------------------------------------------------------------------------
// Derived parameters of one job
// -----------------------------------------------------------------------------
typedef struct {
  const dtq_set_t *set;
  dtq_ref_desc_t   desc;
  int              width;
  int              height;
  int              count;
  int              cgs_w;
  int              cgs_h;
  int              num_cgs;
  int              bit_depth;
  int              qp_prime;
  int              qp_lambda;
  int              weight4;
  int              gamma;
  int              bd_shift;
  int              dq;
  int              scalar_method;
  int              dz_offset;
  int              pq;
  int              mq;
  int              bdq;
  int              exp_e;
  uint64_t         lambda;
  int              inv_lambda_mant;
  int              inv_lambda_exp;
  int              dist_scale_mant;
  int              dist_scale_exp;
  int              zero_thr;
  int              fb;
  int              max_mag;
  int              any_sig;
  int              last_cg;
  uint64_t         final_cost;
  int              zero_coded_cg;
  uint8_t          weight[DTQ_REF_MAX_COEFS];
  // Joint remainder by raster position, 0 for an ordinary job
  int8_t           rem[DTQ_REF_MAX_COEFS];
  // CG coordinates by CG scan index
  int              cg_x[64];
  int              cg_y[64];
  // Scan: raster index of every global scan position
  int              scan_to_raster[DTQ_REF_MAX_COEFS];
  int              raster_to_scan[DTQ_REF_MAX_COEFS];
} dtq_job_ctx_t;

// -----------------------------------------------------------------------------
// Candidates of one coefficient
// -----------------------------------------------------------------------------
typedef struct {
  int      valid;
  int      level;
  uint64_t cost;
  int      qerr;
} dtq_cand_t;

typedef struct {
  dtq_cand_t cand[2][2];
  uint64_t   dist_zero;
  int        qerr_zero;
  int        zero_ok;
  int        sp;
  int        shd;
} dtq_cand_rec_t;

void dtq_candidates(const dtq_job_ctx_t *ctx, int coef, int weight,
                    dtq_cand_rec_t *rec);

// Candidates of a value xq in 1/64 of a coefficient unit
void dtq_candidates_x(const dtq_job_ctx_t *ctx, int64_t xq, int weight,
                      dtq_cand_rec_t *rec);

// xq of the stored coefficient at a raster position, with its remainder
int64_t dtq_joint_xq(const dtq_job_ctx_t *ctx, int coef, int raster);

// Sign-hiding fix-up; inputs by scan position, out by raster position
void dtq_sdh_fixup(const dtq_job_ctx_t *ctx, const int16_t *coef, const int16_t *by_scan,
                   const int16_t *qerr_of, const int16_t *rate_up, const int16_t *rate_down,
                   int16_t *out);

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
extern const int dtq_level_scale[2][6];
extern const int dtq_diag4x4[16][2];
extern const int dtq_state_next[4][2];

const dtq_set_t *dtq_get_set(int set_id);
int  dtq_job_setup(int set_id, const dtq_ref_desc_t *desc, dtq_job_ctx_t *ctx);
int  dtq_recon_one(const dtq_job_ctx_t *ctx, int raster, int level, int state);
void dtq_dequant_block(const dtq_job_ctx_t *ctx, const int16_t *level,
                       int16_t *recon);
void dtq_qparams(dtq_job_ctx_t *ctx);
void dtq_block_info(dtq_job_ctx_t *ctx, const int16_t *coef);
int  dtq_quant_block(dtq_job_ctx_t *ctx, const int16_t *coef, int16_t *level);
uint32_t dtq_rate_block(const dtq_job_ctx_t *ctx, const int16_t *level);
uint64_t dtq_shl48(uint64_t value, int shift);
int64_t  dtq_shl49s(int64_t value, int shift);
uint64_t dtq_conv_entry(uint32_t entry, int fb);
int64_t  dtq_conv_signed(int rate, int fb);
uint64_t dtq_table_ra(int g, int m);
uint64_t dtq_table_rw(int w);
int  dtq_parse_image(dtq_set_t *set, int set_id, const uint32_t *words,
                     int num_words);

#endif
