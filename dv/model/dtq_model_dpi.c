// =============================================================================
// dtq_model_dpi.c : DPI-C wrapper of the reference model
// =============================================================================

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "dtq_model.h"

// The testbench build compiles this file as C++, and DPI symbols need C linkage
#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Open-array helpers
// -----------------------------------------------------------------------------
static int array_size(const svOpenArrayHandle handle) {
  return handle ? svSize(handle, 1) : 0;
}

static void *array_elem(const svOpenArrayHandle handle, int index) {
  return svGetArrElemPtr1(handle, svLow(handle, 1) + index);
}

static void make_desc(dtq_ref_desc_t *desc, int tag, int log2w, int log2h,
                      int comp, int qp, int intra, int ts, int scaling_id,
                      int method) {
  desc->tag        = tag;
  desc->log2w      = log2w;
  desc->log2h      = log2h;
  desc->comp       = comp;
  desc->qp         = qp;
  desc->intra      = intra;
  desc->ts         = ts;
  desc->scaling_id = scaling_id;
  desc->method     = method;
  desc->joint      = 0;
  desc->csign      = 0;
}

static void make_joint_desc(dtq_ref_desc_t *desc, int tag, int log2w, int log2h,
                            int comp, int qp, int intra, int ts, int scaling_id,
                            int method, int joint, int csign) {
  make_desc(desc, tag, log2w, log2h, comp, qp, intra, ts, scaling_id, method);
  desc->joint = joint;
  desc->csign = csign;
}

// Region size for array bounds; an invalid size reads nothing
static int region_count(const dtq_ref_desc_t *desc) {
  int width;
  int height;
  if (desc->log2w < 2 || desc->log2w > 6 || desc->log2h < 2 || desc->log2h > 6)
    return 0;
  return dtq_ref_region(desc, &width, &height);
}

static void read_shorts(const svOpenArrayHandle handle, int16_t *out, int count) {
  int size = array_size(handle);
  for (int i = 0; i < count; i++)
    out[i] = (i < size) ? *(const int16_t *)array_elem(handle, i) : 0;
}

static void write_shorts(const svOpenArrayHandle handle, const int16_t *in, int count) {
  int size = array_size(handle);
  for (int i = 0; i < size; i++)
    *(int16_t *)array_elem(handle, i) = (i < count) ? in[i] : 0;
}

// -----------------------------------------------------------------------------
// Model state
// -----------------------------------------------------------------------------
void dtq_model_clear(void) { dtq_ref_reset(); }

int dtq_model_set_image(int set_id, const svOpenArrayHandle words) {
  int       count = array_size(words);
  uint32_t *image = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)(count > 0 ? count : 1));
  int       result;
  if (!image) return DTQ_IMAGE_BAD_COMMAND;
  for (int i = 0; i < count; i++) image[i] = *(const uint32_t *)array_elem(words, i);
  result = dtq_ref_load_image(set_id, image, count);
  free(image);
  return result;
}

void dtq_model_set_dz(int intra, int inter) { dtq_ref_set_dz(intra, inter); }

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
int dtq_model_joint_job(int set_id, int tag, int log2w, int log2h, int comp, int qp,
                        int intra, int ts, int scaling_id, int method, int joint, int csign,
                        const svOpenArrayHandle coef, const svOpenArrayHandle coef_cr,
                        const svOpenArrayHandle level, const svOpenArrayHandle recon,
                        const svOpenArrayHandle metric) {
  dtq_ref_desc_t   desc;
  dtq_ref_result_t result;
  int16_t          coef_buf[DTQ_REF_MAX_COEFS];
  int16_t          cr_buf[DTQ_REF_MAX_COEFS];
  int16_t          level_buf[DTQ_REF_MAX_COEFS];
  int16_t          recon_buf[DTQ_REF_MAX_COEFS];
  int              count;
  int              metric_size;

  make_joint_desc(&desc, tag, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  count = region_count(&desc);
  read_shorts(coef, coef_buf, count);
  memset(cr_buf, 0, sizeof(cr_buf));
  if (joint) read_shorts(coef_cr, cr_buf, count);
  memset(level_buf, 0, sizeof(level_buf));
  memset(recon_buf, 0, sizeof(recon_buf));
  dtq_ref_joint_job(set_id, &desc, coef_buf, cr_buf, level_buf, recon_buf, &result);
  write_shorts(level, level_buf, count);
  write_shorts(recon, recon_buf, count);

  metric_size = array_size(metric);
  for (int i = 0; i < metric_size; i++)
    *(uint32_t *)array_elem(metric, i) = (i < DTQ_REF_METRIC_WORDS) ? result.metric[i] : 0;
  return result.status;
}

int dtq_model_job(int set_id, int tag, int log2w, int log2h, int comp, int qp,
                  int intra, int ts, int scaling_id, int method,
                  const svOpenArrayHandle coef, const svOpenArrayHandle level,
                  const svOpenArrayHandle recon, const svOpenArrayHandle metric) {
  return dtq_model_joint_job(set_id, tag, log2w, log2h, comp, qp, intra, ts, scaling_id,
                             method, 0, 0, coef, 0, level, recon, metric);
}

int dtq_model_joint_validate(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                             int ts, int scaling_id, int method, int joint, int csign) {
  dtq_ref_desc_t desc;
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  return dtq_ref_validate(set_id, &desc);
}

int dtq_model_validate(int set_id, int log2w, int log2h, int comp, int qp,
                       int intra, int ts, int scaling_id, int method) {
  return dtq_model_joint_validate(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id,
                                  method, 0, 0);
}

int dtq_model_joint_rate(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                         int ts, int scaling_id, int method, int joint, int csign,
                         const svOpenArrayHandle level, uint32_t *rate) {
  dtq_ref_desc_t desc;
  int16_t        level_buf[DTQ_REF_MAX_COEFS];
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  read_shorts(level, level_buf, region_count(&desc));
  *rate = 0;
  return dtq_ref_rate(set_id, &desc, level_buf, rate);
}

int dtq_model_rate(int set_id, int log2w, int log2h, int comp, int qp,
                   int intra, int ts, int scaling_id, int method,
                   const svOpenArrayHandle level, uint32_t *rate) {
  return dtq_model_joint_rate(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id, method,
                              0, 0, level, rate);
}

int dtq_model_joint_dequant(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                            int ts, int scaling_id, int method, int joint, int csign,
                            const svOpenArrayHandle level, const svOpenArrayHandle recon) {
  dtq_ref_desc_t desc;
  int16_t        level_buf[DTQ_REF_MAX_COEFS];
  int16_t        recon_buf[DTQ_REF_MAX_COEFS];
  int            count;
  int            status;
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  count = region_count(&desc);
  read_shorts(level, level_buf, count);
  memset(recon_buf, 0, sizeof(recon_buf));
  status = dtq_ref_dequant(set_id, &desc, level_buf, recon_buf);
  write_shorts(recon, recon_buf, count);
  return status;
}

int dtq_model_dequant(int set_id, int log2w, int log2h, int comp, int qp,
                      int intra, int ts, int scaling_id, int method,
                      const svOpenArrayHandle level, const svOpenArrayHandle recon) {
  return dtq_model_joint_dequant(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id,
                                 method, 0, 0, level, recon);
}

uint64_t dtq_model_joint_lambda(int set_id, int log2w, int log2h, int comp, int qp,
                                int intra, int ts, int scaling_id, int method, int joint,
                                int csign) {
  dtq_ref_desc_t desc;
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  return dtq_ref_lambda(set_id, &desc);
}

uint64_t dtq_model_lambda(int set_id, int log2w, int log2h, int comp, int qp,
                          int intra, int ts, int scaling_id, int method) {
  return dtq_model_joint_lambda(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id,
                                method, 0, 0);
}

// -----------------------------------------------------------------------------
// Joint block
// -----------------------------------------------------------------------------
void dtq_model_joint_block(int joint, int csign, int count, const svOpenArrayHandle cb,
                           const svOpenArrayHandle cr, const svOpenArrayHandle coef,
                           int *sat, uint64_t *orth) {
  int16_t cb_buf[DTQ_REF_MAX_COEFS];
  int16_t cr_buf[DTQ_REF_MAX_COEFS];
  int16_t coef_buf[DTQ_REF_MAX_COEFS];
  if (count < 0) count = 0;
  if (count > DTQ_REF_MAX_COEFS) count = DTQ_REF_MAX_COEFS;
  read_shorts(cb, cb_buf, count);
  read_shorts(cr, cr_buf, count);
  dtq_ref_joint_block(joint, csign, count, cb_buf, cr_buf, coef_buf, sat, orth);
  write_shorts(coef, coef_buf, count);
}

void dtq_model_joint_remainder(int joint, int csign, int count, const svOpenArrayHandle cb,
                               const svOpenArrayHandle cr, const svOpenArrayHandle coef,
                               const svOpenArrayHandle rem, int *sat, uint64_t *orth,
                               int64_t *psum) {
  int16_t cb_buf[DTQ_REF_MAX_COEFS];
  int16_t cr_buf[DTQ_REF_MAX_COEFS];
  int16_t coef_buf[DTQ_REF_MAX_COEFS];
  int8_t  rem_buf[DTQ_REF_MAX_COEFS];
  int     size = array_size(rem);
  if (count < 0) count = 0;
  if (count > DTQ_REF_MAX_COEFS) count = DTQ_REF_MAX_COEFS;
  read_shorts(cb, cb_buf, count);
  read_shorts(cr, cr_buf, count);
  dtq_ref_joint_remainder(joint, csign, count, cb_buf, cr_buf, coef_buf, rem_buf, sat, orth,
                          psum);
  write_shorts(coef, coef_buf, count);
  for (int i = 0; i < size; i++) *(int8_t *)array_elem(rem, i) = (i < count) ? rem_buf[i] : 0;
}

uint64_t dtq_model_joint_distortion(int joint, uint64_t energy, int64_t psum, int64_t qsum,
                                    uint64_t orth) {
  return dtq_ref_joint_distortion(joint, energy, psum, qsum, orth);
}

// -----------------------------------------------------------------------------
// Unit-level views
// -----------------------------------------------------------------------------
int dtq_model_joint_qparams(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                            int ts, int scaling_id, int method, int joint, int csign,
                            const svOpenArrayHandle fields) {
  dtq_ref_desc_t desc;
  int32_t        values[DTQ_REF_QPARAM_FIELDS];
  int            status;
  int            size = array_size(fields);
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  status = dtq_ref_qparams(set_id, &desc, values);
  for (int i = 0; i < size; i++)
    *(int32_t *)array_elem(fields, i) = i < DTQ_REF_QPARAM_FIELDS ? values[i] : 0;
  return status;
}

int dtq_model_qparams(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                      int ts, int scaling_id, int method, const svOpenArrayHandle fields) {
  return dtq_model_joint_qparams(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id,
                                 method, 0, 0, fields);
}

int dtq_model_weights(int set_id, int log2w, int log2h, int ts, int scaling_id, int cg_x,
                      int cg_y, const svOpenArrayHandle weights) {
  dtq_ref_desc_t desc;
  uint8_t        values[16];
  int            status;
  int            size = array_size(weights);
  make_desc(&desc, 0, log2w, log2h, 0, 0, 0, ts, scaling_id, 0);
  status = dtq_ref_weights(set_id, &desc, cg_x, cg_y, values);
  for (int i = 0; i < size; i++) *(uint8_t *)array_elem(weights, i) = i < 16 ? values[i] : 0;
  return status;
}

int dtq_model_joint_candidates(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                               int ts, int scaling_id, int method, int joint, int csign,
                               int max_mag, int coef, int rem, int weight,
                               const svOpenArrayHandle valid, const svOpenArrayHandle level,
                               const svOpenArrayHandle cost, const svOpenArrayHandle qerr,
                               uint64_t *dist_zero, int *qerr_zero, int *zero_ok, int *fb) {
  dtq_ref_desc_t desc;
  dtq_ref_cand_t cand;
  int            status;
  make_joint_desc(&desc, 0, log2w, log2h, comp, qp, intra, ts, scaling_id, method, joint,
                  csign);
  status = dtq_ref_joint_candidates(set_id, &desc, max_mag, coef, joint ? rem : 0, weight, &cand);
  for (int i = 0; i < 4; i++) {
    if (i < array_size(valid)) *(int32_t *)array_elem(valid, i) = cand.valid[i];
    if (i < array_size(level)) *(int32_t *)array_elem(level, i) = cand.level[i];
    if (i < array_size(cost)) *(uint64_t *)array_elem(cost, i) = cand.cost[i];
    if (i < array_size(qerr)) *(int32_t *)array_elem(qerr, i) = cand.qerr[i];
  }
  *dist_zero = cand.dist_zero;
  *qerr_zero = cand.qerr_zero;
  *zero_ok   = cand.zero_ok;
  *fb        = cand.fb;
  return status;
}

int dtq_model_candidates(int set_id, int log2w, int log2h, int comp, int qp, int intra,
                         int ts, int scaling_id, int method, int max_mag, int coef,
                         int weight, const svOpenArrayHandle valid,
                         const svOpenArrayHandle level, const svOpenArrayHandle cost,
                         const svOpenArrayHandle qerr, uint64_t *dist_zero, int *qerr_zero,
                         int *zero_ok, int *fb) {
  return dtq_model_joint_candidates(set_id, log2w, log2h, comp, qp, intra, ts, scaling_id,
                                    method, 0, 0, max_mag, coef, 0, weight, valid, level, cost,
                                    qerr, dist_zero, qerr_zero, zero_ok, fb);
}

#ifdef __cplusplus
}
#endif
