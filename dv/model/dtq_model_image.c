// =============================================================================
// dtq_model_image.c : table image parser
// =============================================================================

#include <string.h>

#include "dtq_model_int.h"

// -----------------------------------------------------------------------------
// Layout
// -----------------------------------------------------------------------------
#define IMAGE_MAGIC        0x54515444u
#define IMAGE_VERSION      1
#define BEAT_PARAMS        2
#define BEAT_LAMBDA        3
#define BEAT_CHROMA        41
#define BYTE_CBCR          160
#define CBCR_OFFSET_WORD   3
#define CBCR_OFFSET_LSB    8

// Sections after the chroma tables start CHROMA_BEATS - 10 beats later
#define BEAT_LISTS         51
#define BEAT_LIST_DC       163
#define BEAT_LIST_MIN      165
#define BEAT_RATE          167
#define MAX_IMAGE_BEATS    (BEAT_RATE + DTQ_JOINT_CHROMA_BEATS - DTQ_CHROMA_BEATS + \
                            DTQ_MAX_RATE_ROWS * DTQ_RATE_ROW_BEATS)

static int image_byte(const uint32_t *words, int beat, int byte) {
  int index = 4 * beat + (byte >> 2);
  return (int)((words[index] >> (8 * (byte & 3))) & 0xff);
}

static int sign_extend(uint32_t value, int width) {
  uint32_t mask = UINT32_C(1) << (width - 1);
  value &= (mask << 1) - 1;
  return (int)(value ^ mask) - (int)mask;
}

// -----------------------------------------------------------------------------
// Parser
// -----------------------------------------------------------------------------
int dtq_parse_image(dtq_set_t *set, int set_id, const uint32_t *words, int num_words) {
  int bytes = 4 * num_words;
  int rows;
  int chroma_beats;
  int moved;

  // Command rules
  if (bytes % 16 != 0 || bytes < 32 || bytes > 16 * MAX_IMAGE_BEATS)
    return DTQ_IMAGE_BAD_COMMAND;

  // Header
  rows         = (int)(words[3] & 0xffff);
  chroma_beats = (int)words[6];
  moved        = chroma_beats - DTQ_CHROMA_BEATS;
  if (words[0] != IMAGE_MAGIC) return DTQ_IMAGE_MALFORMED;
  if ((words[1] & 0xff) != IMAGE_VERSION) return DTQ_IMAGE_MALFORMED;
  if ((int)((words[1] >> 8) & 0xf) != set_id) return DTQ_IMAGE_MALFORMED;
  if (words[2] != (uint32_t)bytes) return DTQ_IMAGE_MALFORMED;
  if (rows > DTQ_MAX_RATE_ROWS) return DTQ_IMAGE_MALFORMED;
  if ((words[3] >> 16) != DTQ_RATE_ROW_BEATS) return DTQ_IMAGE_MALFORMED;
  if (words[4] != 1 || words[5] != 38 || words[7] != 116) return DTQ_IMAGE_MALFORMED;
  if (chroma_beats != DTQ_CHROMA_BEATS && chroma_beats != DTQ_JOINT_CHROMA_BEATS)
    return DTQ_IMAGE_MALFORMED;
  if (bytes != 16 * (BEAT_RATE + moved + rows * DTQ_RATE_ROW_BEATS)) return DTQ_IMAGE_MALFORMED;
  set->joint = chroma_beats == DTQ_JOINT_CHROMA_BEATS;

  // Slice parameters
  set->bit_depth      = (int)(words[4 * BEAT_PARAMS] & 0xf);
  set->cb_qp_offset   = sign_extend(words[4 * BEAT_PARAMS + 1], 5);
  set->cr_qp_offset   = sign_extend(words[4 * BEAT_PARAMS + 2], 5);
  set->ts_min_qp      = (int)(words[4 * BEAT_PARAMS + 3] & 0x7f);
  set->cbcr_qp_offset = sign_extend(words[4 * BEAT_PARAMS + CBCR_OFFSET_WORD] >> CBCR_OFFSET_LSB, 5);
  if (set->bit_depth < 8 || set->bit_depth > 10) return DTQ_IMAGE_MALFORMED;

  // Lambda table
  for (int i = 0; i < DTQ_NUM_QP; i++) {
    set->lambda_inverse[i] = words[4 * BEAT_LAMBDA + 2 * i];
    set->lambda_scale[i]   = words[4 * BEAT_LAMBDA + 2 * i + 1];
  }

  // Chroma QP tables
  for (int i = 0; i < DTQ_NUM_QP; i++) {
    set->chroma_qp[0][i] = sign_extend((uint32_t)image_byte(words, BEAT_CHROMA, i), 7);
    set->chroma_qp[1][i] = sign_extend((uint32_t)image_byte(words, BEAT_CHROMA, 80 + i), 7);
    if (set->joint)
      set->chroma_qp[2][i] =
          sign_extend((uint32_t)image_byte(words, BEAT_CHROMA, BYTE_CBCR + i), 7);
  }

  // Scaling lists
  for (int s = 0; s < DTQ_NUM_LISTS; s++) {
    set->list_log2[s] = s < 2 ? 1 : (s < 8 ? 2 : 3);
    for (int k = 0; k < 64; k++)
      set->list_coef[s][k] = (uint8_t)image_byte(words, BEAT_LISTS + moved + 4 * s, k);
    set->list_dc[s]  = (uint8_t)image_byte(words, BEAT_LIST_DC + moved, s);
    set->list_min[s] = (uint8_t)image_byte(words, BEAT_LIST_MIN + moved, s);
  }

  // Rate rows
  set->rate_rows = rows;
  for (int r = 0; r < rows; r++)
    memcpy(set->rate_row[r], &words[4 * (BEAT_RATE + moved + r * DTQ_RATE_ROW_BEATS)],
           sizeof(uint32_t) * DTQ_RATE_ROW_WORDS);
  return DTQ_IMAGE_OK;
}
