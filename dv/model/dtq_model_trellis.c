// =============================================================================
// dtq_model_trellis.c : trellis search and sign-hiding fix-up
// =============================================================================

#include <string.h>

#include "dtq_model_rate.h"

// -----------------------------------------------------------------------------
// Survivor nodes
// -----------------------------------------------------------------------------
#define NODE_U     4
#define NUM_NODES  5

typedef struct {
  int      reachable;
  uint64_t cost;
  int      left_cg;
  int16_t  level[DTQ_REF_MAX_COEFS];
  int16_t  qerr[DTQ_REF_MAX_COEFS];
  int16_t  rate_up[DTQ_REF_MAX_COEFS];
  int16_t  rate_down[DTQ_REF_MAX_COEFS];
  uint8_t  coded[64];
} node_t;

typedef enum { EDGE_NONE, EDGE_SKIP, EDGE_CODED, EDGE_UU, EDGE_UC } edge_kind_e;

typedef struct {
  edge_kind_e kind;
  uint64_t    cost;
  int         source;
  int         magnitude;
} edge_t;

static node_t node_a[NUM_NODES];
static node_t node_b[NUM_NODES];
static node_t node_start[4];

static uint64_t sat_add(uint64_t a, uint64_t b) {
  uint64_t sum = a + b;
  return sum > DTQ_COST_MAX ? DTQ_COST_MAX : sum;
}

// One table entry into the cost domain
static uint64_t conv(const dtq_job_ctx_t *ctx, uint32_t entry) {
  return dtq_conv_entry(entry, ctx->fb);
}

static int16_t clip_s16(int64_t value) {
  return (int16_t)(value < -32768 ? -32768 : (value > 32767 ? 32767 : value));
}

static void consider(edge_t *best, edge_kind_e kind, uint64_t cost, int source, int magnitude) {
  if (best->kind != EDGE_NONE && cost >= best->cost) return;
  best->kind      = kind;
  best->cost      = cost;
  best->source    = source;
  best->magnitude = magnitude;
}

static void copy_node(node_t *dst, const node_t *src, int low, int high, int with_moves) {
  size_t bytes = sizeof(int16_t) * (size_t)(high - low + 1);
  dst->reachable = src->reachable;
  dst->cost      = src->cost;
  dst->left_cg   = src->left_cg;
  memcpy(&dst->level[low], &src->level[low], bytes);
  if (with_moves) {
    memcpy(&dst->qerr[low], &src->qerr[low], bytes);
    memcpy(&dst->rate_up[low], &src->rate_up[low], bytes);
    memcpy(&dst->rate_down[low], &src->rate_down[low], bytes);
  }
  memcpy(dst->coded, src->coded, sizeof(dst->coded));
}

// Candidate magnitudes of quantizer q, ascending, zero first when allowed
static int candidate_list(const dtq_job_ctx_t *ctx, const dtq_cand_rec_t *rec, int q,
                          int with_zero, int *list) {
  int count = 0;
  int low;
  int high;

  if (ctx->scalar_method == DTQ_METHOD_DZ && !ctx->dq) {
    int forced = rec->cand[0][0].valid ? rec->cand[0][0].level
                                       : (rec->cand[0][1].valid ? rec->cand[0][1].level : 0);
    if (forced != 0 || with_zero) list[count++] = forced;
    return count;
  }
  if (with_zero) list[count++] = 0;
  low  = rec->cand[q][0].valid ? rec->cand[q][0].level : 0;
  high = rec->cand[q][1].valid ? rec->cand[q][1].level : 0;
  if (low > high) {
    int swap = low;
    low      = high;
    high     = swap;
  }
  if (low > 0) list[count++] = low;
  if (high > 0 && high != low) list[count++] = high;
  return count;
}

static uint64_t cand_dist(const dtq_cand_rec_t *rec, int q, int magnitude) {
  if (magnitude == 0) return rec->dist_zero;
  return rec->cand[q][magnitude & 1].cost;
}

static int cand_qerr(const dtq_cand_rec_t *rec, int q, int magnitude) {
  if (magnitude == 0) return rec->qerr_zero;
  return rec->cand[q][magnitude & 1].qerr;
}

static int forced_magnitude(const dtq_cand_rec_t *rec) {
  if (rec->cand[0][0].valid) return rec->cand[0][0].level;
  if (rec->cand[0][1].valid) return rec->cand[0][1].level;
  return 0;
}

// A CG up to top_cg whose flag is 1 on the path but whose levels are all zero
static int find_zero_coded(const node_t *node, int top_cg) {
  for (int cg = 0; cg <= top_cg; cg++) {
    int any = 0;
    for (int n = 0; n < 16; n++) any |= node->level[16 * cg + n] != 0;
    if (node->coded[cg] && !any) return 1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Regular (reverse scan) trellis
// -----------------------------------------------------------------------------
static void trellis_regular(dtq_job_ctx_t *ctx, const int16_t *coef, int16_t *out) {
  node_t        *cur        = node_a;
  node_t        *nxt        = node_b;
  int            num_states = ctx->dq ? 4 : 1;
  int            is_dz      = ctx->scalar_method == DTQ_METHOD_DZ && !ctx->dq;
  int            moves      = ctx->scalar_method == DTQ_METHOD_SDH && !ctx->dq;
  int            top        = 16 * ctx->last_cg + 15;
  uint64_t       zero_sum   = 0;
  int            all_zero   = 1;
  int            best;
  dtq_cand_rec_t rec;

  for (int n = 0; n < NUM_NODES; n++) {
    memset(&node_a[n], 0, sizeof(node_t));
    memset(&node_b[n], 0, sizeof(node_t));
    node_a[n].left_cg = -1;
  }
  cur[NODE_U].reachable = 1;

  for (int k = top; k >= 0; k--) {
    int     cg     = k >> 4;
    int     pos    = k & 15;
    int     raster = ctx->scan_to_raster[k];
    int     x      = raster % ctx->width;
    int     y      = raster / ctx->width;
    int64_t xq     = dtq_joint_xq(ctx, coef[raster], raster);
    int     sign   = xq < 0 ? -1 : 1;
    int     forced;
    edge_t  edge[NUM_NODES];

    // CG start
    if (pos == 15) {
      for (int s = 0; s < num_states; s++) {
        node_start[s].reachable = 0;
        if (cur[s].reachable) copy_node(&node_start[s], &cur[s], 0, top, moves);
      }
      zero_sum = 0;
      all_zero = 1;
    }

    dtq_candidates_x(ctx, xq, ctx->weight[raster], &rec);
    zero_sum = sat_add(zero_sum, rec.dist_zero);
    forced   = forced_magnitude(&rec);
    if (is_dz && forced != 0) all_zero = 0;
    for (int n = 0; n < NUM_NODES; n++) edge[n].kind = EDGE_NONE;

    // Edges from coded states
    for (int s = 0; s < num_states; s++) {
      int         q         = ctx->dq ? s >> 1 : 0;
      int         state_set = ctx->dq ? (s > 1 ? s - 1 : 0) : 0;
      int         list[3];
      int         count;
      uint64_t    g1 = 0;
      dtq_class_t cls;

      if (pos == 0 && cg > 0 && node_start[s].reachable && (!is_dz || all_zero)) {
        int context = dtq_group_ctx(ctx, node_start[s].coded, cg);
        consider(&edge[s], EDGE_SKIP,
                 sat_add(sat_add(node_start[s].cost, zero_sum), conv(ctx, dtq_group_rate(ctx, context, 0))),
                 s, 0);
      }
      if (!cur[s].reachable) continue;

      dtq_template(ctx, cur[s].level, x, y, &cls);
      if (pos == 0 && cg > 0 && cur[s].left_cg != cg)
        g1 = conv(ctx, dtq_group_rate(ctx, dtq_group_ctx(ctx, cur[s].coded, cg), 1));
      count = candidate_list(ctx, &rec, q, 1, list);
      for (int i = 0; i < count; i++) {
        int      a    = list[i];
        int      dest = ctx->dq ? dtq_state_next[s][a & 1] : 0;
        uint64_t cost = sat_add(cur[s].cost, cand_dist(&rec, q, a));
        cost = sat_add(cost, dtq_coef_cost(ctx, &cls, state_set, a, 1));
        cost = sat_add(cost, g1);
        consider(&edge[dest], EDGE_CODED, cost, s, a);
      }
    }

    // Edges from the uncoded state
    if (cur[NODE_U].reachable) {
      int         list[3];
      int         count;
      dtq_class_t empty = {0, 0, 0, dtq_diag_class(x, y)};
      uint64_t    last  = dtq_last_cost(ctx, x, y);

      if (!(is_dz && forced != 0))
        consider(&edge[NODE_U], EDGE_UU, sat_add(cur[NODE_U].cost, rec.dist_zero), NODE_U, 0);
      count = candidate_list(ctx, &rec, 0, 0, list);
      for (int i = 0; i < count; i++) {
        int      a    = list[i];
        int      dest = ctx->dq ? dtq_state_next[0][a & 1] : 0;
        uint64_t cost = sat_add(cur[NODE_U].cost, cand_dist(&rec, 0, a));
        cost = sat_add(cost, sat_add(last, dtq_coef_cost(ctx, &empty, 0, a, 0)));
        consider(&edge[dest], EDGE_UC, cost, NODE_U, a);
      }
    }

    // Survivors
    for (int d = 0; d < NUM_NODES; d++) {
      edge_t *e = &edge[d];
      node_t *n = &nxt[d];
      n->reachable = 0;
      if (e->kind == EDGE_NONE) continue;

      if (e->kind == EDGE_SKIP) {
        copy_node(n, &node_start[e->source], k, top, moves);
        for (int j = 16 * cg; j < 16 * cg + 16; j++) {
          n->level[j]     = 0;
          n->qerr[j]      = 0;
          n->rate_up[j]   = 0;
          n->rate_down[j] = 0;
        }
        n->coded[cg] = 0;
      } else {
        int         a         = e->magnitude;
        int         s         = e->source;
        int         q         = (e->kind == EDGE_CODED && ctx->dq) ? s >> 1 : 0;
        int         state_set = (e->kind == EDGE_CODED && ctx->dq) ? (s > 1 ? s - 1 : 0) : 0;
        int         with_sig  = e->kind == EDGE_CODED;
        dtq_class_t cls;

        copy_node(n, &cur[s], k, top, moves);
        n->level[k] = (int16_t)(sign * a);
        if (e->kind == EDGE_UC) {
          n->left_cg   = cg;
          n->coded[cg] = 1;
        } else if (e->kind == EDGE_CODED) {
          n->coded[cg] = 1;
        }
        if (moves && e->kind != EDGE_UU) {
          uint32_t here;
          if (e->kind == EDGE_UC) {
            cls.sig  = 0;
            cls.gtx  = 0;
            cls.rice = 0;
            cls.diag = dtq_diag_class(x, y);
          } else {
            dtq_template(ctx, cur[s].level, x, y, &cls);
          }
          here            = dtq_coef_rate(ctx, &cls, state_set, a, with_sig);
          n->qerr[k]      = (int16_t)cand_qerr(&rec, q, a);
          n->rate_up[k]   = clip_s16((int64_t)dtq_coef_rate(ctx, &cls, state_set, a + 1, with_sig) - here);
          n->rate_down[k] = a > 0 ? clip_s16((int64_t)dtq_coef_rate(ctx, &cls, state_set, a - 1, with_sig) - here)
                                  : 0;
        } else if (moves) {
          n->qerr[k]      = 0;
          n->rate_up[k]   = 0;
          n->rate_down[k] = 0;
        }
      }
      n->reachable = 1;
      n->cost      = e->cost;
    }

    {
      node_t *swap = cur;
      cur          = nxt;
      nxt          = swap;
    }
  }

  // Final node: lowest cost, lower state first, U last
  best = -1;
  for (int n = 0; n < NUM_NODES; n++) {
    if (n >= num_states && n != NODE_U) continue;
    if (!cur[n].reachable) continue;
    if (best < 0 || cur[n].cost < cur[best].cost) best = n;
  }

  memset(out, 0, sizeof(int16_t) * (size_t)ctx->count);
  ctx->final_cost    = best < 0 ? DTQ_COST_MAX : cur[best].cost;
  ctx->zero_coded_cg = best >= 0 && best != NODE_U && find_zero_coded(&cur[best], ctx->last_cg);
  if (best < 0 || best == NODE_U) return;
  for (int k = 0; k <= top; k++) out[ctx->scan_to_raster[k]] = cur[best].level[k];

  if (moves)
    dtq_sdh_fixup(ctx, coef, cur[best].level, cur[best].qerr, cur[best].rate_up, cur[best].rate_down, out);
}

// -----------------------------------------------------------------------------
// Sign-hiding fix-up of every CG
// -----------------------------------------------------------------------------
void dtq_sdh_fixup(const dtq_job_ctx_t *ctx, const int16_t *coef, const int16_t *by_scan,
                   const int16_t *qerr_of, const int16_t *rate_up, const int16_t *rate_down,
                   int16_t *out) {
  for (int cg = 0; cg < ctx->num_cgs; cg++) {
    int            first     = -1;
    int            last      = -1;
    int            sum       = 0;
    int            pick      = -1;
    int            up        = 0;
    int64_t        pick_cost = 0;
    const int16_t *lvl       = &by_scan[16 * cg];

    for (int n = 0; n < 16; n++) {
      if (lvl[n] == 0) continue;
      if (first < 0) first = n;
      last = n;
      sum += lvl[n] < 0 ? -lvl[n] : lvl[n];
    }
    if (first < 0 || last - first <= 3) continue;
    if ((lvl[first] < 0) == (sum & 1)) continue;

    for (int n = 0; n < 16; n++) {
      int            k      = 16 * cg + n;
      int            raster = ctx->scan_to_raster[k];
      int            mag    = lvl[n] < 0 ? -lvl[n] : lvl[n];
      int            qerr   = qerr_of[k];
      dtq_cand_rec_t rec;
      int            allow_up;
      int            allow_down;

      if (mag == 0) {
        allow_up   = n > first && n < last;
        allow_down = 0;
      } else {
        allow_up   = mag < 32767;
        allow_down = mag >= 2;
        if (mag == 1) {
          if (n == last) {
            allow_down = 0;
          } else if (n == first) {
            int next = n + 1;
            while (next < 16 && lvl[next] == 0) next++;
            allow_down = (last - next > 3) && ((lvl[next] < 0) == ((sum - 1) & 1));
          } else {
            allow_down = 1;
          }
        }
      }
      if (!allow_up && !allow_down) continue;

      dtq_candidates_x(ctx, dtq_joint_xq(ctx, coef[raster], raster), ctx->weight[raster], &rec);
      if (allow_up) {
        int64_t cost = dtq_shl49s((int64_t)(4096 - 2 * qerr) * rec.sp, rec.shd) +
                       dtq_conv_signed(rate_up[k], ctx->fb);
        if (pick < 0 || cost < pick_cost) {
          pick      = n;
          up        = 1;
          pick_cost = cost;
        }
      }
      if (allow_down) {
        int64_t cost = dtq_shl49s((int64_t)(4096 + 2 * qerr) * rec.sp, rec.shd) +
                       dtq_conv_signed(rate_down[k], ctx->fb);
        if (pick < 0 || cost < pick_cost) {
          pick      = n;
          up        = 0;
          pick_cost = cost;
        }
      }
    }

    if (pick >= 0) {
      int k      = 16 * cg + pick;
      int raster = ctx->scan_to_raster[k];
      int value  = by_scan[k];
      if (up)
        value = value == 0 ? (dtq_joint_xq(ctx, coef[raster], raster) < 0 ? -1 : 1)
                           : (value < 0 ? value - 1 : value + 1);
      else
        value = value < 0 ? value + 1 : value - 1;
      out[raster] = (int16_t)value;
    }
  }
}

// -----------------------------------------------------------------------------
// Transform-skip (forward) trellis, one coded state
// -----------------------------------------------------------------------------
// The whole coded region is processed whatever last_cg is, and the flag of the
// region's last CG is inferred on a path with no coded CG before it.
static void trellis_ts(dtq_job_ctx_t *ctx, const int16_t *coef, int16_t *out) {
  node_t        *cur      = node_a;
  node_t        *nxt      = node_b;
  int            is_dz    = ctx->scalar_method == DTQ_METHOD_DZ;
  int            last_cg  = ctx->num_cgs - 1;
  int            top      = 16 * ctx->num_cgs - 1;
  uint64_t       zero_sum = 0;
  int            all_zero = 1;
  dtq_cand_rec_t rec;

  memset(&node_a[0], 0, sizeof(node_t));
  memset(&node_b[0], 0, sizeof(node_t));
  cur[0].reachable = 1;

  for (int k = 0; k <= top; k++) {
    int         cg     = k >> 4;
    int         pos    = k & 15;
    int         raster = ctx->scan_to_raster[k];
    int         x      = raster % ctx->width;
    int         y      = raster / ctx->width;
    int64_t     xq     = dtq_joint_xq(ctx, coef[raster], raster);
    int         sign   = xq < 0 ? -1 : 1;
    int         list[3];
    int         count;
    int         any_coded = 0;
    int         inferred;
    uint64_t    g1 = 0;
    edge_t      edge = {EDGE_NONE, 0, 0, 0};
    dtq_ts_class_t cls;

    if (pos == 0) {
      copy_node(&node_start[0], &cur[0], 0, top, 0);
      zero_sum = 0;
      all_zero = 1;
    }

    dtq_candidates_x(ctx, xq, ctx->weight[raster], &rec);
    zero_sum = sat_add(zero_sum, rec.dist_zero);
    if (is_dz && forced_magnitude(&rec) != 0) all_zero = 0;

    // Group flag of this CG on the path
    for (int j = 0; j < cg; j++) any_coded |= node_start[0].coded[j];
    inferred = cg == last_cg && !any_coded;

    if (pos == 15 && !inferred && (!is_dz || all_zero)) {
      int context = dtq_ts_group_ctx(ctx, node_start[0].coded, cg);
      consider(&edge, EDGE_SKIP,
               sat_add(sat_add(node_start[0].cost, zero_sum), conv(ctx, dtq_ts_group_rate(ctx, context, 0))),
               0, 0);
    }
    if (pos == 15 && !inferred)
      g1 = conv(ctx, dtq_ts_group_rate(ctx, dtq_ts_group_ctx(ctx, cur[0].coded, cg), 1));

    dtq_ts_template(ctx, cur[0].level, x, y, &cls);
    count = candidate_list(ctx, &rec, 0, 1, list);
    for (int i = 0; i < count; i++) {
      int      a    = list[i];
      uint64_t cost = sat_add(cur[0].cost, cand_dist(&rec, 0, a));
      cost = sat_add(cost, dtq_ts_coef_cost(ctx, &cls, sign * a));
      cost = sat_add(cost, g1);
      consider(&edge, EDGE_CODED, cost, 0, a);
    }

    if (edge.kind == EDGE_SKIP) {
      copy_node(&nxt[0], &node_start[0], 0, top, 0);
      for (int j = 16 * cg; j < 16 * cg + 16; j++) nxt[0].level[j] = 0;
      nxt[0].coded[cg] = 0;
    } else {
      copy_node(&nxt[0], &cur[0], 0, top, 0);
      nxt[0].level[k]  = (int16_t)(sign * edge.magnitude);
      nxt[0].coded[cg] = 1;
    }
    nxt[0].reachable = 1;
    nxt[0].cost      = edge.cost;

    {
      node_t *swap = cur;
      cur          = nxt;
      nxt          = swap;
    }
  }

  memset(out, 0, sizeof(int16_t) * (size_t)ctx->count);
  ctx->final_cost    = cur[0].cost;
  ctx->zero_coded_cg = find_zero_coded(&cur[0], last_cg);
  for (int k = 0; k <= top; k++) out[ctx->scan_to_raster[k]] = cur[0].level[k];
}

// -----------------------------------------------------------------------------
// Block quantization
// -----------------------------------------------------------------------------
int dtq_quant_block(dtq_job_ctx_t *ctx, const int16_t *coef, int16_t *level) {
  memset(level, 0, sizeof(int16_t) * (size_t)ctx->count);
  if (!ctx->any_sig) return 0;
  if (ctx->desc.ts)
    trellis_ts(ctx, coef, level);
  else
    trellis_regular(ctx, coef, level);
  return 0;
}
