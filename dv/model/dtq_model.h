// =============================================================================
// dtq_model.h : transaction-level reference model of the block
// =============================================================================

#ifndef DTQ_MODEL_H
#define DTQ_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------
#define DTQ_REF_NUM_SETS     16
#define DTQ_REF_MAX_COEFS    1024
#define DTQ_REF_METRIC_WORDS 8

// -----------------------------------------------------------------------------
// Job status (metric status field)
// -----------------------------------------------------------------------------
enum {
  DTQ_STATUS_OK          = 0,
  DTQ_STATUS_CANCELLED   = 1,
  DTQ_STATUS_SIZE_ERROR  = 2,
  DTQ_STATUS_QP_ERROR    = 3,
  DTQ_STATUS_FIELD_ERROR = 4,
  DTQ_STATUS_DUP_TAG     = 5,
  DTQ_STATUS_TABLE_ERROR = 6,
  DTQ_STATUS_LEN_ERROR   = 7
};

// Methods
enum {
  DTQ_METHOD_DZ   = 0,
  DTQ_METHOD_RDOQ = 1,
  DTQ_METHOD_SDH  = 2,
  DTQ_METHOD_DQ   = 3
};

// Table image results, numbered as the LOAD_RESULT codes
enum {
  DTQ_IMAGE_OK          = 0,
  DTQ_IMAGE_MALFORMED   = 3,
  DTQ_IMAGE_BAD_COMMAND = 4,
  DTQ_IMAGE_BAD_SET     = 5
};

// -----------------------------------------------------------------------------
// Job descriptor as bound to a table set
// -----------------------------------------------------------------------------
typedef struct {
  int tag;
  int log2w;
  int log2h;
  int comp;
  int qp;
  int intra;
  int ts;
  int scaling_id;
  int method;
  int joint;
  int csign;
} dtq_ref_desc_t;

// Joint Cb-Cr modes, numbered as the standard's TuCResMode
enum {
  DTQ_JOINT_NONE  = 0,
  DTQ_JOINT_MODE1 = 1,
  DTQ_JOINT_MODE2 = 2,
  DTQ_JOINT_MODE3 = 3
};

// -----------------------------------------------------------------------------
// Job result (the metric record unpacked, plus its packed beat)
// -----------------------------------------------------------------------------
typedef struct {
  int      status;
  int      tag;
  int      nonzero;
  int      last_x;
  int      last_y;
  int      any_nonzero;
  uint64_t distortion;
  uint32_t rate;
  uint64_t cost;
  uint64_t lambda;
  int      joint;
  int      sat;
  uint64_t orth;
  uint32_t metric[DTQ_REF_METRIC_WORDS];
  uint64_t energy;
  int64_t  qsum;
  int64_t  psum;
} dtq_ref_result_t;

// -----------------------------------------------------------------------------
// Model state
// -----------------------------------------------------------------------------

// Forget every registered table set and restore the default dead-zone offsets
void dtq_ref_reset(void);

// Parse a table image into set set_id (0..15); num_words * 4 is the LOAD
// length. Returns DTQ_IMAGE_OK or an error code, and an image that fails
// leaves the set invalid
int dtq_ref_load_image(int set_id, const uint32_t *words, int num_words);

// Dead-zone offsets in 1/512 of a step (9 bits each, above 256 stored as 256)
void dtq_ref_set_dz(int intra, int inter);

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------

// Coded region of a descriptor (min(W,32) x min(H,32)); returns the count
int dtq_ref_region(const dtq_ref_desc_t *desc, int *width, int *height);

// Validation only: table, size, field and QP checks in priority order.
// A set_id that is not a valid registered set gives DTQ_STATUS_TABLE_ERROR.
int dtq_ref_validate(int set_id, const dtq_ref_desc_t *desc);

// Quantize one job. coef, level and recon hold the coded region in raster
// order. Error jobs leave level and recon zero and report D = R = J = 0.
// Returns the status.
int dtq_ref_job(int set_id, const dtq_ref_desc_t *desc, const int16_t *coef,
                int16_t *level, int16_t *recon, dtq_ref_result_t *result);

// Joint job: cb and cr hold the two components' coded regions in raster
// order. With joint = 0 cr is not read and the result is that of dtq_ref_job.
// dtq_ref_job on a joint descriptor reads a missing Cr region as zero.
int dtq_ref_joint_job(int set_id, const dtq_ref_desc_t *desc, const int16_t *cb,
                      const int16_t *cr, int16_t *level, int16_t *recon,
                      dtq_ref_result_t *result);

// Joint coefficients c' of count positions, the saturation flag and the exact
// orthogonal total. With joint = 0 coef is a copy of cb and sat = orth = 0.
void dtq_ref_joint_block(int joint, int csign, int count, const int16_t *cb,
                         const int16_t *cr, int16_t *coef, int *sat, uint64_t *orth);

// The same with the remainder rho = t - k c' of every position (0 where a
// mode-1 or mode-3 position saturates, 0 for joint = 0) and the block total
// P = sum of (2 k rho c' + rho^2)
void dtq_ref_joint_remainder(int joint, int csign, int count, const int16_t *cb,
                             const int16_t *cr, int16_t *coef, int8_t *rem, int *sat,
                             uint64_t *orth, int64_t *psum);

// Fixed-point joint value xq = 64 c' + jr (6 fraction bits); 64 coef for joint = 0
int32_t dtq_ref_joint_x(int joint, int coef, int rem);

// Reported D of a job from E, P, Q and orth by its joint mode (E for joint = 0)
uint64_t dtq_ref_joint_distortion(int joint, uint64_t energy, int64_t psum, int64_t qsum,
                                  uint64_t orth);

// Exact rate (U24.8 bits) of a given level array for a job; returns the status
int dtq_ref_rate(int set_id, const dtq_ref_desc_t *desc, const int16_t *level,
                 uint32_t *rate);

// Decoder-side reconstruction of a given level array; returns the status
int dtq_ref_dequant(int set_id, const dtq_ref_desc_t *desc,
                    const int16_t *level, int16_t *recon);

// Job lambda (U32.16); 0 for an invalid job
uint64_t dtq_ref_lambda(int set_id, const dtq_ref_desc_t *desc);

// -----------------------------------------------------------------------------
// Unit-level views
// -----------------------------------------------------------------------------

// Quantizer parameters of a job (dtq_qparam_t), one field per entry:
// bit_depth, qp_prime, shift_p, rem_m, gamma, bd_shift, dz_offset, zero_thr,
// lambda[31:0], lambda[47:32], inv_lambda_mant, inv_lambda_exp,
// dist_scale_mant, dist_scale_exp (exponents sign-extended). Returns the status.
#define DTQ_REF_QPARAM_FIELDS 14
int dtq_ref_qparams(int set_id, const dtq_ref_desc_t *desc, int32_t *fields);

// The sixteen weights of CG (cg_x, cg_y), element 4y + x; returns the status
int dtq_ref_weights(int set_id, const dtq_ref_desc_t *desc, int cg_x, int cg_y,
                    uint8_t *weights);

// Candidates of one coefficient for a block whose largest magnitude is max_mag.
// Entry 2 * qz + parity of the arrays is cand[qz][parity]. Returns the status.
typedef struct {
  int      fb;
  int      valid[4];
  int      level[4];
  uint64_t cost[4];
  int      qerr[4];
  uint64_t dist_zero;
  int      qerr_zero;
  int      zero_ok;
} dtq_ref_cand_t;

int dtq_ref_candidates(int set_id, const dtq_ref_desc_t *desc, int max_mag, int coef,
                       int weight, dtq_ref_cand_t *cand);

// The same for a joint job's coefficient c' and its remainder rho; for an
// ordinary descriptor rem must be 0
int dtq_ref_joint_candidates(int set_id, const dtq_ref_desc_t *desc, int max_mag, int coef,
                             int rem, int weight, dtq_ref_cand_t *cand);

// J = (D << 8) + ((lambda * R) >> 16), truncated to 64 bits
uint64_t dtq_ref_cost(uint64_t distortion, uint32_t rate, uint64_t lambda);

// Pack a result into the eight 32-bit words of the metric beat
void dtq_ref_pack_metric(dtq_ref_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
