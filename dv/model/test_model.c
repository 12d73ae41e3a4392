// =============================================================================
// test_model.c : directed checks of the reference model
// =============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <math.h>
#include <string.h>

#include "dtq_model_rate.h"

// -----------------------------------------------------------------------------
// Check bookkeeping
// -----------------------------------------------------------------------------
static int passed;
static int failed;

static void check(int condition, const char *name, long long got, long long expected) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %lld, expected %lld\n", name, got, expected);
  }
}

#define CHECK_EQ(name, got, expected) \
  check((long long)(got) == (long long)(expected), name, (long long)(got), (long long)(expected))

// Fixed-seed generator
static uint32_t rng_state = 12345u;

static uint32_t rng(void) {
  rng_state = rng_state * 1664525u + 1013904223u;
  return rng_state >> 8;
}

// -----------------------------------------------------------------------------
// Table image builder
// -----------------------------------------------------------------------------
#define JOINT_EXTRA_BEATS (DTQ_JOINT_CHROMA_BEATS - DTQ_CHROMA_BEATS)
#define IMAGE_WORDS_MAX \
  (4 * (DTQ_IMAGE_FIXED_BEATS + JOINT_EXTRA_BEATS + DTQ_MAX_RATE_ROWS * DTQ_RATE_ROW_BEATS))

typedef struct {
  int      set_id;
  int      bit_depth;
  int      cb_qp_offset;
  int      cr_qp_offset;
  int      cbcr_qp_offset;
  int      ts_min_qp;
  int      joint;
  uint32_t kappa;
  int      rate_rows;
  uint16_t rate_fill;
  int      list_weight;
} image_spec_t;

static void put_byte(uint32_t *words, int beat, int byte, int value) {
  int index = 4 * beat + (byte >> 2);
  int shift = 8 * (byte & 3);
  words[index] &= ~(UINT32_C(0xff) << shift);
  words[index] |= (uint32_t)(value & 0xff) << shift;
}

// CbCr mapping with pivots (30, 30) and (42, 36)
static int cbcr_table(int qpi) {
  if (qpi <= 30) return qpi;
  if (qpi <= 42) return 30 + (6 + (qpi - 30) * 6) / 12;
  return 36 + (qpi - 42);
}

static int build_image(const image_spec_t *spec, uint32_t *words) {
  int moved = spec->joint ? JOINT_EXTRA_BEATS : 0;
  int beats = DTQ_IMAGE_FIXED_BEATS + moved + spec->rate_rows * DTQ_RATE_ROW_BEATS;
  int count = 4 * beats;

  memset(words, 0, sizeof(uint32_t) * (size_t)count);

  // Header
  words[0] = 0x54515444u;
  words[1] = 1u | ((uint32_t)spec->set_id << 8);
  words[2] = (uint32_t)(16 * beats);
  words[3] = (uint32_t)spec->rate_rows | ((uint32_t)DTQ_RATE_ROW_BEATS << 16);
  words[4] = 1;
  words[5] = 38;
  words[6] = spec->joint ? DTQ_JOINT_CHROMA_BEATS : DTQ_CHROMA_BEATS;
  words[7] = 116;

  // Slice parameters, the CbCr offset in bits 12:8 of word 3
  words[8]  = (uint32_t)spec->bit_depth;
  words[9]  = (uint32_t)spec->cb_qp_offset & 0x1f;
  words[10] = (uint32_t)spec->cr_qp_offset & 0x1f;
  words[11] = (uint32_t)spec->ts_min_qp | (((uint32_t)spec->cbcr_qp_offset & 0x1f) << 8);

  // Lambda: kappa and its inverse
  for (int i = 0; i < DTQ_NUM_QP; i++) {
    uint64_t inverse = (UINT64_C(1) << 48) / spec->kappa;
    words[12 + 2 * i]     = inverse > 0xffffffffu ? 0xffffffffu : (uint32_t)inverse;
    words[12 + 2 * i + 1] = spec->kappa;
  }

  // Chroma QP: identity over qPi, CbCr by its mapping
  for (int i = 0; i < DTQ_NUM_QP; i++) {
    int qpi = i - 6 * (spec->bit_depth - 8);
    put_byte(words, 41, i, qpi & 0x7f);
    put_byte(words, 41, 80 + i, qpi & 0x7f);
    if (spec->joint) put_byte(words, 41, 160 + i, cbcr_table(qpi) & 0x7f);
  }

  // Scaling lists, DC and smallest weights
  for (int s = 0; s < DTQ_NUM_LISTS; s++) {
    for (int k = 0; k < 64; k++)
      put_byte(words, 51 + moved + 4 * s, k, spec->list_weight + (k & 7));
    put_byte(words, 163 + moved, s, spec->list_weight);
    put_byte(words, 165 + moved, s, spec->list_weight);
  }

  // Rate rows
  for (int r = 0; r < spec->rate_rows; r++)
    for (int k = 0; k < DTQ_RATE_ROW_BITS / 16; k++)
      words[4 * (DTQ_IMAGE_FIXED_BEATS + moved + r * DTQ_RATE_ROW_BEATS) + k / 2] |=
          (uint32_t)spec->rate_fill << (16 * (k & 1));
  return count;
}

static image_spec_t default_spec(int set_id, int bit_depth) {
  image_spec_t spec;
  memset(&spec, 0, sizeof(spec));
  spec.set_id      = set_id;
  spec.bit_depth   = bit_depth;
  spec.kappa       = UINT32_C(1) << 24;
  spec.rate_rows   = DTQ_MAX_RATE_ROWS;
  spec.rate_fill   = 0x0100;
  spec.list_weight = 16;
  return spec;
}

static dtq_ref_desc_t make_desc(int log2w, int log2h, int comp, int qp, int method) {
  dtq_ref_desc_t desc;
  memset(&desc, 0, sizeof(desc));
  desc.tag        = 0x5a;
  desc.log2w      = log2w;
  desc.log2h      = log2h;
  desc.comp       = comp;
  desc.qp         = qp;
  desc.intra      = 1;
  desc.scaling_id = 31;
  desc.method     = method;
  return desc;
}

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------
static uint32_t image[IMAGE_WORDS_MAX];

static void test_image(void) {
  image_spec_t spec = default_spec(3, 10);
  int          count = build_image(&spec, image);

  CHECK_EQ("image ok", dtq_ref_load_image(3, image, count), DTQ_IMAGE_OK);
  CHECK_EQ("image wrong set", dtq_ref_load_image(4, image, count), DTQ_IMAGE_MALFORMED);
  CHECK_EQ("image short", dtq_ref_load_image(5, image, count - 4), DTQ_IMAGE_MALFORMED);
  CHECK_EQ("image odd length", dtq_ref_load_image(5, image, count - 1), DTQ_IMAGE_BAD_COMMAND);
  image[0] ^= 1;
  CHECK_EQ("image magic", dtq_ref_load_image(6, image, count), DTQ_IMAGE_MALFORMED);
  image[0] ^= 1;
  image[8] = 11;
  CHECK_EQ("image bit depth", dtq_ref_load_image(6, image, count), DTQ_IMAGE_MALFORMED);
  CHECK_EQ("failed set is table error",
           dtq_ref_validate(6, &(dtq_ref_desc_t){0, 2, 2, 0, 0, 0, 0, 31, 0, 0, 0}),
           DTQ_STATUS_TABLE_ERROR);
}

static void test_validation(void) {
  image_spec_t   spec8  = default_spec(1, 8);
  image_spec_t   spec10 = default_spec(2, 10);
  dtq_ref_desc_t desc;

  dtq_ref_load_image(1, image, build_image(&spec8, image));
  dtq_ref_load_image(2, image, build_image(&spec10, image));

  desc = make_desc(2, 2, 0, -12, 0);
  CHECK_EQ("qp -12 at 10 bits", dtq_ref_validate(2, &desc), DTQ_STATUS_OK);
  CHECK_EQ("qp -12 at 8 bits", dtq_ref_validate(1, &desc), DTQ_STATUS_QP_ERROR);
  desc.qp = -13;
  CHECK_EQ("qp -13 at 10 bits", dtq_ref_validate(2, &desc), DTQ_STATUS_QP_ERROR);
  desc.qp = 63;
  CHECK_EQ("qp 63", dtq_ref_validate(2, &desc), DTQ_STATUS_OK);
  desc.qp = 64;
  CHECK_EQ("qp 64", dtq_ref_validate(2, &desc), DTQ_STATUS_QP_ERROR);
  desc.comp = 3;
  CHECK_EQ("field before qp", dtq_ref_validate(2, &desc), DTQ_STATUS_FIELD_ERROR);
  desc.log2w = 7;
  CHECK_EQ("size before field", dtq_ref_validate(2, &desc), DTQ_STATUS_SIZE_ERROR);
  CHECK_EQ("table before size", dtq_ref_validate(9, &desc), DTQ_STATUS_TABLE_ERROR);

  desc = make_desc(6, 5, 1, 30, 0);
  CHECK_EQ("chroma 64 wide", dtq_ref_validate(2, &desc), DTQ_STATUS_SIZE_ERROR);
  desc = make_desc(6, 6, 0, 30, 0);
  CHECK_EQ("luma 64x64", dtq_ref_validate(2, &desc), DTQ_STATUS_OK);
  desc.ts = 1;
  CHECK_EQ("ts 64x64", dtq_ref_validate(2, &desc), DTQ_STATUS_SIZE_ERROR);
  desc = make_desc(2, 2, 0, 30, 4);
  CHECK_EQ("method 4", dtq_ref_validate(2, &desc), DTQ_STATUS_FIELD_ERROR);
  desc = make_desc(2, 2, 0, 30, 0);
  desc.scaling_id = 28;
  CHECK_EQ("scaling id 28", dtq_ref_validate(2, &desc), DTQ_STATUS_FIELD_ERROR);
  desc.scaling_id = 27;
  CHECK_EQ("scaling id 27", dtq_ref_validate(2, &desc), DTQ_STATUS_OK);
}

// Levels {3, 2, 4, 0, -1} in decoding order give {6, 3, 8, 0, -2} steps
static void test_dq_example(void) {
  image_spec_t   spec   = default_spec(1, 8);
  dtq_ref_desc_t desc   = make_desc(2, 2, 0, 3, DTQ_METHOD_DQ);
  dtq_job_ctx_t  ctx;
  int16_t        level[16];
  int16_t        recon[16];
  const int      levels[5]   = {3, 2, 4, 0, -1};
  const int      expected[5] = {6, 3, 8, 0, -2};
  int            step;

  dtq_ref_load_image(1, image, build_image(&spec, image));
  dtq_job_setup(1, &desc, &ctx);
  step = (16 * dtq_level_scale[0][(ctx.qp_prime + 1) % 6] << ((ctx.qp_prime + 1) / 6)) >>
         (ctx.bd_shift + 1);
  CHECK_EQ("dq step is exact", step, 16);

  memset(level, 0, sizeof(level));
  for (int k = 0; k < 5; k++) level[ctx.scan_to_raster[4 - k]] = (int16_t)levels[k];
  dtq_ref_dequant(1, &desc, level, recon);
  for (int k = 0; k < 5; k++)
    CHECK_EQ("dq example recon", recon[ctx.scan_to_raster[4 - k]], expected[k] * step);
}

static void test_qp_range(void) {
  image_spec_t   spec = default_spec(2, 10);
  dtq_ref_desc_t desc;
  dtq_job_ctx_t  ctx;
  int16_t        level[16];
  int16_t        recon[16];

  dtq_ref_load_image(2, image, build_image(&spec, image));

  // QP -12: qP' 0, step 640 / 128
  desc = make_desc(2, 2, 0, -12, DTQ_METHOD_RDOQ);
  dtq_job_setup(2, &desc, &ctx);
  CHECK_EQ("qp -12 qp_prime", ctx.qp_prime, 0);
  CHECK_EQ("qp -12 bd_shift", ctx.bd_shift, 7);
  memset(level, 0, sizeof(level));
  level[0] = 1;
  level[5] = -7;
  dtq_ref_dequant(2, &desc, level, recon);
  CHECK_EQ("qp -12 level 1", recon[0], 5);
  CHECK_EQ("qp -12 level -7", recon[5], -35);

  // QP 63: qP' 75
  desc = make_desc(2, 2, 0, 63, DTQ_METHOD_RDOQ);
  dtq_job_setup(2, &desc, &ctx);
  CHECK_EQ("qp 63 qp_prime", ctx.qp_prime, 75);
  level[0] = 1;
  level[5] = -2;
  dtq_ref_dequant(2, &desc, level, recon);
  CHECK_EQ("qp 63 level 1", recon[0], 29184);
  CHECK_EQ("qp 63 level -2 clips", recon[5], -32768);

  // QP 63 with DQ: qP 76, level 1 in state 0 clips to 32767
  desc = make_desc(2, 2, 0, 63, DTQ_METHOD_DQ);
  memset(level, 0, sizeof(level));
  level[0] = 1;
  dtq_ref_dequant(2, &desc, level, recon);
  CHECK_EQ("qp 63 dq level 1", recon[0], 32767);

  // Transform skip: bdShift 10, qP raised to ts_min_qp
  spec           = default_spec(4, 10);
  spec.ts_min_qp = 16;
  dtq_ref_load_image(4, image, build_image(&spec, image));
  desc    = make_desc(2, 2, 0, -12, DTQ_METHOD_DQ);
  desc.ts = 1;
  dtq_job_setup(4, &desc, &ctx);
  CHECK_EQ("ts qp_prime", ctx.qp_prime, 16);
  CHECK_EQ("ts bd_shift", ctx.bd_shift, 10);
  CHECK_EQ("ts dq is scalar", ctx.dq, 0);
  memset(level, 0, sizeof(level));
  level[0] = 3;
  dtq_ref_dequant(4, &desc, level, recon);
  CHECK_EQ("ts level 3", recon[0], ((16 * 64 << 2) * 3 + 512) >> 10);
}

static void test_gamma(void) {
  image_spec_t   spec = default_spec(1, 8);
  dtq_ref_desc_t desc;
  dtq_job_ctx_t  ctx;

  dtq_ref_load_image(1, image, build_image(&spec, image));
  desc = make_desc(2, 3, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("4x8 gamma", ctx.gamma, 1);
  CHECK_EQ("4x8 bd_shift", ctx.bd_shift, 8 + 1 + 2 - 5);
  desc = make_desc(2, 4, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("4x16 gamma", ctx.gamma, 0);
  CHECK_EQ("4x16 bd_shift", ctx.bd_shift, 8 + 0 + 3 - 5);
  desc = make_desc(5, 3, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("32x8 gamma", ctx.gamma, 0);
  CHECK_EQ("32x8 bd_shift", ctx.bd_shift, 8 + 0 + 4 - 5);
  desc = make_desc(5, 6, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("32x64 gamma", ctx.gamma, 1);
  CHECK_EQ("32x64 region", ctx.count, 1024);
  desc.ts = 1;
  desc    = make_desc(2, 3, 0, 30, DTQ_METHOD_RDOQ);
  desc.ts = 1;
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("4x8 ts gamma", ctx.gamma, 0);
}

static void test_scan(void) {
  image_spec_t   spec = default_spec(1, 8);
  dtq_ref_desc_t desc = make_desc(4, 3, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_ctx_t  ctx;

  dtq_ref_load_image(1, image, build_image(&spec, image));
  dtq_job_setup(1, &desc, &ctx);

  // 16x8: CG order (0,0), (0,1), (1,0), (1,1), (2,0), (2,1), (3,0), (3,1)
  CHECK_EQ("scan 1 is (0,1)", ctx.scan_to_raster[1], 16);
  CHECK_EQ("scan 2 is (1,0)", ctx.scan_to_raster[2], 1);
  CHECK_EQ("cg 1 is (0,1)", ctx.scan_to_raster[16], 4 * 16);
  CHECK_EQ("cg 2 is (1,0)", ctx.scan_to_raster[32], 4);
  CHECK_EQ("cg 7 is (3,1)", ctx.scan_to_raster[112], 4 * 16 + 12);
  CHECK_EQ("last scan", ctx.scan_to_raster[127], 7 * 16 + 15);
}

static void test_chroma_qp(void) {
  image_spec_t   spec = default_spec(2, 10);
  dtq_ref_desc_t desc;
  dtq_job_ctx_t  ctx;

  spec.cb_qp_offset = -3;
  spec.cr_qp_offset = 12;
  dtq_ref_load_image(2, image, build_image(&spec, image));
  desc = make_desc(2, 2, 1, 30, DTQ_METHOD_RDOQ);
  dtq_job_setup(2, &desc, &ctx);
  CHECK_EQ("cb qp", ctx.qp_prime, 30 - 3 + 12);
  desc = make_desc(2, 2, 2, 60, DTQ_METHOD_RDOQ);
  dtq_job_setup(2, &desc, &ctx);
  CHECK_EQ("cr qp clips at 63", ctx.qp_prime, 63 + 12);
  desc = make_desc(2, 2, 1, -12, DTQ_METHOD_RDOQ);
  dtq_job_setup(2, &desc, &ctx);
  CHECK_EQ("cb qp clips low", ctx.qp_prime, 0);
}

static void test_weights(void) {
  image_spec_t   spec = default_spec(1, 8);
  dtq_ref_desc_t desc;
  dtq_job_ctx_t  ctx;

  spec.list_weight = 20;
  dtq_ref_load_image(1, image, build_image(&spec, image));

  // 8x8 list on 32x16: i = x >> 2, j = y >> 1; DC replaced for id > 13
  desc            = make_desc(5, 4, 0, 30, DTQ_METHOD_RDOQ);
  desc.scaling_id = 20;
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("weight dc", ctx.weight[0], 20);
  CHECK_EQ("weight (1,0)", ctx.weight[1], 20);
  CHECK_EQ("weight (4,0)", ctx.weight[4], 21);
  CHECK_EQ("weight (31,15)", ctx.weight[15 * 32 + 31], 27);

  // 4x4 list on 8x8: i = x >> 1
  desc            = make_desc(3, 3, 0, 30, DTQ_METHOD_RDOQ);
  desc.scaling_id = 3;
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("4x4 list (2,0)", ctx.weight[2], 21);
  CHECK_EQ("4x4 list (7,7)", ctx.weight[63], 20 + 3);

  // Transform skip ignores the list
  desc.ts = 1;
  dtq_job_setup(1, &desc, &ctx);
  CHECK_EQ("ts weight", ctx.weight[63], 16);
}

static void test_zero_block(void) {
  image_spec_t     spec = default_spec(1, 8);
  dtq_ref_result_t result;
  int16_t          coef[64];
  int16_t          level[64];
  int16_t          recon[64];
  uint64_t         sum = 0;

  dtq_ref_load_image(1, image, build_image(&spec, image));
  for (int method = 0; method < 4; method++) {
    dtq_ref_desc_t desc = make_desc(3, 3, 0, 37, method);
    sum = 0;
    for (int i = 0; i < 64; i++) {
      coef[i] = (int16_t)((i % 3) - 1);
      sum += (uint64_t)(coef[i] * coef[i]);
    }
    dtq_ref_job(1, &desc, coef, level, recon, &result);
    CHECK_EQ("zero block status", result.status, DTQ_STATUS_OK);
    CHECK_EQ("zero block any", result.any_nonzero, 0);
    CHECK_EQ("zero block D", result.distortion, sum);
    CHECK_EQ("zero block R", result.rate, 0);
    CHECK_EQ("zero block J", result.cost, sum << 8);
    CHECK_EQ("zero block metric word 1", result.metric[1], (uint32_t)(sum << 2));
  }
}

static void test_error_job(void) {
  dtq_ref_result_t result;
  int16_t          coef[16] = {100};
  int16_t          level[16];
  int16_t          recon[16];
  dtq_ref_desc_t   desc = make_desc(2, 2, 0, 30, 5);

  dtq_ref_job(1, &desc, coef, level, recon, &result);
  CHECK_EQ("error job status", result.status, DTQ_STATUS_FIELD_ERROR);
  CHECK_EQ("error job word 0", result.metric[0], 0x5a | (DTQ_STATUS_FIELD_ERROR << 8));
  CHECK_EQ("error job word 1", result.metric[1], 0);
}

static void test_metric_layout(void) {
  dtq_ref_result_t result;
  memset(&result, 0, sizeof(result));
  result.tag         = 0xa5;
  result.status      = 0;
  result.nonzero     = 1024;
  result.last_x      = 31;
  result.last_y      = 17;
  result.any_nonzero = 1;
  result.distortion  = UINT64_C(0xfedcba987654);
  result.rate        = 0x12345678u;
  result.cost        = UINT64_C(0x0123456789abcdef);
  dtq_ref_pack_metric(&result);
  CHECK_EQ("metric word 0", result.metric[0],
           0xa5u | (1024u << 12) | (31u << 23) | (1u << 28));
  CHECK_EQ("metric word 1", result.metric[1],
           1u | 2u | (uint32_t)(result.distortion << 2));
  CHECK_EQ("metric word 2", result.metric[2],
           (uint32_t)(result.distortion >> 30) | (result.rate << 18));
  CHECK_EQ("metric word 3", result.metric[3],
           (result.rate >> 14) | (uint32_t)(result.cost << 18));
  CHECK_EQ("metric word 4", result.metric[4], (uint32_t)(result.cost >> 14));
  CHECK_EQ("metric word 5", result.metric[5], (uint32_t)(result.cost >> 46));
  CHECK_EQ("metric word 6", result.metric[6], 0);

  // J at full scale, computed separately with exact integers
  check(dtq_ref_cost(DTQ_DIST_MAX, 0xffffffffu, DTQ_DIST_MAX) == UINT64_C(0x00fffffefffeff00),
        "J at full scale", 0, 0);
  check(dtq_ref_cost(1000, 256, UINT64_C(3) << 16) == (UINT64_C(1000) << 8) + 768, "J small", 0, 0);
  CHECK_EQ("metric word 7", result.metric[7], 0);
}

static void test_rate_pieces(void) {
  image_spec_t   spec = default_spec(1, 8);
  dtq_ref_desc_t desc = make_desc(4, 4, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_ctx_t  ctx;
  int16_t        path[256];
  dtq_class_t    cls;

  CHECK_EQ("remlen 0 k0", dtq_rem_len(0, 0), 1);
  CHECK_EQ("remlen 4 k0", dtq_rem_len(4, 0), 5);
  CHECK_EQ("remlen 5 k0", dtq_rem_len(5, 0), 6);
  CHECK_EQ("remlen 6 k0", dtq_rem_len(6, 0), 8);
  CHECK_EQ("remlen 9 k1", dtq_rem_len(9, 1), 6);
  CHECK_EQ("remlen 10 k1", dtq_rem_len(10, 1), 7);
  CHECK_EQ("remlen 13 k1", dtq_rem_len(13, 1), 9);

  dtq_ref_load_image(1, image, build_image(&spec, image));
  dtq_job_setup(1, &desc, &ctx);
  memset(path, 0, sizeof(path));

  // Neighbours of (2, 1): (3,1)=1, (4,1)=7, (2,2)=2, (2,3)=0, (3,2)=70
  path[ctx.raster_to_scan[1 * 16 + 3]] = 1;
  path[ctx.raster_to_scan[1 * 16 + 4]] = -7;
  path[ctx.raster_to_scan[2 * 16 + 2]] = 2;
  path[ctx.raster_to_scan[2 * 16 + 3]] = 70;
  dtq_template(&ctx, path, 2, 1, &cls);
  // sumAbs1 = 1 + 5 + 2 + 5 = 13, numSig 4, sumAbs = 1 + 7 + 2 + 63 = 73
  CHECK_EQ("template sig class", cls.sig, 3);
  CHECK_EQ("template gtx class", cls.gtx, 4);
  CHECK_EQ("template rice", cls.rice, 3);
  CHECK_EQ("template diag", cls.diag, 1);

  // Diagonal neighbour of CG position (3, 3) is not used
  memset(path, 0, sizeof(path));
  path[ctx.raster_to_scan[4 * 16 + 4]] = 3;
  dtq_template(&ctx, path, 3, 3, &cls);
  CHECK_EQ("template (3,3) diagonal", cls.sig, 0);
  dtq_template(&ctx, path, 2, 3, &cls);
  CHECK_EQ("template (2,3) right 2", cls.sig, 0);
  dtq_template(&ctx, path, 3, 2, &cls);
  CHECK_EQ("template (3,2) below 2", cls.sig, 0);
  dtq_template(&ctx, path, 4, 3, &cls);
  CHECK_EQ("template (4,3) below", cls.sig, 2);
  dtq_template(&ctx, path, 3, 4, &cls);
  CHECK_EQ("template (3,4) right", cls.sig, 2);

  // Last position: fill 0x100 per entry, x = 13 (group 7, 2 suffix bits), y = 2
  CHECK_EQ("last rate", dtq_last_rate(&ctx, 13, 2), 0x100 + 0x100 + 2 * 256);
}

// With a negligible lambda the decisions follow the distortion alone
static void test_small_lambda(void) {
  image_spec_t     spec = default_spec(1, 10);
  dtq_ref_result_t result;
  dtq_job_ctx_t    ctx;
  int16_t          coef[256];
  int16_t          level[256];
  int16_t          recon[256];
  int              bad_rdoq = 0;
  int              bad_dq   = 0;

  spec.kappa = UINT32_C(1) << 17;
  dtq_ref_load_image(1, image, build_image(&spec, image));
  for (int trial = 0; trial < 50; trial++) {
    for (int i = 0; i < 256; i++) coef[i] = (int16_t)((int)(rng() % 8001) - 4000);

    dtq_ref_desc_t desc = make_desc(4, 4, 0, 20 + trial % 20, DTQ_METHOD_RDOQ);
    dtq_ref_job(1, &desc, coef, level, recon, &result);
    dtq_job_setup(1, &desc, &ctx);
    for (int i = 0; i < 256; i++) {
      double step = 16.0 * dtq_level_scale[ctx.gamma][ctx.mq] * ldexp(1.0, ctx.pq - ctx.bdq);
      double v    = fabs((double)coef[i]) / step;
      int    got  = level[i] < 0 ? -level[i] : level[i];
      // lambda of Delta^2 / 128 moves a decision by a few hundredths of a step
      if (got != (int)floor(v + 0.5) && fabs(v - floor(v) - 0.5) > 0.1) {
        if (bad_rdoq < 5) printf("RDOQ small lambda: coef %d v %f level %d\n", coef[i], v, got);
        bad_rdoq++;
      }
    }

    desc.method = DTQ_METHOD_DQ;
    dtq_ref_job(1, &desc, coef, level, recon, &result);
    dtq_job_setup(1, &desc, &ctx);
    for (int i = 0; i < 256; i++) {
      double step = 16.0 * dtq_level_scale[ctx.gamma][ctx.mq] * ldexp(1.0, ctx.pq - ctx.bdq);
      if (fabs((double)coef[i] - recon[i]) > 2.0 * step + 1.0) bad_dq++;
    }
  }
  CHECK_EQ("small lambda RDOQ rounds", bad_rdoq, 0);
  CHECK_EQ("small lambda DQ within two steps", bad_dq, 0);
}

// Parity fix-up on crafted CGs
static int sdh_run(const int16_t *by_scan, const int16_t *qerr, const int16_t *rate_up,
                   const int16_t *rate_down, const int16_t *coef, int16_t *out, dtq_job_ctx_t *ctx) {
  dtq_ref_desc_t desc = make_desc(2, 2, 0, 30, DTQ_METHOD_SDH);
  dtq_job_setup(1, &desc, ctx);
  dtq_block_info(ctx, coef);
  for (int k = 0; k < 16; k++) out[ctx->scan_to_raster[k]] = by_scan[k];
  dtq_sdh_fixup(ctx, coef, by_scan, qerr, rate_up, rate_down, out);
  return 0;
}

static void test_sdh(void) {
  image_spec_t  spec = default_spec(1, 8);
  dtq_job_ctx_t ctx;
  int16_t       by_scan[16];
  int16_t       qerr[16];
  int16_t       rate_up[16];
  int16_t       rate_down[16];
  int16_t       coef[16];
  int16_t       out[16];
  int           changed;

  dtq_ref_load_image(1, image, build_image(&spec, image));
  for (int k = 0; k < 16; k++) {
    coef[k]      = (int16_t)(k & 1 ? -50 : 50);
    qerr[k]      = 0;
    rate_up[k]   = 256;
    rate_down[k] = 256;
  }

  // First and last exactly 3 apart: left alone although the parity is wrong
  memset(by_scan, 0, sizeof(by_scan));
  by_scan[0] = -1;
  by_scan[3] = 1;
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  changed = 0;
  for (int k = 0; k < 16; k++) changed += out[ctx.scan_to_raster[k]] != by_scan[k];
  CHECK_EQ("sdh span 3 untouched", changed, 0);

  // Four apart with the wrong parity: exactly one magnitude moves by one
  by_scan[3] = 0;
  by_scan[4] = 1;
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  changed = 0;
  {
    int sum   = 0;
    int first = 0;
    for (int k = 0; k < 16; k++) {
      int value = out[ctx.scan_to_raster[k]];
      changed += value != by_scan[k];
      sum += value < 0 ? -value : value;
      if (value != 0 && first == 0) first = value;
    }
    CHECK_EQ("sdh span 4 one change", changed, 1);
    CHECK_EQ("sdh span 4 parity", (first < 0) == (sum & 1), 1);
  }

  // The cheapest move raises a zero between first and last
  for (int k = 0; k < 16; k++) rate_up[k] = rate_down[k] = 512;
  qerr[2]    = 2048;
  rate_up[2] = 0;
  coef[1]    = 50;
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  CHECK_EQ("sdh raises zero", out[ctx.scan_to_raster[2]], 1);
  coef[1] = -50;
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  CHECK_EQ("sdh raised zero takes the coefficient sign", out[ctx.scan_to_raster[2]], -1);

  // Equal costs: the lowest scan position wins, then the up move
  for (int k = 0; k < 16; k++) {
    qerr[k]    = 0;
    rate_up[k] = rate_down[k] = 0;
  }
  by_scan[0] = -2;
  by_scan[4] = 2;
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  CHECK_EQ("sdh tie to lowest position and up", out[ctx.scan_to_raster[0]], -3);

  // Case B: the first 1 may drop only if the span stays above 3
  for (int k = 0; k < 16; k++) rate_up[k] = rate_down[k] = 4096;
  memset(by_scan, 0, sizeof(by_scan));
  by_scan[0]   = 1;
  by_scan[1]   = 1;
  by_scan[6]   = 1;
  rate_down[0] = -4096;
  // S = 3 with a positive first level: dropping position 0 leaves f2 = 1, span 5, S - 1 even
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  CHECK_EQ("sdh case B allowed", out[ctx.scan_to_raster[0]], 0);
  by_scan[6] = 0;
  by_scan[4] = 1;
  by_scan[5] = 0;
  // f2 = 1 and l = 4: span 3 after the drop, so the drop is refused and
  // the equal-cost up move at position 0 is taken instead
  sdh_run(by_scan, qerr, rate_up, rate_down, coef, out, &ctx);
  CHECK_EQ("sdh case B refused", out[ctx.scan_to_raster[0]], 2);
}

static void random_rate_rows(uint32_t *words, int rows) {
  for (int r = 0; r < rows; r++)
    for (int k = 0; k < DTQ_RATE_ROW_BITS / 16; k++) {
      uint32_t value = 16 + rng() % 2048;
      words[4 * (DTQ_IMAGE_FIXED_BEATS + r * DTQ_RATE_ROW_BEATS) + k / 2] &= ~(UINT32_C(0xffff) << (16 * (k & 1)));
      words[4 * (DTQ_IMAGE_FIXED_BEATS + r * DTQ_RATE_ROW_BEATS) + k / 2] |= value << (16 * (k & 1));
    }
}

// Hand-computed rates of small level patterns
static uint32_t row_entry(int row, int entry) {
  uint32_t word = image[4 * (DTQ_IMAGE_FIXED_BEATS + row * DTQ_RATE_ROW_BEATS) + entry / 2];
  return (word >> (16 * (entry & 1))) & 0xffff;
}

static void test_rate_hand(void) {
  image_spec_t   spec = default_spec(3, 8);
  dtq_ref_desc_t desc = make_desc(2, 2, 0, 30, DTQ_METHOD_RDOQ);
  dtq_job_ctx_t  ctx;
  int16_t        level[16];
  uint32_t       rate;
  uint32_t       expect;
  int            count = build_image(&spec, image);

  random_rate_rows(image, spec.rate_rows);
  dtq_ref_load_image(3, image, count);
  dtq_job_setup(3, &desc, &ctx);

  // One level 1 at DC: last (0,0), gt1 flag 0, sign
  memset(level, 0, sizeof(level));
  level[0] = 1;
  dtq_ref_rate(3, &desc, level, &rate);
  expect = row_entry(10, 0) + row_entry(11, 0) + row_entry(0, 24) + 256;
  CHECK_EQ("hand rate DC 1", rate, expect);

  // Level -5 at (1,0) (scan 2) and 2 at DC (scan 0), scan 1 zero
  level[0] = 2;
  level[1] = -5;
  dtq_ref_rate(3, &desc, level, &rate);
  // (1,0): last x group 1, y group 0; magnitude 5 with the empty template, no sig
  expect = row_entry(10, 1) + row_entry(11, 0);
  expect += row_entry(0, 24 + 1) + row_entry(0, 24 + 2 + 1) + row_entry(0, 24 + 4 + 1) + 256 +
            256 * (uint32_t)dtq_rem_len(0, 0);
  // (0,1): neighbours (1,1), (2,1), (0,2), (0,3), (1,2) all zero: sig 0 in class 0
  expect += row_entry(0, 0);
  // (0,0): neighbour (1,0) = 5, so sumAbs1 = 5, numSig = 1: sig class 3, gtx 4
  expect += row_entry(0, 2 * 3 + 1) + row_entry(0, 24 + 24 + 1) + row_entry(0, 24 + 24 + 2) +
            row_entry(0, 24 + 24 + 4) + 256;
  CHECK_EQ("hand rate two levels", rate, expect);

  // Chroma DQ: states change the sig row; levels 1 at scan 3 then 1 at scan 0
  desc = make_desc(2, 2, 1, 30, DTQ_METHOD_DQ);
  memset(level, 0, sizeof(level));
  level[ctx.scan_to_raster[3]] = 1;
  level[0]                     = 1;
  dtq_ref_rate(3, &desc, level, &rate);
  // scan 3 = (0,2): last x group 0, y group 2, chroma rows 12, 13, diag class 1
  expect = row_entry(12, 0) + row_entry(13, 2) + row_entry(4 + 1, 24) + 256;
  // state 0 -> 2 after an odd level; scan 2 = (1,0) and scan 1 = (0,1) in state 2 (set 1)
  // (1,0) template: (2,0), (3,0), (1,1), (1,2), (2,1): zero; (0,1) template: (0,2) = 1
  expect += row_entry(4 + 0, 8 * 1 + 0);
  // state after a zero in state 2 is 1 (set 0): (0,1) with sumAbs1 1 -> sig class 1
  expect += row_entry(4 + 0, 8 * 0 + 2 * 1 + 0);
  // state 1 -> 2 after zero; (0,0) in state 2 (set 1) sees (0,2) = 1: sig class 1, gtx 0
  expect += row_entry(4 + 0, 8 * 1 + 2 * 1 + 1) + row_entry(4 + 0, 24) + 256;
  CHECK_EQ("hand rate chroma DQ", rate, expect);

  // Transform skip: 3 at (0,0) and -3 at (1,0), the only CG inferred coded
  desc    = make_desc(2, 2, 0, 30, DTQ_METHOD_RDOQ);
  desc.ts = 1;
  memset(level, 0, sizeof(level));
  level[0] = 3;
  level[1] = -3;
  dtq_ref_rate(3, &desc, level, &rate);
  expect = row_entry(8, 1) + row_entry(8, 7) + row_entry(8, 13) + row_entry(8, 14) + row_entry(8, 16);
  // (1,0) equals the predictor 3, so it is coded as 1, with sign class 1
  expect += row_entry(8, 3) + row_entry(8, 8) + row_entry(8, 19);
  expect += 11 * row_entry(8, 0) + 3 * row_entry(8, 2);
  CHECK_EQ("hand rate transform skip", rate, expect);
}

// -----------------------------------------------------------------------------
// Constant tables, cost binary point and table-entry conversion
// -----------------------------------------------------------------------------
static void test_cost_point(void) {
  image_spec_t   spec = default_spec(12, 10);
  dtq_ref_desc_t desc = make_desc(5, 5, 0, -12, DTQ_METHOD_RDOQ);
  dtq_ref_cand_t cand;

  // Both reciprocal tables round down
  CHECK_EQ("RA[0][5] floor of 2^24 / 72", dtq_table_ra(0, 5), 233016);
  CHECK_EQ("RA[1][5] floor of 2^24 / 102", dtq_table_ra(1, 5), 164482);
  CHECK_EQ("RW[13] floor of 2^22 / 13", dtq_table_rw(13), 322638);
  CHECK_EQ("RW[16]", dtq_table_rw(16), 1 << 19);
  CHECK_EQ("RW[255] floor of 2^26 / 255", dtq_table_rw(255), 263172);

  // kappa 1.0, 32x32 at QP -12 and 10 bits: inv_lambda_exp = -14, so
  // fb = 29 - 10 - 30 + 14 = 3 for full-scale coefficients
  spec.kappa = UINT32_C(1) << 24;
  dtq_ref_load_image(12, image, build_image(&spec, image));
  dtq_ref_candidates(12, &desc, 32767, 100, 16, &cand);
  CHECK_EQ("fb full scale 32x32 QP -12", cand.fb, 3);
  dtq_ref_candidates(12, &desc, 16383, 100, 16, &cand);
  CHECK_EQ("fb one bit less magnitude", cand.fb, 5);

  // kappa 1/64 lifts inv_lambda_exp to -8: 29 - 10 - 30 + 8 = -3, clipped to 0
  spec.kappa = UINT32_C(1) << 18;
  dtq_ref_load_image(13, image, (spec.set_id = 13, build_image(&spec, image)));
  dtq_ref_candidates(13, &desc, 32767, 100, 16, &cand);
  CHECK_EQ("fb clipped to 0", cand.fb, 0);

  // Upper clip: 4x4 at QP 51, magnitude 1
  desc = make_desc(2, 2, 0, 51, DTQ_METHOD_RDOQ);
  dtq_ref_candidates(12, &desc, 1, 1, 16, &cand);
  CHECK_EQ("fb clipped to 24", cand.fb, 24);

  // conv(e) = floor(e * 2^fb / 2^8)
  CHECK_EQ("conv 511 fb 3", dtq_conv_entry(511, 3), 15);
  CHECK_EQ("conv 31 fb 3", dtq_conv_entry(31, 3), 0);
  CHECK_EQ("conv 511 fb 0", dtq_conv_entry(511, 0), 1);
  CHECK_EQ("conv 511 fb 8", dtq_conv_entry(511, 8), 511);
  CHECK_EQ("conv 511 fb 10", dtq_conv_entry(511, 10), 2044);
  CHECK_EQ("conv signed -1 fb 3", dtq_conv_signed(-1, 3), -1);
  CHECK_EQ("conv signed -32 fb 3", dtq_conv_signed(-32, 3), -1);
  CHECK_EQ("conv signed -33 fb 3", dtq_conv_signed(-33, 3), -2);
  CHECK_EQ("conv signed 33 fb 3", dtq_conv_signed(33, 3), 1);
  CHECK_EQ("conv signed -255 fb 0", dtq_conv_signed(-255, 0), -1);
  CHECK_EQ("conv signed -5 fb 12", dtq_conv_signed(-5, 12), -80);
}

// Below 8 fraction bits every entry is truncated on its own before the sum
static void test_cost_point_rates(void) {
  image_spec_t   spec = default_spec(12, 10);
  dtq_ref_desc_t desc = make_desc(5, 5, 0, -12, DTQ_METHOD_RDOQ);
  dtq_job_ctx_t  ctx;
  dtq_class_t    cls  = {1, 2, 0, 1};
  static int16_t coef[1024];
  uint64_t       expect;
  int            count;

  spec.kappa = UINT32_C(1) << 24;
  count      = build_image(&spec, image);
  random_rate_rows(image, spec.rate_rows);
  dtq_ref_load_image(12, image, count);
  memset(coef, 0, sizeof(coef));
  coef[5] = 32767;
  dtq_job_setup(12, &desc, &ctx);
  dtq_block_info(&ctx, coef);
  CHECK_EQ("fb of the rate job", ctx.fb, 3);

  // Magnitude 6: sig, gt1, parity, gt3 and 3 bypass bits (sign, remainder 2)
  expect = row_entry(1, 3) / 32 + row_entry(1, 24 + 12 + 1) / 32 + row_entry(1, 24 + 12 + 2) / 32 +
           row_entry(1, 24 + 12 + 4 + 1) / 32 + 3 * 8;
  CHECK_EQ("coefficient cost fb 3", dtq_coef_cost(&ctx, &cls, 0, 6, 1), expect);

  // Last (13, 2) in 32x32: x group 7 with 2 suffix bits, y group 2
  expect = row_entry(10, 30 + 7) / 32 + row_entry(11, 30 + 2) / 32 + 2 * 8;
  CHECK_EQ("last cost fb 3", dtq_last_cost(&ctx, 13, 2), expect);
}

// -----------------------------------------------------------------------------
// Candidates exactly at half steps (worked examples of the specification)
// -----------------------------------------------------------------------------
static void test_half_step(void) {
  image_spec_t   spec = default_spec(14, 8);
  dtq_ref_desc_t desc;
  dtq_ref_cand_t cand;

  dtq_ref_load_image(14, image, build_image(&spec, image));

  // 4x4 at 8 bits, QP 24: scalar step 16 * 40 * 2^(4 - 5) = 320
  desc = make_desc(2, 2, 0, 24, DTQ_METHOD_RDOQ);
  dtq_ref_candidates(14, &desc, 800, 800, 16, &cand);
  CHECK_EQ("RDOQ x 2.5 odd entry", cand.level[1], 3);
  CHECK_EQ("RDOQ x 2.5 even entry", cand.level[0], 2);
  CHECK_EQ("RDOQ x 2.5 both valid", cand.valid[0] + cand.valid[1], 2);
  dtq_ref_candidates(14, &desc, 800, -800, 16, &cand);
  CHECK_EQ("RDOQ x -2.5 odd entry", cand.level[1], 3);
  dtq_ref_candidates(14, &desc, 800, 799, 16, &cand);
  CHECK_EQ("RDOQ x below 2.5 even entry", cand.level[0], 2);
  CHECK_EQ("RDOQ x below 2.5 odd entry", cand.level[1], 1);
  desc.method = DTQ_METHOD_SDH;
  dtq_ref_candidates(14, &desc, 160, 160, 16, &cand);
  CHECK_EQ("SDH x 0.5 level 1", cand.level[1], 1);
  CHECK_EQ("SDH x 0.5 no level 0 entry", cand.valid[0], 0);

  // Weight 24: step 480, x = 2.5 at 1200
  desc.method = DTQ_METHOD_RDOQ;
  dtq_ref_candidates(14, &desc, 1200, 1200, 24, &cand);
  CHECK_EQ("RDOQ weight 24 x 2.5", cand.level[1], 3);

  // DZ: floor(x + offset / 512)
  desc = make_desc(2, 2, 0, 24, DTQ_METHOD_DZ);
  dtq_ref_set_dz(256, 85);
  dtq_ref_candidates(14, &desc, 480, 480, 16, &cand);
  CHECK_EQ("DZ x 1.5 offset 256", cand.level[0], 2);
  CHECK_EQ("DZ nonzero forbids zero", cand.zero_ok, 0);
  dtq_ref_candidates(14, &desc, 480, 479, 16, &cand);
  CHECK_EQ("DZ below 1.5 offset 256", cand.level[1], 1);
  dtq_ref_set_dz(128, 85);
  dtq_ref_candidates(14, &desc, 880, 880, 16, &cand);
  CHECK_EQ("DZ x 2.75 offset 128", cand.level[1], 3);
  dtq_ref_candidates(14, &desc, 880, 879, 16, &cand);
  CHECK_EQ("DZ below 2.75 offset 128", cand.level[0], 2);
  dtq_ref_set_dz(256, 85);
  dtq_ref_candidates(14, &desc, 160, 159, 16, &cand);
  CHECK_EQ("DZ zero allows zero", cand.zero_ok, 1);
  CHECK_EQ("DZ zero no candidate", cand.valid[0] + cand.valid[1], 0);
  dtq_ref_set_dz(171, 85);

  // DQ, 4x4 at 8 bits, QP 24: qPq 25, step 16 * 45 * 2^(4 - 6) = 180
  desc = make_desc(2, 2, 0, 24, DTQ_METHOD_DQ);
  dtq_ref_candidates(14, &desc, 720, 720, 16, &cand);
  CHECK_EQ("Q0 x 4 even entry", cand.level[0], 2);
  CHECK_EQ("Q0 x 4 odd entry", cand.level[1], 3);
  check(cand.qerr[0] <= 0 && cand.qerr[0] > -4095, "Q0 x 4 error of reconstruction 4", cand.qerr[0], 0);
  dtq_ref_candidates(14, &desc, 720, 719, 16, &cand);
  CHECK_EQ("Q0 below 4 even entry", cand.level[0], 2);
  CHECK_EQ("Q0 below 4 odd entry", cand.level[1], 1);
  dtq_ref_candidates(14, &desc, 540, 540, 16, &cand);
  CHECK_EQ("Q1 x 3 even entry", cand.level[2], 2);
  CHECK_EQ("Q1 x 3 odd entry", cand.level[3], 3);
  check(cand.qerr[2] <= 0 && cand.qerr[2] > -4095, "Q1 x 3 error of reconstruction 3", cand.qerr[2], 0);
  dtq_ref_candidates(14, &desc, 540, 539, 16, &cand);
  CHECK_EQ("Q1 below 3 even entry", cand.level[2], 2);
  CHECK_EQ("Q1 below 3 odd entry", cand.level[3], 1);
  dtq_ref_candidates(14, &desc, 180, 180, 16, &cand);
  CHECK_EQ("Q1 x 1 levels 1 and 2", cand.level[3] * 10 + cand.level[2], 12);
  CHECK_EQ("Q0 x 1 level 1 only", cand.valid[0] * 10 + cand.level[1], 1);
}

// The approximation v stays within one step unit below x * 2^12
static void test_v_bound(void) {
  image_spec_t spec = default_spec(15, 10);
  int          bad  = 0;
  int          seen = 0;

  dtq_ref_load_image(15, image, build_image(&spec, image));
  for (int trial = 0; trial < 200000; trial++) {
    dtq_ref_desc_t desc   = make_desc(2 + (int)(rng() % 5), 2 + (int)(rng() % 5), 0, -12 + (int)(rng() % 76),
                                      (rng() & 1) ? DTQ_METHOD_DQ : DTQ_METHOD_RDOQ);
    int            weight = 1 + (int)(rng() % 255);
    int            coef   = (int)(rng() % 32769);
    dtq_job_ctx_t  ctx;
    uint64_t       big_w;
    uint64_t       big_x;
    uint64_t       mult;
    int            sw = 0;
    int            sv;
    uint64_t       v;

    desc.ts = (rng() % 4) == 0;
    if (desc.ts && (desc.log2w > 5 || desc.log2h > 5)) desc.log2w = desc.log2h = 5;
    if (dtq_job_setup(15, &desc, &ctx) != DTQ_STATUS_OK) continue;
    while ((2 << sw) <= weight) sw++;
    big_w = (uint64_t)weight * (uint64_t)dtq_level_scale[ctx.gamma][ctx.mq];
    big_x = (uint64_t)coef << (ctx.bdq - ctx.pq + 10);
    mult  = (dtq_table_rw(weight) * dtq_table_ra(ctx.gamma, ctx.mq)) >> 14;
    sv    = 17 + sw + ctx.pq - ctx.bdq;
    v     = (uint64_t)coef * mult >> sv;
    if (v >= (UINT64_C(1) << 29) - 1) continue;
    seen++;
    // x * 2^12 = 4 X / W, so the bound is 4 X - 4095 W < v W <= 4 X
    if (v * big_w > 4 * big_x || v * big_w + 4095 * big_w <= 4 * big_x) {
      if (bad < 3) printf("v bound: coef %d w %d qP %d v %llu\n", coef, weight, ctx.qp_prime, (unsigned long long)v);
      bad++;
    }
  }
  CHECK_EQ("v within one unit below x * 2^12", bad, 0);
  check(seen > 100000, "v bound samples", seen, 100000);
}

// Sign-hiding move costs with fewer than 8 fraction bits
static void test_sdh_low_fb(void) {
  image_spec_t  spec = default_spec(1, 8);
  dtq_job_ctx_t ctx;
  int16_t       by_scan[16];
  int16_t       qerr[16];
  int16_t       rate_up[16];
  int16_t       rate_down[16];
  int16_t       coef[16];
  int16_t       out[16];
  dtq_ref_desc_t desc = make_desc(2, 2, 0, 30, DTQ_METHOD_SDH);

  dtq_ref_load_image(1, image, build_image(&spec, image));
  memset(by_scan, 0, sizeof(by_scan));
  for (int k = 0; k < 16; k++) {
    coef[k]    = 50;
    qerr[k]    = 0;
    rate_up[k] = rate_down[k] = 255;
  }
  // First level negative with an even sum: one move is needed
  by_scan[0] = -2;
  by_scan[2] = 2;
  by_scan[5] = 1;
  by_scan[7] = 1;

  // fb 3: down at 2 costs floor(-31 / 32) = -1, up at 5 floor(-32 / 32) = -1,
  // so the tie goes to position 2. A truncating shift would pick position 5.
  rate_down[2] = -31;
  rate_up[5]   = -32;
  dtq_job_setup(1, &desc, &ctx);
  dtq_block_info(&ctx, coef);
  ctx.fb = 3;
  for (int k = 0; k < 16; k++) out[ctx.scan_to_raster[k]] = by_scan[k];
  dtq_sdh_fixup(&ctx, coef, by_scan, qerr, rate_up, rate_down, out);
  CHECK_EQ("sdh fb 3 floor of rate change", out[ctx.scan_to_raster[2]], 1);
  CHECK_EQ("sdh fb 3 position 5 kept", out[ctx.scan_to_raster[5]], 1);

  // fb 0: -1 and -255 both become -1, 255 becomes 0
  rate_down[2] = -255;
  rate_up[5]   = -1;
  ctx.fb       = 0;
  for (int k = 0; k < 16; k++) out[ctx.scan_to_raster[k]] = by_scan[k];
  dtq_sdh_fixup(&ctx, coef, by_scan, qerr, rate_up, rate_down, out);
  CHECK_EQ("sdh fb 0 floor of rate change", out[ctx.scan_to_raster[2]], 1);

  // fb 3: -33 is -2 and beats -32
  rate_down[2] = -32;
  rate_up[5]   = -33;
  ctx.fb       = 3;
  for (int k = 0; k < 16; k++) out[ctx.scan_to_raster[k]] = by_scan[k];
  dtq_sdh_fixup(&ctx, coef, by_scan, qerr, rate_up, rate_down, out);
  CHECK_EQ("sdh fb 3 cheaper up move", out[ctx.scan_to_raster[5]], 2);
  CHECK_EQ("sdh fb 3 down move not taken", out[ctx.scan_to_raster[2]], 2);
}

// Full-scale blocks at the ends of the QP range
static void test_extremes(void) {
  image_spec_t     spec = default_spec(2, 10);
  dtq_ref_result_t result;
  static int16_t   coef[1024];
  static int16_t   level[1024];
  static int16_t   recon[1024];
  static int16_t   check_recon[1024];

  dtq_ref_load_image(2, image, build_image(&spec, image));
  for (int method = 0; method < 4; method++) {
    for (int end = 0; end < 2; end++) {
      dtq_ref_desc_t desc  = make_desc(end ? 2 : 6, end ? 2 : 6, 0, end ? 63 : -12, method);
      int            count = end ? 16 : 1024;
      uint64_t       dist  = 0;
      uint32_t       rate;
      for (int i = 0; i < count; i++) coef[i] = (int16_t)(i & 1 ? -32768 : 32767);
      dtq_ref_job(2, &desc, coef, level, recon, &result);
      CHECK_EQ("extreme status", result.status, DTQ_STATUS_OK);
      dtq_ref_dequant(2, &desc, level, check_recon);
      CHECK_EQ("extreme recon", memcmp(check_recon, recon, sizeof(int16_t) * (size_t)count), 0);
      for (int i = 0; i < count; i++) {
        int64_t error = (int64_t)coef[i] - recon[i];
        dist += (uint64_t)(error * error);
      }
      CHECK_EQ("extreme D", result.distortion, dist);
      dtq_ref_rate(2, &desc, level, &rate);
      CHECK_EQ("extreme J", result.cost, dtq_ref_cost(dist, rate, result.lambda));
      if (!end) CHECK_EQ("extreme QP -12 keeps every coefficient", result.nonzero, 1024);
    }
  }
}

// -----------------------------------------------------------------------------
// Survivor cost of given levels
// -----------------------------------------------------------------------------
// Levels costed again in the cost domain over the positions the trellis
// processes: from the top of last_cg down for the reverse scan, the whole
// region for transform skip, every table entry converted on its own
// A joint job's positions are costed on xq = 64 c' + jr, jr = 32 rho in mode 2
// and round(64 rho / 5) in modes 1 and 3
static int64_t test_xq(const dtq_job_ctx_t *ctx, int coef, int raster) {
  static const int64_t fifths[5] = {-26, -13, 0, 13, 26};
  int                  rho       = ctx->rem[raster];
  if (ctx->desc.joint == DTQ_JOINT_NONE) return 64 * (int64_t)coef;
  if (ctx->desc.joint == DTQ_JOINT_MODE2) return 64 * (int64_t)coef + 32 * rho;
  return 64 * (int64_t)coef + fifths[rho + 2];
}

static uint64_t path_cost_again(const dtq_job_ctx_t *ctx, const int16_t *coef, const int16_t *level) {
  uint64_t cost  = 0;
  int      state = 0;
  int      top   = ctx->desc.ts ? 16 * ctx->num_cgs - 1 : 16 * ctx->last_cg + 15;
  int      last  = -1;

  for (int k = top; k >= 0 && last < 0 && !ctx->desc.ts; k--)
    if (level[ctx->scan_to_raster[k]] != 0) last = k;
  for (int k = top; k >= 0; k--) {
    int            raster = ctx->scan_to_raster[k];
    int            mag    = level[raster] < 0 ? -level[raster] : level[raster];
    dtq_cand_rec_t rec;
    dtq_candidates_x(ctx, test_xq(ctx, coef[raster], raster), ctx->weight[raster], &rec);
    cost += mag == 0 ? rec.dist_zero : rec.cand[ctx->dq ? state >> 1 : 0][mag & 1].cost;
    if (ctx->dq && k <= last) state = dtq_state_next[state][mag & 1];
  }
  return cost + dtq_rate_block_cost(ctx, level);
}

// -----------------------------------------------------------------------------
// Transform skip over the whole coded region
// -----------------------------------------------------------------------------
// One coefficient of x = 6 steps at (x, y); every other coefficient below the
// zero threshold. Returns the job's status and fills level and the context.
static int ts_single(int set_id, int log2w, int log2h, int x, int y, int16_t *coef, int16_t *level,
                     dtq_ref_result_t *result, dtq_job_ctx_t *ctx) {
  dtq_ref_desc_t desc = make_desc(log2w, log2h, 0, 30, DTQ_METHOD_RDOQ);
  int16_t        recon[1024];
  int            count;
  int            width;
  int            height;

  desc.ts = 1;
  count   = dtq_ref_region(&desc, &width, &height);
  dtq_job_setup(set_id, &desc, ctx);
  for (int i = 0; i < count; i++) coef[i] = (int16_t)((i % 3) - 1);
  coef[y * width + x] = (int16_t)(-6 * (16 * dtq_level_scale[0][ctx->mq] << ctx->pq) / (1 << ctx->bdq));
  dtq_ref_job(set_id, &desc, coef, level, recon, result);
  dtq_block_info(ctx, coef);
  dtq_quant_block(ctx, coef, level);
  return result->status;
}

// Flag entries of the transform-skip luma row: class nc, value v
static uint32_t ts_flag(int nc, int v) { return row_entry(8, 22 + 2 * nc + v); }

// Magnitude 6 with both neighbours zero, negative sign: sig, gt1, parity, gt3,
// remainder (6 - 4) >> 1 = 1 with Rice parameter 1, sign class 0
static uint32_t ts_six(void) {
  return row_entry(8, 1) + row_entry(8, 7) + row_entry(8, 12) + row_entry(8, 15) +
         256 * (uint32_t)dtq_rem_len(1, 1) + row_entry(8, 17);
}

static void test_ts_region(void) {
  image_spec_t     spec = default_spec(4, 10);
  dtq_ref_result_t result;
  dtq_job_ctx_t    ctx;
  static int16_t   coef[1024];
  static int16_t   level[1024];
  static int16_t   recon[1024];
  uint32_t         expect;
  int              others;
  int              count;

  spec.kappa = UINT32_C(1) << 17;
  count      = build_image(&spec, image);
  random_rate_rows(image, spec.rate_rows);
  dtq_ref_load_image(4, image, count);

  // 8x8: the only level at (7, 7), scan index 15 of CG 3, the last CG. CGs 0
  // to 2 code a 0 flag in class 0, and the flag of CG 3 is inferred.
  CHECK_EQ("ts last CG status", ts_single(4, 3, 3, 7, 7, coef, level, &result, &ctx), DTQ_STATUS_OK);
  CHECK_EQ("ts last CG last_cg", ctx.last_cg, 3);
  CHECK_EQ("ts last CG level", level[63], -6);
  CHECK_EQ("ts last CG nonzero", result.nonzero, 1);
  expect = 3 * ts_flag(0, 0) + 15 * row_entry(8, 0) + ts_six();
  CHECK_EQ("ts last CG rate", result.rate, expect);
  CHECK_EQ("ts last CG survivor cost", ctx.final_cost, path_cost_again(&ctx, coef, level));

  // 16x16: the only level at (11, 3), scan index 15 of CG 5 at (2, 0). The
  // CGs before it are all zero and the ten after it too, so the flag of CG 15
  // is coded, not inferred. CG 5 codes 1 in class 0, CGs 8 at (2, 1) and 9 at
  // (3, 0) code 0 in class 1, and the other 13 code 0 in class 0.
  CHECK_EQ("ts middle CG status", ts_single(4, 4, 4, 11, 3, coef, level, &result, &ctx), DTQ_STATUS_OK);
  CHECK_EQ("ts middle CG last_cg", ctx.last_cg, 5);
  CHECK_EQ("ts middle CG level", level[3 * 16 + 11], -6);
  CHECK_EQ("ts middle CG nonzero", result.nonzero, 1);
  expect = ts_flag(0, 1) + 2 * ts_flag(1, 0) + 13 * ts_flag(0, 0) + 15 * row_entry(8, 0) + ts_six();
  CHECK_EQ("ts middle CG rate", result.rate, expect);
  CHECK_EQ("ts middle CG survivor cost", ctx.final_cost, path_cost_again(&ctx, coef, level));

  // 32x32: the only level at DC, so last_cg is 0 and the other 63 CGs are
  // still processed. CG 0 codes 1, CGs 1 at (0, 1) and 2 at (1, 0) code 0 in
  // class 1, and the other 61 code 0 in class 0, the last CG's included.
  // (0, 1) and (1, 0) see the level as a neighbour: sig class 1, sign class 2.
  CHECK_EQ("ts first CG status", ts_single(4, 5, 5, 0, 0, coef, level, &result, &ctx), DTQ_STATUS_OK);
  CHECK_EQ("ts first CG last_cg", ctx.last_cg, 0);
  CHECK_EQ("ts first CG level", level[0], -6);
  CHECK_EQ("ts first CG nonzero", result.nonzero, 1);
  expect = ts_flag(0, 1) + 2 * ts_flag(1, 0) + 61 * ts_flag(0, 0) + 13 * row_entry(8, 0) +
           2 * row_entry(8, 2) + ts_six();
  CHECK_EQ("ts first CG rate", result.rate, expect);
  CHECK_EQ("ts first CG survivor cost", ctx.final_cost, path_cost_again(&ctx, coef, level));

  // Every transform-skip size: sparse blocks whose significant coefficients
  // sit in the first CGs, and dense blocks
  others = 0;
  for (int log2w = 2; log2w <= 5; log2w++) {
    for (int log2h = 2; log2h <= 5; log2h++) {
      for (int trial = 0; trial < 8; trial++) {
        dtq_ref_desc_t desc = make_desc(log2w, log2h, trial % 3, 20 + 5 * trial, trial & 3);
        int            width;
        int            height;
        int            n      = dtq_ref_region(&desc, &width, &height);
        int            reach  = trial < 4 ? 16 * (1 + trial % 2) : n;
        int            bad    = 0;
        int16_t        check_recon[1024];
        uint32_t       rate;

        desc.ts = 1;
        dtq_job_setup(4, &desc, &ctx);
        for (int i = 0; i < n; i++) coef[i] = 0;
        for (int k = 0; k < n; k++) {
          int raster = ctx.scan_to_raster[k];
          int value  = (int)(rng() % 4001) - 2000;
          coef[raster] = (int16_t)(k < reach ? value : value / 400);
        }
        CHECK_EQ("ts size status", dtq_ref_job(4, &desc, coef, level, recon, &result), DTQ_STATUS_OK);
        dtq_block_info(&ctx, coef);
        if (trial < 4 && n > 32) CHECK_EQ("ts size sparse last_cg", ctx.last_cg < ctx.num_cgs - 1, 1);
        dtq_ref_dequant(4, &desc, level, check_recon);
        bad += memcmp(check_recon, recon, sizeof(int16_t) * (size_t)n) != 0;
        dtq_ref_rate(4, &desc, level, &rate);
        bad += rate != result.rate;
        if (desc.method != DTQ_METHOD_DZ) {
          int16_t again[1024];
          dtq_quant_block(&ctx, coef, again);
          if (!ctx.zero_coded_cg) bad += ctx.final_cost != path_cost_again(&ctx, coef, again);
          else others++;
        }
        if (bad) printf("ts size %dx%d trial %d: %d mismatches\n", 4 << (log2w - 2), 4 << (log2h - 2), trial, bad);
        CHECK_EQ("ts size checks", bad, 0);
      }
    }
  }
  check(others < 16, "ts size survivor costs compared", others, 16);

  // An empty block stays all zero, with D the sum of squares and R = 0
  {
    dtq_ref_desc_t desc = make_desc(5, 5, 0, 30, DTQ_METHOD_RDOQ);
    uint64_t       sum  = 0;
    int            any  = 0;
    desc.ts = 1;
    for (int i = 0; i < 1024; i++) {
      coef[i] = (int16_t)((i % 3) - 1);
      sum += (uint64_t)(coef[i] * coef[i]);
    }
    dtq_ref_job(4, &desc, coef, level, recon, &result);
    for (int i = 0; i < 1024; i++) any |= level[i] != 0;
    CHECK_EQ("ts empty levels", any, 0);
    CHECK_EQ("ts empty D", result.distortion, sum);
    CHECK_EQ("ts empty R", result.rate, 0);
  }
}

// -----------------------------------------------------------------------------
// Seeded random jobs against the block invariants
// -----------------------------------------------------------------------------
static void test_random(int jobs) {
  static int16_t coef[1024];
  static int16_t level[1024];
  static int16_t recon[1024];
  static int16_t check_recon[1024];
  int            bad_recon  = 0;
  int            bad_dist   = 0;
  int            bad_cost   = 0;
  int            bad_parity = 0;
  int            bad_dz     = 0;
  int            bad_path   = 0;
  int            paths      = 0;
  int            ts_paths   = 0;
  int            low_fb     = 0;
  int            nonzero    = 0;

  for (int set = 0; set < 2; set++) {
    image_spec_t spec = default_spec(8 + set, set ? 10 : 8);
    int          count;
    spec.cb_qp_offset = set ? -2 : 3;
    spec.kappa        = (uint32_t)(0.6 * (1 << 24));
    spec.list_weight  = set ? 12 : 16;
    count             = build_image(&spec, image);
    random_rate_rows(image, spec.rate_rows);
    dtq_ref_load_image(8 + set, image, count);
  }

  for (int job = 0; job < jobs; job++) {
    dtq_ref_desc_t   desc;
    dtq_ref_result_t result;
    dtq_job_ctx_t    ctx;
    int              set_id = 8 + (int)(rng() & 1);
    int              width;
    int              height;
    int              count;
    int              amplitude;
    uint64_t         dist = 0;
    uint32_t         rate = 0;

    memset(&desc, 0, sizeof(desc));
    desc.tag        = (int)(rng() & 0xff);
    desc.comp       = (int)(rng() % 3);
    desc.ts         = (rng() % 6) == 0;
    desc.log2w      = 2 + (int)(rng() % ((desc.comp || desc.ts) ? 4 : 5));
    desc.log2h      = 2 + (int)(rng() % ((desc.comp || desc.ts) ? 4 : 5));
    desc.qp         = (set_id == 9 ? -12 : 0) + (int)(rng() % (set_id == 9 ? 76 : 64));
    desc.intra      = (int)(rng() & 1);
    desc.scaling_id = (rng() & 1) ? 31 : (int)(rng() % 28);
    desc.method     = (int)(rng() % 4);
    dtq_ref_set_dz((int)(rng() % 300), (int)(rng() % 300));

    count     = dtq_ref_region(&desc, &width, &height);
    amplitude = 1 << (rng() % 16);
    for (int i = 0; i < count; i++) {
      int value = (int)(rng() % (2 * (uint32_t)amplitude + 1)) - amplitude;
      if ((rng() & 3) == 0) value /= 8;
      if ((rng() % 64) == 0) value = (rng() & 1) ? 32767 : -32768;
      coef[i] = (int16_t)(value > 32767 ? 32767 : (value < -32768 ? -32768 : value));
    }

    dtq_ref_job(set_id, &desc, coef, level, recon, &result);
    if (result.status != DTQ_STATUS_OK) {
      failed++;
      printf("FAIL random job %d status %d\n", job, result.status);
      continue;
    }
    dtq_job_setup(set_id, &desc, &ctx);
    dtq_block_info(&ctx, coef);
    nonzero += result.any_nonzero;

    // Decoder-side reconstruction
    dtq_ref_dequant(set_id, &desc, level, check_recon);
    if (memcmp(check_recon, recon, sizeof(int16_t) * (size_t)count) != 0) bad_recon++;

    // D over the whole region, and J from R
    for (int i = 0; i < count; i++) {
      int64_t error = (int64_t)coef[i] - recon[i];
      dist += (uint64_t)(error * error);
    }
    if (dist != result.distortion) bad_dist++;
    dtq_ref_rate(set_id, &desc, level, &rate);
    if (rate != result.rate || result.cost != dtq_ref_cost(dist, rate, result.lambda)) bad_cost++;

    // The survivor's cost equals its levels costed again (no sign hiding)
    if ((desc.method != DTQ_METHOD_SDH || desc.ts) && ctx.any_sig) {
      int16_t  again[1024];
      uint64_t cost;
      dtq_quant_block(&ctx, coef, again);
      cost = path_cost_again(&ctx, coef, again);
      // The accountant charges a coded CG of zeros as uncoded, by its own rule
      if (ctx.final_cost < DTQ_COST_MAX && !ctx.zero_coded_cg) {
        ts_paths += desc.ts;
        paths++;
        low_fb += ctx.fb < 8;
        if (cost != ctx.final_cost) {
          if (bad_path < 3)
            printf("path cost job %d method %d ts %d cgs %d last_cg %d: trellis %llu, levels %llu\n", job,
                   desc.method, desc.ts, ctx.num_cgs, ctx.last_cg, (unsigned long long)ctx.final_cost,
                   (unsigned long long)cost);
          bad_path++;
        }
      }
    }

    // Parity rule of SDH jobs
    if (desc.method == DTQ_METHOD_SDH && !desc.ts) {
      for (int cg = 0; cg < ctx.num_cgs; cg++) {
        int first = -1;
        int last  = -1;
        int sum   = 0;
        for (int n = 0; n < 16; n++) {
          int value = level[ctx.scan_to_raster[16 * cg + n]];
          if (value == 0) continue;
          if (first < 0) first = n;
          last = n;
          sum += value < 0 ? -value : value;
        }
        if (first >= 0 && last - first > 3) {
          int negative = level[ctx.scan_to_raster[16 * cg + first]] < 0;
          if (negative != (sum & 1)) bad_parity++;
        }
      }
    }

    // DZ levels against a double-precision dead-zone quantizer
    if (desc.method == DTQ_METHOD_DZ) {
      for (int k = 0; k < count; k++) {
        int    raster = ctx.scan_to_raster[k];
        double step   = (double)(ctx.weight[raster] ? ctx.weight[raster] : 1) *
                      dtq_level_scale[ctx.gamma][ctx.mq] * ldexp(1.0, ctx.pq - ctx.bdq);
        double v      = fabs((double)coef[raster]) / step + ctx.dz_offset / 512.0;
        int    expect = (int)floor(v);
        int    got    = level[raster] < 0 ? -level[raster] : level[raster];
        if (expect > 32767) expect = 32767;
        if (k > 16 * ctx.last_cg + 15 || !ctx.any_sig) expect = 0;
        // The reciprocal multiply of the specification carries about 14 bits
        if (got != expect && fabs(v - floor(v + 0.5)) > 1e-3 + v / 8192.0) {
          if (bad_dz < 5)
            printf("DZ job %d k %d coef %d w %d got %d expect %g ts %d qp' %d last_cg %d\n", job, k, coef[raster],
                   ctx.weight[raster], got, v, desc.ts, ctx.qp_prime, ctx.last_cg);
          bad_dz++;
        }
      }
    }
  }
  CHECK_EQ("random decoder recon", bad_recon, 0);
  CHECK_EQ("random D", bad_dist, 0);
  CHECK_EQ("random J from R", bad_cost, 0);
  CHECK_EQ("random SDH parity", bad_parity, 0);
  CHECK_EQ("random survivor cost", bad_path, 0);
  check(paths > jobs / 4, "random survivor costs checked", paths, jobs / 4);
  check(low_fb > 0, "random survivor costs checked below 8 fraction bits", low_fb, 1);
  check(ts_paths > jobs / 20, "random transform-skip survivor costs checked", ts_paths, jobs / 20);
  CHECK_EQ("random DZ levels", bad_dz, 0);
  check(nonzero > jobs / 2, "random jobs with nonzero levels", nonzero, jobs / 2);
}

// -----------------------------------------------------------------------------
// Joint Cb-Cr jobs
// -----------------------------------------------------------------------------
static dtq_ref_desc_t make_joint(int log2w, int log2h, int joint, int csign, int qp, int method) {
  dtq_ref_desc_t desc = make_desc(log2w, log2h, joint == DTQ_JOINT_MODE3 ? 2 : 1, qp, method);
  desc.joint = joint;
  desc.csign = csign;
  return desc;
}

// One position of the joint block
static int joint_one(int joint, int csign, int a, int b, int *sat, uint64_t *orth) {
  int16_t cb = (int16_t)a;
  int16_t cr = (int16_t)b;
  int16_t coef;
  dtq_ref_joint_block(joint, csign, 1, &cb, &cr, &coef, sat, orth);
  return coef;
}

static void check_joint_one(const char *name, int joint, int csign, int a, int b, int coef,
                            int sat, uint64_t orth) {
  char     label[96];
  int      got_sat;
  uint64_t got_orth;
  int      got = joint_one(joint, csign, a, b, &got_sat, &got_orth);
  snprintf(label, sizeof(label), "%s coef", name);
  CHECK_EQ(label, got, coef);
  snprintf(label, sizeof(label), "%s sat", name);
  CHECK_EQ(label, got_sat, sat);
  snprintf(label, sizeof(label), "%s orth", name);
  CHECK_EQ(label, got_orth, orth);
}

static void test_joint_block(void) {
  static int16_t cb[1024];
  static int16_t cr[1024];
  static int16_t coef[1024];
  int            sat;
  uint64_t       orth;

  // Mode 2: half-way sums round away from zero, both signs
  check_joint_one("mode 2 +3", 2, 0, 2, 1, 2, 0, 1);
  check_joint_one("mode 2 -3", 2, 0, -2, -1, -2, 0, 1);
  check_joint_one("mode 2 +1", 2, 0, 1, 0, 1, 0, 1);
  check_joint_one("mode 2 -1", 2, 0, 0, -1, -1, 0, 1);
  check_joint_one("mode 2 even", 2, 0, 7, 3, 5, 0, 16);
  check_joint_one("mode 2 minus sign +7", 2, 1, 5, -2, 4, 0, 9);
  check_joint_one("mode 2 minus sign -1", 2, 1, 2, 3, -1, 0, 25);
  check_joint_one("mode 2 minus sign -5", 2, 1, -1, 4, -3, 0, 9);
  check_joint_one("mode 2 zero", 2, 1, 4, 4, 0, 0, 64);

  // Modes 1 and 3: nearest of t / 5 (t = 4, 8, 12, -4, 6)
  check_joint_one("mode 1 t 4", 1, 0, 1, 0, 1, 0, 1);
  check_joint_one("mode 1 t 2", 1, 0, 0, 1, 0, 0, 4);
  check_joint_one("mode 1 t 8", 1, 0, 2, 0, 2, 0, 4);
  check_joint_one("mode 1 t 12", 1, 0, 2, 2, 2, 0, 4);
  check_joint_one("mode 1 t -4", 1, 0, 0, -2, -1, 0, 16);
  check_joint_one("mode 1 minus sign t 6", 1, 1, 1, -1, 1, 0, 1);
  check_joint_one("mode 1 minus sign t -14", 1, 1, -3, 1, -3, 0, 1);
  check_joint_one("mode 3 t 4", 3, 0, 0, 1, 1, 0, 1);
  check_joint_one("mode 3 t 14", 3, 0, 3, 2, 3, 0, 16);
  check_joint_one("mode 3 minus sign t -6", 3, 1, 1, -1, -1, 0, 1);
  check_joint_one("mode 3 minus sign t 22", 3, 1, -3, 4, 4, 0, 4);

  // Saturation edges of modes 1 and 3 (t = 163836 and 163838, -163842 and -163844)
  check_joint_one("mode 1 top edge", 1, 0, 32767, 16384, 32767, 0, 1);
  check_joint_one("mode 1 top saturates", 1, 0, 32767, 16385, 32767, 1, 9);
  check_joint_one("mode 1 bottom edge", 1, 0, -32768, -16385, -32768, 0, 4);
  check_joint_one("mode 1 bottom saturates", 1, 0, -32768, -16386, -32768, 1, 16);
  check_joint_one("mode 3 top edge", 3, 1, -16384, 32767, 32767, 0, 1);
  check_joint_one("mode 3 top saturates", 3, 1, -16385, 32767, 32767, 1, 9);
  check_joint_one("mode 1 full scale", 1, 0, 32767, 32767, 32767, 1,
                  (uint64_t)32767 * 32767);
  check_joint_one("mode 3 full scale negative", 3, 0, -32768, -32768, -32768, 1,
                  (uint64_t)32768 * 32768);

  // Mode 2 clips only at t = 65535, where rho = 1 keeps x exact and sat clear
  check_joint_one("mode 2 top", 2, 0, 32767, 32767, 32767, 0, 0);
  check_joint_one("mode 2 bottom", 2, 0, -32768, -32768, -32768, 0, 0);
  check_joint_one("mode 2 clips without sat", 2, 1, 32767, -32768, 32767, 0, 1);
  check_joint_one("mode 2 minus sign bottom", 2, 1, -32768, 32767, -32768, 0, 1);

  // Orthogonal total at its largest, 1024 x 98304^2
  for (int mode = 1; mode <= 3; mode += 2) {
    for (int i = 0; i < 1024; i++) {
      cb[i] = -32768;
      cr[i] = -32768;
    }
    dtq_ref_joint_block(mode, 1, 1024, cb, cr, coef, &sat, &orth);
    CHECK_EQ(mode == 1 ? "mode 1 largest orth" : "mode 3 largest orth", orth,
             UINT64_C(1024) * 98304 * 98304);
    check(orth < (UINT64_C(1) << 44), "largest orth below 2^44", (long long)orth, 0);
  }

  // A non-joint block is a copy
  for (int i = 0; i < 16; i++) {
    cb[i] = (int16_t)(100 * i - 700);
    cr[i] = 5;
  }
  dtq_ref_joint_block(0, 1, 16, cb, cr, coef, &sat, &orth);
  CHECK_EQ("no joint copies cb", memcmp(coef, cb, 32), 0);
  CHECK_EQ("no joint orth", orth, 0);
}

// Joint images of set_id at 10 bits with Cb, Cr and CbCr offsets
static void load_joint_image(int set_id, int bit_depth, int cb, int cr, int cbcr, int ts_min_qp) {
  image_spec_t spec   = default_spec(set_id, bit_depth);
  spec.joint          = 1;
  spec.cb_qp_offset   = cb;
  spec.cr_qp_offset   = cr;
  spec.cbcr_qp_offset = cbcr;
  spec.ts_min_qp      = ts_min_qp;
  CHECK_EQ("joint image loads", dtq_ref_load_image(set_id, image, build_image(&spec, image)),
           DTQ_IMAGE_OK);
}

static void test_joint_qp(void) {
  dtq_ref_desc_t desc;
  dtq_job_ctx_t  ctx;
  int16_t        level[16] = {1};
  int16_t        recon[16];

  // 10 bits: QpBdOffset 12, CbCr entries 40 -> 35 and 63 -> 57
  load_joint_image(10, 10, 3, -4, -2, 0);
  desc = make_joint(2, 2, DTQ_JOINT_MODE2, 0, 40, DTQ_METHOD_RDOQ);
  CHECK_EQ("qp 40 offset -2 status", dtq_job_setup(10, &desc, &ctx), DTQ_STATUS_OK);
  CHECK_EQ("qp 40 offset -2 Qp'CbCr", ctx.qp_prime, 45);
  CHECK_EQ("qp 40 mode 2 lambda QP is Qp'Cb", ctx.qp_lambda, 55);
  CHECK_EQ("qp 40 mode 2 shift", ctx.pq, 7);
  CHECK_EQ("qp 40 mode 2 rem", ctx.mq, 3);

  // Reconstruction of level 1 in a flat 4x4 (bd_shift 7): (16 * (57 << 7) + 64) >> 7
  CHECK_EQ("qp 40 mode 2 dequant", dtq_ref_dequant(10, &desc, level, recon), DTQ_STATUS_OK);
  CHECK_EQ("qp 40 mode 2 recon", recon[0], 912);

  // Modes 1 and 3 take the Cb and Cr paths
  desc = make_joint(2, 2, DTQ_JOINT_MODE1, 1, 40, DTQ_METHOD_RDOQ);
  dtq_job_setup(10, &desc, &ctx);
  CHECK_EQ("qp 40 mode 1 Qp'Cb", ctx.qp_prime, 55);
  CHECK_EQ("qp 40 mode 1 lambda QP", ctx.qp_lambda, 55);
  desc = make_joint(2, 2, DTQ_JOINT_MODE3, 0, 40, DTQ_METHOD_RDOQ);
  dtq_job_setup(10, &desc, &ctx);
  CHECK_EQ("qp 40 mode 3 Qp'Cr", ctx.qp_prime, 48);
  CHECK_EQ("qp 40 mode 3 lambda QP", ctx.qp_lambda, 48);

  // QpY 63, offset +6: 57 + 6 = 63, Qp'CbCr 75; level 1 gives (16 * (57 << 12) + 64) >> 7
  load_joint_image(11, 10, 0, 0, 6, 0);
  desc = make_joint(2, 2, DTQ_JOINT_MODE2, 1, 63, DTQ_METHOD_DZ);
  dtq_job_setup(11, &desc, &ctx);
  CHECK_EQ("qp 63 offset +6 Qp'CbCr", ctx.qp_prime, 75);
  CHECK_EQ("qp 63 mode 2 lambda QP", ctx.qp_lambda, 75);
  dtq_ref_dequant(11, &desc, level, recon);
  CHECK_EQ("qp 63 mode 2 recon", recon[0], 29184);

  // Low end: QpY -12 clips the table index, the offset and the clip follow
  load_joint_image(12, 10, 0, 0, -5, 0);
  desc = make_joint(2, 2, DTQ_JOINT_MODE2, 0, -12, DTQ_METHOD_RDOQ);
  dtq_job_setup(12, &desc, &ctx);
  CHECK_EQ("qp -12 offset -5 Qp'CbCr", ctx.qp_prime, 0);
  desc.qp = 35;
  dtq_job_setup(12, &desc, &ctx);
  CHECK_EQ("qp 35 offset -5 Qp'CbCr", ctx.qp_prime, 33 - 5 + 12);

  // Transform-skip minimum on both QPs
  load_joint_image(13, 10, 3, 0, -2, 50);
  desc    = make_joint(2, 2, DTQ_JOINT_MODE2, 0, 40, DTQ_METHOD_RDOQ);
  desc.ts = 1;
  dtq_job_setup(13, &desc, &ctx);
  CHECK_EQ("ts mode 2 step QP at the minimum", ctx.qp_prime, 50);
  CHECK_EQ("ts mode 2 lambda QP above the minimum", ctx.qp_lambda, 55);
  desc.qp = 20;
  dtq_job_setup(13, &desc, &ctx);
  CHECK_EQ("ts mode 2 low step QP", ctx.qp_prime, 50);
  CHECK_EQ("ts mode 2 low lambda QP", ctx.qp_lambda, 50);
}

// Relative difference of a mantissa-exponent pair from a real value
static double scale_error(int mant, int exp, double expect) {
  return fabs(ldexp((double)mant, exp) / expect - 1.0);
}

static void test_joint_lambda(void) {
  dtq_ref_desc_t desc;
  dtq_ref_desc_t plain;
  dtq_job_ctx_t  joint_ctx;
  dtq_job_ctx_t  plain_ctx;
  int            bad_scale = 0;
  int            checked   = 0;

  // A nonzero CbCr offset moves the step of mode 2 but not its lambda
  load_joint_image(10, 10, 3, -4, -2, 0);
  for (int qp = -12; qp <= 63; qp++) {
    for (int mode = 1; mode <= 3; mode++) {
      for (int method = 0; method < 4; method++) {
        desc  = make_joint(3, 2, mode, qp & 1, qp, method);
        plain = desc;
        plain.joint = 0;
        dtq_job_setup(10, &desc, &joint_ctx);
        dtq_job_setup(10, &plain, &plain_ctx);
        if (joint_ctx.lambda != plain_ctx.lambda) bad_scale++;
        if (mode != DTQ_JOINT_MODE2 && joint_ctx.qp_prime != plain_ctx.qp_prime) bad_scale++;

        // Inverse lambda times w, and the distortion scale Delta^2 w / lambda
        {
          double w     = mode == DTQ_JOINT_MODE2 ? 2.0 : 1.25;
          double step  = dtq_level_scale[joint_ctx.gamma][joint_ctx.mq] *
                        ldexp(1.0, joint_ctx.pq - joint_ctx.bdq);
          double inv   = w * ldexp(plain_ctx.inv_lambda_mant, plain_ctx.inv_lambda_exp);
          double plain_step = dtq_level_scale[plain_ctx.gamma][plain_ctx.mq] *
                              ldexp(1.0, plain_ctx.pq - plain_ctx.bdq);
          double dist  = ldexp(plain_ctx.dist_scale_mant, plain_ctx.dist_scale_exp) * w *
                        (step * step) / (plain_step * plain_step);
          if (scale_error(joint_ctx.inv_lambda_mant, joint_ctx.inv_lambda_exp, inv) > 1.0 / 8192)
            bad_scale++;
          if (scale_error(joint_ctx.dist_scale_mant, joint_ctx.dist_scale_exp, dist) > 1.0 / 2048)
            bad_scale++;
          checked++;
        }
      }
    }
  }
  CHECK_EQ("joint lambda and cost scales", bad_scale, 0);
  CHECK_EQ("joint lambda cases", checked, 76 * 3 * 4);

  // Mode 2 at QpY 40 prices bits at Qp'Cb 55, not at Qp'CbCr 45
  desc  = make_joint(2, 2, DTQ_JOINT_MODE2, 0, 40, DTQ_METHOD_RDOQ);
  plain = make_desc(2, 2, 1, 40, DTQ_METHOD_RDOQ);
  CHECK_EQ("mode 2 lambda is the Cb lambda", dtq_ref_lambda(10, &desc), dtq_ref_lambda(10, &plain));
  plain.qp = 40 - 10;
  check(dtq_ref_lambda(10, &desc) != dtq_ref_lambda(10, &plain), "mode 2 lambda is not at Qp'CbCr",
        (long long)dtq_ref_lambda(10, &desc), (long long)dtq_ref_lambda(10, &plain));
  desc  = make_joint(2, 2, DTQ_JOINT_MODE3, 1, 40, DTQ_METHOD_RDOQ);
  plain = make_desc(2, 2, 2, 40, DTQ_METHOD_RDOQ);
  CHECK_EQ("mode 3 lambda is the Cr lambda", dtq_ref_lambda(10, &desc), dtq_ref_lambda(10, &plain));

  // Lambda at qP' 55 = 6 x 9 + 1 in a 4x4 (bd_shift 7): kappa (1.0 in U8.24) x 45^2
  // shifted by 2 x (9 + 4 - 7) - 8
  dtq_job_setup(10, &(dtq_ref_desc_t){0, 2, 2, 1, 40, 1, 0, 31, 1, 2, 0}, &joint_ctx);
  CHECK_EQ("mode 2 lambda by hand", joint_ctx.lambda, (UINT64_C(45) * 45) << (24 + 4));
}

static void test_joint_validation(void) {
  image_spec_t   spec = default_spec(14, 10);
  dtq_ref_desc_t desc;

  load_joint_image(10, 10, 0, 0, -2, 0);
  CHECK_EQ("plain image loads", dtq_ref_load_image(14, image, build_image(&spec, image)),
           DTQ_IMAGE_OK);

  // Legal joint jobs, inter only in mode 2
  desc = make_joint(3, 3, DTQ_JOINT_MODE1, 0, 30, 0);
  CHECK_EQ("intra mode 1", dtq_ref_validate(10, &desc), DTQ_STATUS_OK);
  desc = make_joint(3, 3, DTQ_JOINT_MODE3, 1, 30, 0);
  CHECK_EQ("intra mode 3", dtq_ref_validate(10, &desc), DTQ_STATUS_OK);
  desc       = make_joint(3, 3, DTQ_JOINT_MODE2, 1, 30, 0);
  desc.intra = 0;
  CHECK_EQ("inter mode 2", dtq_ref_validate(10, &desc), DTQ_STATUS_OK);

  // Field errors
  desc       = make_joint(3, 3, DTQ_JOINT_MODE1, 0, 30, 0);
  desc.intra = 0;
  CHECK_EQ("inter mode 1", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
  desc       = make_joint(3, 3, DTQ_JOINT_MODE3, 0, 30, 0);
  desc.intra = 0;
  CHECK_EQ("inter mode 3", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
  for (int mode = 1; mode <= 3; mode++) {
    desc      = make_joint(3, 3, mode, 0, 30, 0);
    desc.comp = 0;
    CHECK_EQ("joint on luma", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
    desc.comp = mode == DTQ_JOINT_MODE3 ? 1 : 2;
    CHECK_EQ("joint on the other chroma", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
    desc.comp = 3;
    CHECK_EQ("joint on comp 3", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
    desc = make_joint(3, 3, mode, 0, 30, 0);
    CHECK_EQ("joint on a bank without CbCr", dtq_ref_validate(14, &desc), DTQ_STATUS_FIELD_ERROR);
    desc.joint = 0;
    CHECK_EQ("same job unjoint on that bank", dtq_ref_validate(14, &desc), DTQ_STATUS_OK);
  }

  // Order: table, size, field, QP
  desc = make_joint(3, 3, DTQ_JOINT_MODE3, 0, 30, 0);
  desc.comp = 1;
  CHECK_EQ("order table before joint field", dtq_ref_validate(16, &desc), DTQ_STATUS_TABLE_ERROR);
  desc.log2w = 6;
  CHECK_EQ("order size before joint field", dtq_ref_validate(10, &desc), DTQ_STATUS_SIZE_ERROR);
  desc.log2w = 3;
  desc.qp    = 64;
  CHECK_EQ("order joint field before QP", dtq_ref_validate(10, &desc), DTQ_STATUS_FIELD_ERROR);
  desc       = make_joint(3, 3, DTQ_JOINT_MODE2, 0, 64, 0);
  CHECK_EQ("legal joint job with a QP error", dtq_ref_validate(10, &desc), DTQ_STATUS_QP_ERROR);
  desc      = make_joint(6, 6, DTQ_JOINT_MODE2, 0, 30, 0);
  desc.comp = 0;
  CHECK_EQ("luma 64x64 joint is a field error", dtq_ref_validate(10, &desc),
           DTQ_STATUS_FIELD_ERROR);
}

// Four times the squared error of Cb and Cr in the transform domain, each
// reconstructed from the joint reconstruction by the mode's rule
static uint64_t two_component_error4(int mode, int csign, int count, const int16_t *cb,
                                     const int16_t *cr, const int16_t *recon) {
  int64_t  s     = csign ? -1 : 1;
  uint64_t total = 0;
  for (int i = 0; i < count; i++) {
    int64_t r2  = 2 * (int64_t)recon[i];
    int64_t cb2 = mode == DTQ_JOINT_MODE3 ? s * r2 / 2 : r2;
    int64_t cr2 = mode == DTQ_JOINT_MODE1 ? s * r2 / 2 : (mode == DTQ_JOINT_MODE2 ? s * r2 : r2);
    int64_t eb  = 2 * (int64_t)cb[i] - cb2;
    int64_t er  = 2 * (int64_t)cr[i] - cr2;
    total += (uint64_t)(eb * eb) + (uint64_t)(er * er);
  }
  return total;
}

// D of a joint job against the two components' error, and its metric bits
static void test_joint_distortion(void) {
  static int16_t   cb[1024];
  static int16_t   cr[1024];
  static int16_t   coef[1024];
  static int16_t   level[1024];
  static int16_t   recon[1024];
  static int16_t   check_recon[1024];
  dtq_ref_desc_t   desc;
  dtq_ref_result_t result;
  int              bad_d    = 0;
  int              bad_j    = 0;
  int              bad_bits = 0;
  int              bad_rec  = 0;
  int              sats     = 0;

  load_joint_image(10, 10, 3, -4, -2, 0);

  // Hand cases at QpY 63 with DZ, where every level of these blocks is zero
  memset(cb, 0, sizeof(cb));
  memset(cr, 0, sizeof(cr));
  cb[0] = 10;
  cr[0] = 4;
  desc  = make_joint(2, 2, DTQ_JOINT_MODE2, 0, 63, DTQ_METHOD_DZ);
  dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
  CHECK_EQ("mode 2 hand D", result.distortion, 2 * 49 + 36 / 2);
  CHECK_EQ("mode 2 hand nonzero", result.nonzero, 0);
  cr[0] = 5;
  desc  = make_joint(2, 2, DTQ_JOINT_MODE1, 0, 63, DTQ_METHOD_DZ);
  dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
  CHECK_EQ("mode 1 hand D", result.distortion, 125);
  cb[0] = 3;
  cr[0] = 7;
  desc  = make_joint(2, 2, DTQ_JOINT_MODE3, 1, 63, DTQ_METHOD_DZ);
  dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
  CHECK_EQ("mode 3 hand D", result.distortion, 3 * 3 + 7 * 7);
  CHECK_EQ("mode 3 metric joint bits", (result.metric[5] >> 18) & 7, 3);

  // Full-scale equal-sign Cb and Cr saturate modes 1 and 3
  for (int i = 0; i < 1024; i++) {
    cb[i] = 30000;
    cr[i] = 30000;
  }
  desc = make_joint(3, 3, DTQ_JOINT_MODE1, 0, 30, DTQ_METHOD_RDOQ);
  dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
  CHECK_EQ("saturated mode 1 sat", result.sat, 1);
  CHECK_EQ("saturated mode 1 metric bits", (result.metric[5] >> 18) & 7, 1 | 4);
  CHECK_EQ("saturated mode 1 orth", result.orth, UINT64_C(64) * 30000 * 30000);

  // Random joint jobs: D, J, recon and metric bits against their rules
  for (int job = 0; job < 1500; job++) {
    int      mode   = 1 + (int)(rng() % 3);
    int      csign  = (int)(rng() & 1);
    int      method = (int)(rng() % 4);
    int      qp     = -12 + (int)(rng() % 76);
    int      width;
    int      height;
    int      count;
    int      amplitude = 1 << (rng() % 16);
    int      sat;
    uint64_t orth;
    uint64_t expect;
    uint32_t rate;

    desc       = make_joint(2 + (int)(rng() % 4), 2 + (int)(rng() % 4), mode, csign, qp, method);
    desc.ts    = (rng() % 6) == 0;
    desc.intra = mode == DTQ_JOINT_MODE2 ? (int)(rng() & 1) : 1;
    desc.tag   = (int)(rng() & 0xff);
    count      = dtq_ref_region(&desc, &width, &height);
    for (int i = 0; i < count; i++) {
      int a = (int)(rng() % (2 * (uint32_t)amplitude + 1)) - amplitude;
      int b = (int)(rng() % (2 * (uint32_t)amplitude + 1)) - amplitude;
      if ((rng() % 64) == 0) a = b = (rng() & 1) ? 32767 : -32768;
      cb[i] = (int16_t)(a > 32767 ? 32767 : (a < -32768 ? -32768 : a));
      cr[i] = (int16_t)(b > 32767 ? 32767 : (b < -32768 ? -32768 : b));
    }
    dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
    if (result.status != DTQ_STATUS_OK) {
      failed++;
      printf("FAIL random joint job %d status %d\n", job, result.status);
      continue;
    }

    dtq_ref_joint_block(mode, csign, count, cb, cr, coef, &sat, &orth);
    expect = two_component_error4(mode, csign, count, cb, cr, recon) / 4;
    if ((sat ? result.distortion > expect : result.distortion != expect) || result.orth != orth)
      bad_d++;
    dtq_ref_rate(10, &desc, level, &rate);
    if (rate != result.rate || result.lambda != dtq_ref_lambda(10, &desc) ||
        result.cost != dtq_ref_cost(result.distortion, rate, result.lambda))
      bad_j++;
    if ((int)((result.metric[5] >> 18) & 3) != mode || (int)((result.metric[5] >> 20) & 1) != sat ||
        (result.metric[5] >> 21) != 0 || result.metric[6] || result.metric[7])
      bad_bits++;
    dtq_ref_dequant(10, &desc, level, check_recon);
    if (memcmp(check_recon, recon, sizeof(int16_t) * (size_t)count) != 0) bad_rec++;
    sats += sat;
  }
  CHECK_EQ("random joint D", bad_d, 0);
  CHECK_EQ("random joint J", bad_j, 0);
  CHECK_EQ("random joint metric bits", bad_bits, 0);
  CHECK_EQ("random joint recon", bad_rec, 0);
  check(sats > 0, "random joint jobs with saturation", sats, 1);

  // An error job keeps its joint bits zero
  desc       = make_joint(2, 2, DTQ_JOINT_MODE1, 0, 30, 0);
  desc.intra = 0;
  dtq_ref_joint_job(10, &desc, cb, cr, level, recon, &result);
  CHECK_EQ("joint error job", result.status, DTQ_STATUS_FIELD_ERROR);
  CHECK_EQ("joint error job metric word 5", result.metric[5], 0);
}

// -----------------------------------------------------------------------------
// Joint remainder
// -----------------------------------------------------------------------------
// c, c', rho, sat and P of one position by the rule, written out apart from the model
typedef struct {
  int64_t t;
  int64_t k;
  int64_t stored;
  int64_t rho;
  int     sat;
} joint_pos_t;

static joint_pos_t joint_rule(int mode, int csign, int a, int b) {
  joint_pos_t p;
  int64_t     s = csign ? -1 : 1;
  int64_t     c;
  int64_t     mag;
  p.t = mode == DTQ_JOINT_MODE2 ? a + s * b
      : (mode == DTQ_JOINT_MODE1 ? 4 * (int64_t)a + 2 * s * b : 4 * (int64_t)b + 2 * s * a);
  p.k      = mode == DTQ_JOINT_MODE2 ? 2 : 5;
  mag      = p.t < 0 ? -p.t : p.t;
  c        = (mag + p.k / 2) / p.k;
  c        = p.t < 0 ? -c : c;
  p.stored = c > 32767 ? 32767 : (c < -32768 ? -32768 : c);
  p.sat    = p.stored != c && p.k == 5;
  p.rho    = p.sat ? 0 : p.t - p.k * p.stored;
  return p;
}

static void test_joint_remainder(void) {
  int16_t  cb[16];
  int16_t  cr[16];
  int16_t  coef[16];
  int8_t   rem[16];
  int      sat;
  uint64_t orth;
  int64_t  psum;
  int      bad       = 0;
  int      bad_x     = 0;
  int      sat_seen  = 0;
  int      rho_seen[3][5];

  memset(rho_seen, 0, sizeof(rho_seen));
  for (int block = 0; block < 20000; block++) {
    int     mode   = 1 + block % 3;
    int     csign  = (block / 3) & 1;
    int     amp    = 1 << (rng() % 16);
    int     any    = 0;
    int64_t expect = 0;
    for (int i = 0; i < 16; i++) {
      int a = (int)(rng() % (2 * (uint32_t)amp + 1)) - amp;
      int b = (int)(rng() % (2 * (uint32_t)amp + 1)) - amp;
      if (rng() % 16 == 0) a = (rng() & 1) ? 32767 : -32768;
      if (rng() % 16 == 0) b = (rng() & 1) ? 32767 : -32768;
      cb[i] = (int16_t)(a > 32767 ? 32767 : a);
      cr[i] = (int16_t)(b > 32767 ? 32767 : b);
    }
    dtq_ref_joint_remainder(mode, csign, 16, cb, cr, coef, rem, &sat, &orth, &psum);
    for (int i = 0; i < 16; i++) {
      joint_pos_t p = joint_rule(mode, csign, cb[i], cr[i]);
      int64_t     xq;
      double      x_error;
      any |= p.sat;
      expect += 2 * p.k * p.rho * p.stored + p.rho * p.rho;
      if (coef[i] != p.stored || rem[i] != p.rho) bad++;
      if (!p.sat) rho_seen[mode - 1][p.rho + 2]++;

      // xq within 0.4 / 64 of t / k, with the sign of t
      xq      = dtq_ref_joint_x(mode, coef[i], rem[i]);
      x_error = fabs((double)xq / 64.0 - (double)p.t / (double)p.k);
      if (!p.sat && (x_error > 0.4 / 64 + 1e-12 || (xq < 0) != (p.t < 0) || (xq == 0) != (p.t == 0)))
        bad_x++;
    }
    if (sat != any || psum != expect) bad++;
    sat_seen += sat;
  }
  CHECK_EQ("joint remainder c', rho, sat and P", bad, 0);
  CHECK_EQ("joint xq within 1/160 with the sign of t", bad_x, 0);
  check(sat_seen > 0, "joint remainder blocks with sat", sat_seen, 1);
  for (int mode = 1; mode <= 3; mode++)
    for (int rho = -2; rho <= 2; rho++) {
      int legal = mode != DTQ_JOINT_MODE2 || (rho >= -1 && rho <= 1);
      check(legal ? rho_seen[mode - 1][rho + 2] > 0 : rho_seen[mode - 1][rho + 2] == 0,
            mode == 1 ? "mode 1 rho range" : (mode == 2 ? "mode 2 rho range" : "mode 3 rho range"),
            rho_seen[mode - 1][rho + 2], rho);
    }

  // The fraction jr of every remainder
  CHECK_EQ("xq mode 2 rho 1", dtq_ref_joint_x(2, 5, 1), 64 * 5 + 32);
  CHECK_EQ("xq mode 2 rho -1", dtq_ref_joint_x(2, -5, -1), -64 * 5 - 32);
  CHECK_EQ("xq mode 1 rho 1", dtq_ref_joint_x(1, 3, 1), 64 * 3 + 13);
  CHECK_EQ("xq mode 1 rho -2", dtq_ref_joint_x(1, 3, -2), 64 * 3 - 26);
  CHECK_EQ("xq mode 3 rho 2", dtq_ref_joint_x(3, -1, 2), -64 + 26);
  CHECK_EQ("xq mode 3 rho -1", dtq_ref_joint_x(3, 0, -1), -13);
  CHECK_EQ("xq ordinary", dtq_ref_joint_x(0, -7, 0), -448);
  CHECK_EQ("xq largest", dtq_ref_joint_x(1, -32768, -2), -2097178);

  // Mode 2 ends: t = 65535 clips with rho 1 and no sat, t = -65536 is exact
  cb[0] = 32767;
  cr[0] = -32768;
  dtq_ref_joint_remainder(2, 1, 1, cb, cr, coef, rem, &sat, &orth, &psum);
  CHECK_EQ("mode 2 t 65535 c'", coef[0], 32767);
  CHECK_EQ("mode 2 t 65535 rho", rem[0], 1);
  CHECK_EQ("mode 2 t 65535 sat", sat, 0);
  CHECK_EQ("mode 2 t 65535 P", psum, 4 * 32767 + 1);
  cb[0] = -32768;
  cr[0] = -32768;
  dtq_ref_joint_remainder(2, 0, 1, cb, cr, coef, rem, &sat, &orth, &psum);
  CHECK_EQ("mode 2 t -65536 c'", coef[0], -32768);
  CHECK_EQ("mode 2 t -65536 rho", rem[0], 0);

  // A saturated mode-1 position stores rho 0 (t = 163838, c = 32768)
  cb[0] = 32767;
  cr[0] = 16385;
  dtq_ref_joint_remainder(1, 0, 1, cb, cr, coef, rem, &sat, &orth, &psum);
  CHECK_EQ("mode 1 saturated rho", rem[0], 0);
  CHECK_EQ("mode 1 saturated P", psum, 0);
  CHECK_EQ("mode 1 saturated sat", sat, 1);

  // An ordinary block has rho 0 and P 0
  for (int i = 0; i < 16; i++) {
    cb[i] = (int16_t)(1000 * i - 7000);
    cr[i] = 3;
  }
  dtq_ref_joint_remainder(0, 0, 16, cb, cr, coef, rem, &sat, &orth, &psum);
  CHECK_EQ("ordinary rho", memcmp(rem, (int8_t[16]){0}, 16), 0);
  CHECK_EQ("ordinary P", psum, 0);
}

// A joint job with the same a and b at every position of its region
static void uniform_joint_job(int set_id, const dtq_ref_desc_t *desc, int a, int b,
                              int16_t *level, int16_t *recon, dtq_ref_result_t *result) {
  static int16_t cb[1024];
  static int16_t cr[1024];
  int            width;
  int            height;
  int            count = dtq_ref_region(desc, &width, &height);
  for (int i = 0; i < count; i++) {
    cb[i] = (int16_t)a;
    cr[i] = (int16_t)b;
  }
  dtq_ref_joint_job(set_id, desc, cb, cr, level, recon, result);
}

static int count_value(const int16_t *values, int count, int value) {
  int found = 0;
  for (int i = 0; i < count; i++) found += values[i] == value;
  return found;
}

// The worked blocks of the joint remainder review, and the mode-2 block at t = 65535
static void test_joint_worked(void) {
  static const struct {
    const char *name;
    int         mode;
    int         csign;
    int         a;
    int         b;
    int64_t     psum;
    int64_t     orth;
  } zero_cases[3] = {
    {"worked mode 2 plus", 2, 0, 1, 0, -48, 16},
    {"worked mode 2 minus", 2, 1, 1, 0, -48, 16},
    {"worked mode 1 plus", 1, 0, 1, 0, -144, 16},
  };
  static int16_t   cb[1024];
  static int16_t   cr[1024];
  static int16_t   level[1024];
  static int16_t   recon[1024];
  char             label[96];
  dtq_ref_desc_t   desc;
  dtq_ref_result_t result;

  // Every level 0 at QpY 63: E = 16, Q = 0, D = 16, the two components' error
  load_joint_image(10, 10, 3, -4, -2, 0);
  dtq_ref_set_dz(171, 85);
  for (int n = 0; n < 3; n++) {
    desc = make_joint(2, 2, zero_cases[n].mode, zero_cases[n].csign, 63, DTQ_METHOD_DZ);
    uniform_joint_job(10, &desc, zero_cases[n].a, zero_cases[n].b, level, recon, &result);
    snprintf(label, sizeof(label), "%s levels zero", zero_cases[n].name);
    CHECK_EQ(label, count_value(level, 16, 0), 16);
    snprintf(label, sizeof(label), "%s E", zero_cases[n].name);
    CHECK_EQ(label, result.energy, 16);
    snprintf(label, sizeof(label), "%s P", zero_cases[n].name);
    CHECK_EQ(label, result.psum, zero_cases[n].psum);
    snprintf(label, sizeof(label), "%s Q", zero_cases[n].name);
    CHECK_EQ(label, result.qsum, 0);
    snprintf(label, sizeof(label), "%s orth", zero_cases[n].name);
    CHECK_EQ(label, result.orth, zero_cases[n].orth);
    snprintf(label, sizeof(label), "%s D", zero_cases[n].name);
    CHECK_EQ(label, result.distortion, 16);
    snprintf(label, sizeof(label), "%s sat", zero_cases[n].name);
    CHECK_EQ(label, result.sat, 0);
  }

  // Mode 3, s = -1, a = 1, b = 2 with r = 2 everywhere: 4 per position. A
  // transform-skip 4x4 at Qp'Cr 10 reconstructs level 1 as (16 x 64 x 2 + 512) >> 10 = 2,
  // and x = 1.2 is 0.6 steps, so DZ at a dead-zone offset of 256 codes level 1.
  load_joint_image(15, 10, 0, 0, 0, 0);
  dtq_ref_set_dz(256, 256);
  desc    = make_joint(2, 2, DTQ_JOINT_MODE3, 1, -2, DTQ_METHOD_DZ);
  desc.ts = 1;
  uniform_joint_job(15, &desc, 1, 2, level, recon, &result);
  dtq_ref_set_dz(171, 85);
  CHECK_EQ("worked mode 3 r = 2", count_value(recon, 16, 2), 16);
  CHECK_EQ("worked mode 3 E", result.energy, 16);
  CHECK_EQ("worked mode 3 P", result.psum, 16 * 11);
  CHECK_EQ("worked mode 3 Q", result.qsum, 16 * 2);
  CHECK_EQ("worked mode 3 orth", result.orth, 16 * 16);
  CHECK_EQ("worked mode 3 D", result.distortion, 64);
  CHECK_EQ("worked mode 3 metric D", (result.metric[1] >> 2) | ((uint64_t)(result.metric[2] & 0x3ffff) << 30),
           64);
  CHECK_EQ("worked mode 3 formula", dtq_ref_joint_distortion(3, 1, 11, 2, 16), 4);

  // Mode 2, s = -1, a = 32767, b = -32768: t = 65535, no sat, D exact, every method
  for (int method = 0; method < 4; method++) {
    for (int qp = -12; qp <= 63; qp += 25) {
      desc = make_joint(2, 2, DTQ_JOINT_MODE2, 1, qp, method);
      uniform_joint_job(10, &desc, 32767, -32768, level, recon, &result);
      for (int i = 0; i < 16; i++) {
        cb[i] = 32767;
        cr[i] = -32768;
      }
      snprintf(label, sizeof(label), "t 65535 method %d qp %d sat", method, qp);
      CHECK_EQ(label, result.sat | ((result.metric[5] >> 20) & 1), 0);
      snprintf(label, sizeof(label), "t 65535 method %d qp %d D", method, qp);
      CHECK_EQ(label, result.distortion, two_component_error4(2, 1, 16, cb, cr, recon) / 4);
      snprintf(label, sizeof(label), "t 65535 method %d qp %d status", method, qp);
      CHECK_EQ(label, result.status, DTQ_STATUS_OK);
    }
  }
}

static int bit_length(uint64_t value) {
  int n = 0;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

// Candidate indices, v and the zero distortion of a joint coefficient, checked
// on x against the defining inequalities, and the joint cost binary point
static void test_joint_candidates(void) {
  int bad_index = 0;
  int bad_v     = 0;
  int bad_zero  = 0;
  int bad_fb    = 0;
  int checked   = 0;

  load_joint_image(10, 10, 3, -4, -2, 0);
  dtq_ref_set_dz(171, 85);
  for (int n = 0; n < 40000; n++) {
    int            mode   = 1 + (int)(rng() % 3);
    int            method = (int)(rng() % 4);
    int            limit  = mode == DTQ_JOINT_MODE2 ? 1 : 2;
    int            amp    = 1 << (rng() % 16);
    int            coef   = (int)(rng() % (2 * (uint32_t)amp + 1)) - amp;
    int            rem    = (int)(rng() % (2 * (uint32_t)limit + 1)) - limit;
    int            weight = 1 + (int)(rng() % 255);
    int            max_mag;
    int32_t        fields[DTQ_REF_QPARAM_FIELDS];
    dtq_ref_desc_t desc;
    dtq_ref_cand_t cand;
    int64_t        xq;
    __int128       big_n;
    __int128       unit;
    int            e;
    int            expect_fb;

    desc    = make_joint(2 + (int)(rng() % 4), 2 + (int)(rng() % 4), mode, (int)(rng() & 1),
                         -12 + (int)(rng() % 76), method);
    desc.ts = (rng() % 5) == 0;
    coef    = coef > 32767 ? 32767 : (coef < -32768 ? -32768 : coef);
    if (coef == 0 && rem != 0 && (rem < 0) != (rng() & 1)) rem = -rem;
    max_mag = (coef < 0 ? -coef : coef) + (int)(rng() % 64);
    max_mag = max_mag > 32767 ? 32767 : max_mag;
    if (dtq_ref_joint_candidates(10, &desc, max_mag, coef, rem, weight, &cand) != DTQ_STATUS_OK ||
        dtq_ref_qparams(10, &desc, fields) != DTQ_STATUS_OK) {
      bad_index++;
      continue;
    }
    checked++;

    // x in steps is big_n / (1024 unit)
    xq    = dtq_ref_joint_x(mode, coef, rem);
    e     = fields[5] - fields[2];
    big_n = (__int128)(xq < 0 ? -xq : xq) << (e + 10);
    unit  = (__int128)64 * weight * dtq_level_scale[fields[4]][fields[3]];

    // Indices from the valid candidates of the effective method
    {
      int scalar = desc.ts && (method == DTQ_METHOD_SDH || method == DTQ_METHOD_DQ)
                       ? DTQ_METHOD_RDOQ : method;
      int top0 = 0;
      int top1 = 0;
      for (int i = 0; i < 2; i++) {
        if (cand.valid[i] && cand.level[i] > top0) top0 = cand.level[i];
        if (cand.valid[2 + i] && cand.level[2 + i] > top1) top1 = cand.level[2 + i];
      }
      if (scalar == DTQ_METHOD_DQ && !desc.ts) {
        int k0 = top0 - 1;
        int k1 = top1 - 1;
        if (k0 < 32766 && !(2 * k0 * 1024 * unit <= big_n && big_n < (2 * k0 + 2) * 1024 * unit))
          bad_index++;
        if (k1 < 32766 && !((2 * k1 - 1) * 1024 * unit <= big_n && big_n < (2 * k1 + 1) * 1024 * unit))
          bad_index++;
      } else if (scalar == DTQ_METHOD_DZ) {
        __int128 shifted = big_n + 2 * (__int128)fields[6] * unit;
        if (top0 < 32767 && !(top0 * 1024 * unit <= shifted && shifted < (top0 + 1) * 1024 * unit))
          bad_index++;
        if (cand.zero_ok != (top0 == 0)) bad_index++;
      } else {
        if (top0 < 32767 && top0 > 0 &&
            !((2 * top0 - 1) * 512 * unit <= big_n && big_n < (2 * top0 + 1) * 512 * unit))
          bad_index++;
        if (top0 == 0 && big_n >= 512 * unit) bad_index++;
      }
    }

    // v never above x * 2^12 and less than 2^12 below it
    if (cand.qerr_zero < 32767 &&
        !((__int128)cand.qerr_zero * unit * 1024 <= 4096 * big_n &&
          4096 * big_n < ((__int128)cand.qerr_zero + 4096) * unit * 1024))
      bad_v++;

    // dist_zero = floor(xq^2 ilm 2^(ile + fb - 12)), saturating at 2^48 - 1
    {
      int      shift  = fields[11] + cand.fb - 12;
      __int128 square = (__int128)xq * xq * fields[10];
      __int128 expect = shift >= 0 ? (shift > 60 ? (((__int128)1) << 100) : square << shift)
                                   : (shift < -100 ? 0 : square >> -shift);
      if (expect > (__int128)DTQ_DIST_MAX) expect = DTQ_DIST_MAX;
      if ((__int128)cand.dist_zero != expect) bad_zero++;
    }

    // fb from the bit length of max_mag + 1
    expect_fb = 29 - (desc.log2w > 5 ? 5 : desc.log2w) - (desc.log2h > 5 ? 5 : desc.log2h) -
                2 * bit_length((uint64_t)max_mag + 1) - fields[11];
    expect_fb = expect_fb < 0 ? 0 : (expect_fb > 24 ? 24 : expect_fb);
    if (cand.fb != expect_fb) bad_fb++;
  }
  CHECK_EQ("joint candidate indices on x", bad_index, 0);
  CHECK_EQ("joint v on x", bad_v, 0);
  CHECK_EQ("joint zero distortion on x", bad_zero, 0);
  CHECK_EQ("joint cost binary point from max_mag + 1", bad_fb, 0);
  check(checked > 39000, "joint candidate cases", checked, 39000);

  // The bound of a joint job is max_mag + 1: 255 takes lm 9 where an ordinary job
  // takes 8, and 32767 takes lm 16
  {
    dtq_ref_desc_t desc = make_joint(5, 5, DTQ_JOINT_MODE1, 0, -12, DTQ_METHOD_RDOQ);
    dtq_ref_desc_t plain;
    dtq_ref_cand_t joint_cand;
    dtq_ref_cand_t plain_cand;
    int32_t        fields[DTQ_REF_QPARAM_FIELDS];
    int32_t        plain_fields[DTQ_REF_QPARAM_FIELDS];
    plain       = desc;
    plain.joint = 0;
    dtq_ref_joint_candidates(10, &desc, 255, 255, 1, 16, &joint_cand);
    dtq_ref_candidates(10, &plain, 255, 255, 16, &plain_cand);
    dtq_ref_qparams(10, &desc, fields);
    dtq_ref_qparams(10, &plain, plain_fields);
    CHECK_EQ("32x32 joint fb at max_mag 255", joint_cand.fb, 29 - 10 - 18 - fields[11]);
    CHECK_EQ("32x32 ordinary fb at max_mag 255", plain_cand.fb, 29 - 10 - 16 - plain_fields[11]);
    desc        = make_joint(2, 2, DTQ_JOINT_MODE1, 0, -12, DTQ_METHOD_RDOQ);
    plain       = desc;
    plain.joint = 0;
    dtq_ref_joint_candidates(10, &desc, 32767, 32767, 0, 16, &joint_cand);
    dtq_ref_candidates(10, &plain, 32767, 32767, 16, &plain_cand);
    dtq_ref_qparams(10, &desc, fields);
    dtq_ref_qparams(10, &plain, plain_fields);
    CHECK_EQ("4x4 joint fb at max_mag 32767", joint_cand.fb, 29 - 4 - 32 - fields[11]);
    CHECK_EQ("4x4 ordinary fb at max_mag 32767", plain_cand.fb, 29 - 4 - 30 - plain_fields[11]);
  }

  // A 32x32 mode-1 block of a = b = 1 (c' = 1, x = 1.2) is costed on xq = 77
  {
    dtq_ref_desc_t desc = make_joint(5, 5, DTQ_JOINT_MODE1, 0, -12, DTQ_METHOD_RDOQ);
    dtq_ref_cand_t with_rem;
    dtq_ref_cand_t without;
    dtq_ref_joint_candidates(10, &desc, 1, 1, 1, 16, &with_rem);
    dtq_ref_joint_candidates(10, &desc, 1, 1, 0, 16, &without);
    check(with_rem.dist_zero > without.dist_zero, "x = 1.2 costs more than c' = 1 as zero",
          (long long)with_rem.dist_zero, (long long)without.dist_zero);
    check(fabs((double)with_rem.dist_zero / (double)without.dist_zero - 5929.0 / 4096.0) < 1e-3,
          "x = 1.2 zero distortion 77^2 / 64^2 of c' = 1", (long long)with_rem.dist_zero,
          (long long)without.dist_zero);
  }
}

// Sign of a raised zero in the parity fix-up: the sign of x
static void test_joint_sdh_sign(void) {
  dtq_ref_desc_t desc = make_joint(2, 2, DTQ_JOINT_MODE1, 0, 30, DTQ_METHOD_SDH);
  dtq_job_ctx_t  ctx;
  int16_t        by_scan[16];
  int16_t        qerr[16];
  int16_t        rate_up[16];
  int16_t        rate_down[16];
  int16_t        coef[16];
  int16_t        out[16];
  int            raster;

  load_joint_image(10, 10, 3, -4, -2, 0);
  memset(by_scan, 0, sizeof(by_scan));
  by_scan[0] = -1;
  by_scan[4] = 1;
  for (int k = 0; k < 16; k++) {
    coef[k]    = 50;
    qerr[k]    = 0;
    rate_up[k] = rate_down[k] = 512;
  }
  qerr[2]    = 2048;
  rate_up[2] = 0;

  // Mode 1, s = +1, a = 0, b = -1: t = -2, c' = 0, rho = -2, x = -0.4
  for (int rem = -2; rem <= 2; rem += 2) {
    dtq_job_setup(10, &desc, &ctx);
    raster           = ctx.scan_to_raster[2];
    coef[raster]     = 0;
    ctx.rem[raster]  = (int8_t)rem;
    dtq_block_info(&ctx, coef);
    for (int k = 0; k < 16; k++) out[ctx.scan_to_raster[k]] = by_scan[k];
    dtq_sdh_fixup(&ctx, coef, by_scan, qerr, rate_up, rate_down, out);
    CHECK_EQ(rem < 0 ? "raised zero of x -0.4" : (rem > 0 ? "raised zero of x +0.4" : "raised zero of x 0"),
             out[raster], rem < 0 ? -1 : 1);
  }

  // The same position through the job: a = 0, b = -1 there gives rho = -2
  {
    int16_t cb[16] = {0};
    int16_t cr[16] = {0};
    int16_t joint_coef[16];
    int8_t  rem[16];
    int     sat;
    uint64_t orth;
    int64_t  psum;
    cr[0] = -1;
    dtq_ref_joint_remainder(1, 0, 16, cb, cr, joint_coef, rem, &sat, &orth, &psum);
    CHECK_EQ("finding 24 c'", joint_coef[0], 0);
    CHECK_EQ("finding 24 rho", rem[0], -2);
    CHECK_EQ("finding 24 xq", dtq_ref_joint_x(1, 0, rem[0]), -26);
  }
}

// D of random joint jobs against the two components' error worked from a, b and
// the reconstruction, with the totals and the level signs
static void test_joint_random_d(int jobs) {
  static int16_t   cb[1024];
  static int16_t   cr[1024];
  static int16_t   level[1024];
  static int16_t   recon[1024];
  static int16_t   check_recon[1024];
  dtq_ref_desc_t   desc;
  dtq_ref_result_t result;
  int              bad_d      = 0;
  int              bad_sums   = 0;
  int              bad_sign   = 0;
  int              bad_recon  = 0;
  int              bad_path   = 0;
  int              bad_dz     = 0;
  int              exact      = 0;
  int              bounded    = 0;
  int              fractional = 0;
  int              zero_coded = 0;
  int              paths      = 0;
  int              dz_levels  = 0;
  static int16_t   coef[1024];
  static dtq_job_ctx_t ctx;
  int              ctx_sat;
  uint64_t         ctx_orth;
  int64_t          ctx_psum;

  load_joint_image(10, 10, 3, -4, -2, 0);
  load_joint_image(12, 8, 0, 0, 0, 0);
  for (int job = 0; job < jobs; job++) {
    int      fine   = (job & 3) == 0;
    int      set_id = (rng() & 3) || fine ? 10 : 12;
    int      mode   = 1 + (int)(rng() % 3);
    int      csign  = (int)(rng() & 1);
    int      method = (int)(rng() % 4);
    int      low    = set_id == 10 ? -12 : 0;
    int      qp     = fine ? -12 + (int)(rng() % 13) : low + (int)(rng() % (uint32_t)(64 - low));
    int      amp    = fine ? 1 + (int)(rng() % 2) : 1 << (rng() % (qp < 20 ? 6 : 16));
    int      width;
    int      height;
    int      count;
    uint64_t energy = 0;
    int64_t  psum   = 0;
    int64_t  qsum   = 0;
    uint64_t error4;
    int      sat    = 0;

    dtq_ref_set_dz((int)(rng() % 300), (int)(rng() % 300));
    desc       = make_joint(2 + (int)(rng() % 4), 2 + (int)(rng() % 4), mode, csign, qp, method);
    desc.ts    = (rng() % 5) == 0;
    desc.intra = mode == DTQ_JOINT_MODE2 ? (int)(rng() & 1) : 1;
    if (fine) desc.log2w = desc.log2h = 5;
    count      = dtq_ref_region(&desc, &width, &height);
    for (int i = 0; i < count; i++) {
      int a = (int)(rng() % (2 * (uint32_t)amp + 1)) - amp;
      int b = (int)(rng() % (2 * (uint32_t)amp + 1)) - amp;
      if ((rng() % 128) == 0 && !fine) {
        a = (rng() & 1) ? 32767 : -32768;
        b = (rng() & 1) ? 32767 : -32768;
      }
      cb[i] = (int16_t)(a > 32767 ? 32767 : a);
      cr[i] = (int16_t)(b > 32767 ? 32767 : b);
    }
    dtq_ref_joint_job(set_id, &desc, cb, cr, level, recon, &result);
    if (result.status != DTQ_STATUS_OK) {
      bad_d++;
      continue;
    }

    // Totals from the rule, and the sign of every level against t
    for (int i = 0; i < count; i++) {
      joint_pos_t p = joint_rule(mode, csign, cb[i], cr[i]);
      int64_t     error = p.stored - recon[i];
      sat |= p.sat;
      energy += (uint64_t)(error * error);
      psum += 2 * p.k * p.rho * p.stored + p.rho * p.rho;
      qsum += p.rho * recon[i];
      if (level[i] != 0 && p.t != 0 && (level[i] < 0) != (p.t < 0)) bad_sign++;
      if (level[i] != 0 && p.stored == 0 && p.t < 0 && !desc.ts) zero_coded++;
    }
    if (result.energy != energy || result.psum != psum || result.qsum != qsum || result.sat != sat)
      bad_sums++;

    // D against the error of Cb and Cr, exact without sat and a lower bound with it
    error4 = two_component_error4(mode, csign, count, cb, cr, recon);
    if (sat) {
      bounded++;
      if (result.distortion > error4 / 4) bad_d++;
    } else {
      exact++;
      fractional += psum != 0;
      if (result.distortion != error4 / 4) bad_d++;
    }
    dtq_ref_dequant(set_id, &desc, level, check_recon);
    if (memcmp(check_recon, recon, sizeof(int16_t) * (size_t)count) != 0) bad_recon++;

    // The survivor's cost equals its levels costed again on xq
    dtq_job_setup(set_id, &desc, &ctx);
    dtq_ref_joint_remainder(mode, csign, count, cb, cr, coef, ctx.rem, &ctx_sat, &ctx_orth,
                            &ctx_psum);
    dtq_block_info(&ctx, coef);
    if ((method != DTQ_METHOD_SDH || desc.ts) && method != DTQ_METHOD_DZ && ctx.any_sig) {
      int16_t  again[1024];
      uint64_t cost;
      dtq_quant_block(&ctx, coef, again);
      cost = path_cost_again(&ctx, coef, again);
      if (ctx.final_cost < DTQ_COST_MAX && !ctx.zero_coded_cg) {
        paths++;
        if (cost != ctx.final_cost) bad_path++;
      }
    }

    // DZ levels against a dead-zone quantizer of t / k in double precision,
    // away from the fixed-point error of xq (0.4 / 64 of a unit)
    if (method == DTQ_METHOD_DZ) {
      for (int k = 0; k < count; k++) {
        int         raster = ctx.scan_to_raster[k];
        joint_pos_t p      = joint_rule(mode, csign, cb[raster], cr[raster]);
        double      step   = (double)(ctx.weight[raster] ? ctx.weight[raster] : 1) *
                      dtq_level_scale[ctx.gamma][ctx.mq] * ldexp(1.0, ctx.pq - ctx.bdq);
        double      x      = fabs((double)p.t / (double)p.k) / step + ctx.dz_offset / 512.0;
        int         expect = (int)floor(x);
        int         got    = level[raster] < 0 ? -level[raster] : level[raster];
        if (p.sat) continue;
        if (expect > 32767) expect = 32767;
        if (k > 16 * ctx.last_cg + 15 || !ctx.any_sig) expect = 0;
        dz_levels += expect != 0;
        if (got != expect && fabs(x - floor(x + 0.5)) > 1e-3 + x / 8192.0 + 0.4 / 64 / step) bad_dz++;
      }
    }
  }
  dtq_ref_set_dz(171, 85);
  CHECK_EQ("random joint survivor cost on xq", bad_path, 0);
  CHECK_EQ("random joint DZ levels on t / k", bad_dz, 0);
  check(paths > jobs / 4, "random joint survivor costs checked", paths, jobs / 4);
  check(dz_levels > jobs, "random joint DZ levels checked", dz_levels, jobs);
  CHECK_EQ("random joint D against the two components' error", bad_d, 0);
  CHECK_EQ("random joint E, P, Q and sat", bad_sums, 0);
  CHECK_EQ("random joint level signs are the signs of t", bad_sign, 0);
  CHECK_EQ("random joint reconstruction", bad_recon, 0);
  check(exact > jobs / 2, "random joint blocks without sat", exact, jobs / 2);
  check(bounded > jobs / 50, "random joint blocks with sat", bounded, jobs / 50);
  check(fractional > jobs / 4, "random joint blocks with a nonzero P", fractional, jobs / 4);
  check(zero_coded > 0, "random joint negative levels coded where c' = 0", zero_coded, 1);
}

static void test_joint_image(void) {
  image_spec_t   spec = default_spec(6, 10);
  dtq_ref_desc_t desc = make_desc(4, 3, 1, 37, DTQ_METHOD_RDOQ);
  int            count;
  int            max_bytes = 16 * (DTQ_IMAGE_FIXED_BEATS + JOINT_EXTRA_BEATS +
                              DTQ_MAX_RATE_ROWS * DTQ_RATE_ROW_BEATS);
  uint8_t        weights[16];
  const dtq_set_t *set;

  // CbCr table, offset and the bank's joint bit
  spec.joint          = 1;
  spec.cbcr_qp_offset = -7;
  spec.list_weight    = 20;
  count               = build_image(&spec, image);
  for (int k = 0; k < 64; k++) put_byte(image, 51 + JOINT_EXTRA_BEATS + 4 * 20, k, 77);
  image[4 * (DTQ_IMAGE_FIXED_BEATS + JOINT_EXTRA_BEATS + 63 * DTQ_RATE_ROW_BEATS) + 26] |=
      UINT32_C(0x1234) << 16;
  CHECK_EQ("joint image bytes", count * 4, max_bytes);
  CHECK_EQ("joint image", dtq_ref_load_image(6, image, count), DTQ_IMAGE_OK);
  set = dtq_get_set(6);
  CHECK_EQ("joint bit", set->joint, 1);
  CHECK_EQ("cbcr offset", set->cbcr_qp_offset, -7);
  CHECK_EQ("cbcr entry 40", set->chroma_qp[2][40 + 12], 35);
  CHECK_EQ("cbcr entry 63", set->chroma_qp[2][63 + 12], 57);
  CHECK_EQ("cbcr entry -12", set->chroma_qp[2][0], -12);

  // Moved sections: scaling weights and rate rows
  desc.scaling_id = 20;
  dtq_ref_weights(6, &desc, 1, 0, weights);
  CHECK_EQ("moved list weight", weights[1], 77);
  CHECK_EQ("moved rate row", dtq_rate_entry(set, 63, 53), 0x1234 | 0x0100);

  // Same tables with and without CbCr give the same ordinary job
  {
    static int16_t   coef[1024];
    static int16_t   level[1024];
    static int16_t   recon[1024];
    dtq_ref_result_t joint_result;
    dtq_ref_result_t plain_result;
    for (int i = 0; i < 128; i++) coef[i] = (int16_t)((int)(rng() % 4001) - 2000);
    dtq_ref_job(6, &desc, coef, level, recon, &joint_result);
    spec.joint = 0;
    count      = build_image(&spec, image);
    for (int k = 0; k < 64; k++) put_byte(image, 51 + 4 * 20, k, 77);
    image[4 * (DTQ_IMAGE_FIXED_BEATS + 63 * DTQ_RATE_ROW_BEATS) + 26] |= UINT32_C(0x1234) << 16;
    dtq_ref_load_image(6, image, count);
    CHECK_EQ("plain image joint bit", dtq_get_set(6)->joint, 0);
    dtq_ref_job(6, &desc, coef, level, recon, &plain_result);
    CHECK_EQ("ordinary job on both images", memcmp(joint_result.metric, plain_result.metric,
                                                   sizeof(plain_result.metric)), 0);
  }

  // CHROMA_BEATS other than 10 or 15, and lengths that do not match it
  spec.joint = 1;
  count      = build_image(&spec, image);
  image[6]   = 11;
  CHECK_EQ("chroma beats 11", dtq_ref_load_image(6, image, count), DTQ_IMAGE_MALFORMED);
  CHECK_EQ("failed load clears the set", dtq_get_set(6) == 0, 1);
  image[6] = 10;
  CHECK_EQ("chroma beats 10 at joint length", dtq_ref_load_image(6, image, count),
           DTQ_IMAGE_MALFORMED);
  spec.joint = 0;
  count      = build_image(&spec, image);
  image[6]   = 15;
  CHECK_EQ("chroma beats 15 at plain length", dtq_ref_load_image(6, image, count),
           DTQ_IMAGE_MALFORMED);

  // Command length limit of 16 x (172 + 64 x 7)
  spec.joint = 1;
  count      = build_image(&spec, image);
  CHECK_EQ("longest joint image", dtq_ref_load_image(6, image, count), DTQ_IMAGE_OK);
  image[2] = (uint32_t)(4 * (count + 4));
  CHECK_EQ("beat over the limit", dtq_ref_load_image(6, image, count + 4), DTQ_IMAGE_BAD_COMMAND);
  spec.joint     = 0;
  count          = build_image(&spec, image);
  image[2]       = (uint32_t)max_bytes;
  CHECK_EQ("plain header at the joint limit", dtq_ref_load_image(6, image, max_bytes / 4),
           DTQ_IMAGE_MALFORMED);
}

// Images written by other tools, one 32-bit hex word per line
#define MAX_FILE_SETS 16
static dtq_set_t file_sets[MAX_FILE_SETS];
static int       file_set_count;

static void test_image_file(const char *path) {
  FILE *file = fopen(path, "r");
  char  line[256];
  int   count = 0;
  int   set_id;

  check(file != 0, "image file opens", 0, 1);
  if (!file) return;
  while (fgets(line, sizeof(line), file) && count < IMAGE_WORDS_MAX) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (text[0] == '/' || text[0] == '\n' || text[0] == 0) continue;
    image[count++] = (uint32_t)strtoul(text, 0, 16);
  }
  fclose(file);
  set_id = count > 1 ? (int)((image[1] >> 8) & 0xf) : 0;
  CHECK_EQ(path, dtq_ref_load_image(set_id, image, count), DTQ_IMAGE_OK);
  if (dtq_get_set(set_id) && file_set_count < MAX_FILE_SETS)
    file_sets[file_set_count++] = *dtq_get_set(set_id);
}

// Tables of two sets other than the CbCr table and offset
static int same_plain_tables(const dtq_set_t *a, const dtq_set_t *b) {
  return a->bit_depth == b->bit_depth && a->cb_qp_offset == b->cb_qp_offset &&
         a->cr_qp_offset == b->cr_qp_offset && a->ts_min_qp == b->ts_min_qp &&
         !memcmp(a->lambda_scale, b->lambda_scale, sizeof(a->lambda_scale)) &&
         !memcmp(a->lambda_inverse, b->lambda_inverse, sizeof(a->lambda_inverse)) &&
         !memcmp(a->chroma_qp[0], b->chroma_qp[0], sizeof(a->chroma_qp[0])) &&
         !memcmp(a->chroma_qp[1], b->chroma_qp[1], sizeof(a->chroma_qp[1])) &&
         !memcmp(a->list_coef, b->list_coef, sizeof(a->list_coef)) &&
         !memcmp(a->list_dc, b->list_dc, sizeof(a->list_dc)) &&
         !memcmp(a->list_min, b->list_min, sizeof(a->list_min)) && a->rate_rows == b->rate_rows &&
         !memcmp(a->rate_row, b->rate_row, sizeof(a->rate_row));
}

// Every joint image file matches a plain image file of its bit depth, and its
// CbCr table is the mapping with pivots (30, 30) and (42, 36)
static void test_image_pairs(void) {
  for (int j = 0; j < file_set_count; j++) {
    const dtq_set_t *joint = &file_sets[j];
    int              pairs = 0;
    int              bad   = 0;
    int              bd_offset;
    if (!joint->joint) continue;
    bd_offset = 6 * (joint->bit_depth - 8);
    for (int k = 0; k < file_set_count; k++)
      pairs += !file_sets[k].joint && same_plain_tables(joint, &file_sets[k]);
    for (int qpi = -bd_offset; qpi <= 63; qpi++)
      bad += joint->chroma_qp[2][qpi + bd_offset] != cbcr_table(qpi);
    check(pairs > 0, "joint image file has a plain twin", pairs, 1);
    CHECK_EQ("joint image file CbCr table", bad, 0);
  }
}

int main(int argc, char **argv) {
  dtq_ref_reset();
  test_image();
  test_validation();
  test_dq_example();
  test_qp_range();
  test_gamma();
  test_scan();
  test_chroma_qp();
  test_weights();
  test_zero_block();
  test_error_job();
  test_metric_layout();
  test_rate_pieces();
  test_sdh();
  test_extremes();
  test_rate_hand();
  test_cost_point();
  test_cost_point_rates();
  test_half_step();
  test_v_bound();
  test_sdh_low_fb();
  test_small_lambda();
  test_ts_region();
  test_random(3000);
  test_joint_block();
  test_joint_qp();
  test_joint_lambda();
  test_joint_validation();
  test_joint_distortion();
  test_joint_remainder();
  test_joint_worked();
  test_joint_candidates();
  test_joint_sdh_sign();
  test_joint_random_d(4000);
  test_joint_image();
  for (int i = 1; i < argc; i++) test_image_file(argv[i]);
  test_image_pairs();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
