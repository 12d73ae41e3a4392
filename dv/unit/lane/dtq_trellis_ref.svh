// =============================================================================
// dtq_trellis_ref.svh : reference trellis for the lane unit tests
// =============================================================================

// Rate tables, raw U8.8 entries
int rate_tab[2][16][RateEntries];

// Diagonal scan inside a CG
const int ScanX[16] = '{0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
const int ScanY[16] = '{0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};

// ===========================================================================
// Blocks and the reference trellis
// ===========================================================================
class blk_c;
  bit     abandoned;
  bit     finished;
  // Abandon planned at creation: 0 none, 1 in its slot, 2 after the push
  int     plan;
  int     plan_delay;
  // State an abandon in the entry waits for: 0 any, 1 set-up, 2 final node, 3 push
  int     plan_state;
  int     age;
  bit     started;
  bit     checked;
  bit     recs_checked;
  bit     recs_done;
  longint abandon_cycle;
  int     job;
  int     serial;
  int     cgs_w;
  int     cgs_h;
  int     log2w;
  int     log2h;
  int     last_cg;
  int     num_cg;
  int     rshift;
  bit     chroma;
  bit     sdh;
  bit     dz;
  bit     dq;
  bit     bank;
  bit     empty;
  bit     ts;
  int     cg_x          [    64];
  int     cg_y          [    64];
  // Inputs by global scan position
  int     coef          [MaxPos];
  int     rho           [MaxPos];
  int     weight        [MaxPos];
  bit     zero_ok       [MaxPos];
  bit     cv            [MaxPos] [2];
  int     cl            [MaxPos] [2];
  longint cd            [MaxPos] [2];
  int     cq            [MaxPos] [2];
  // Quantizer 1 of DQ blocks
  bit     cv1           [MaxPos] [2];
  int     cl1           [MaxPos] [2];
  longint cd1           [MaxPos] [2];
  longint dzero         [MaxPos];
  int     qzero         [MaxPos];
  // Expected outputs by global scan position
  int     exp_level     [MaxPos];
  int     exp_qerr      [MaxPos];
  int     exp_up        [MaxPos];
  int     exp_down      [MaxPos];
  int     exp_state     [MaxPos];
  bit     exp_coded     [    64];
  // Expected survivor records of transform-skip blocks, forward order
  int     exp_kind      [MaxPos];
  int     exp_rec_level [MaxPos];
  int     exp_rec_qerr  [MaxPos];
  longint exp_cost      [MaxPos];
endclass

// A level takes the sign of the exact value x = c' + rho / k: negative when c' < 0, or when
// c' = 0 and rho < 0
function automatic bit x_neg(blk_c b, int gp);
  return (b.coef[gp] < 0) || (b.coef[gp] == 0 && b.rho[gp] < 0);
endfunction

// One path of the reference trellis
typedef struct {
  bit     reach;
  longint cost;
  int     mag[32][32];
  bit     cg_coded[8][8];
  int     left_u_cg;
  int     level[MaxPos];
  int     qerr[MaxPos];
  int     up[MaxPos];
  int     down[MaxPos];
  int     st[MaxPos];
  bit     cgc[64];
} path_t;

// Table entry in the cost domain, rs = fb - 8 (-8 to 16)
function automatic longint conv(int e, int rs);
  if (rs >= 0) return longint'(e) << rs;
  return longint'(e) >> (-rs);
endfunction

function automatic int rem_len(int r, int k);
  int q;
  int e;
  int v;
  int n;
  q = r >> k;
  if (q < 5) return q + 1 + k;
  e = r - (5 << k);
  v = (e >> k) + 1;
  n = 0;
  while ((v >> (n + 1)) != 0) n++;
  return 6 + 2 * n + k;
endfunction

function automatic int bypass(int a, int k);
  if (a == 0) return 0;
  if (a < 4) return 1;
  return 1 + rem_len((a - 4) >> 1, k);
endfunction

function automatic int group_idx(int u);
  int t[32] = '{
      0,
      1,
      2,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      6,
      6,
      7,
      7,
      7,
      7,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      9,
      9,
      9,
      9,
      9,
      9,
      9,
      9
  };
  return t[u];
endfunction

function automatic int diag_row(bit chroma, int x, int y);
  int d;
  int c;
  d = x + y;
  c = (d < 2) ? 0 : (d < 5) ? 1 : (d < 10) ? 2 : 3;
  return (chroma ? 4 : 0) + c;
endfunction

// Rate of magnitude a in U8.8 with fixed classes
function automatic int coef_rate(int row[RateEntries], int a, bit sig_on, int cls, int g, int k);
  int r;
  r = 0;
  if (sig_on) r += row[2*cls+((a>0)?1 : 0)];
  if (a > 0) r += row[24+6*g+((a>1)?1 : 0)] + 256;
  if (a > 1) r += row[24+6*g+2+(a&1)] + row[24+6*g+4+((a>3)?1 : 0)];
  if (a > 3) r += 256 * rem_len((a - 4) >> 1, k);
  return r;
endfunction

// Same rate in the cost domain, every entry converted on its own
function automatic longint coef_cost(int row[RateEntries], int a, bit sig_on, int cls, int g, int k,
                                     int rs);
  longint r;
  r = 0;
  if (sig_on) r += conv(row[2*cls+((a>0)?1 : 0)], rs);
  if (a > 0) r += conv(row[24+6*g+((a>1)?1 : 0)], rs);
  if (a > 1) begin
    r += conv(row[24+6*g+2+(a&1)], rs);
    r += conv(row[24+6*g+4+((a>3)?1 : 0)], rs);
  end
  r += longint'(bypass(a, k)) << (rs + 8);
  return r;
endfunction

function automatic int sat16(int v);
  if (v > 32767) return 32767;
  if (v < -32768) return -32768;
  return v;
endfunction

// Template classes of (x, y) on a path
function automatic void classes(const ref path_t p, input blk_c b, input int x, input int y,
                                output int cls, output int g, output int k);
  int s1;
  int ns;
  int sa;
  int w;
  int h;
  int tx [5];
  int ty [5];
  w  = 4 * b.cgs_w;
  h  = 4 * b.cgs_h;
  tx = '{x + 1, x + 2, x, x, x + 1};
  ty = '{y, y, y + 1, y + 2, y + 1};
  s1 = 0;
  ns = 0;
  sa = 0;
  for (int t = 0; t < 5; t++) begin
    int a;
    a = 0;
    if (tx[t] < w && ty[t] < h && !(t == 4 && (x % 4) == 3 && (y % 4) == 3)) begin
      a = p.mag[tx[t]][ty[t]];
    end
    if (a > 63) a = 63;
    s1 += (a < 4 + (a & 1)) ? a : 4 + (a & 1);
    ns += (a > 0) ? 1 : 0;
    sa += a;
  end
  cls = ((s1 + 1) >> 1 > 3) ? 3 : (s1 + 1) >> 1;
  g   = (s1 - ns > 4) ? 4 : s1 - ns;
  sa  = (sa < 20) ? 0 : ((sa - 20 > 31) ? 31 : sa - 20);
  k   = (sa < 7) ? 0 : (sa < 14) ? 1 : (sa < 24) ? 2 : 3;
endfunction

function automatic bit cg_is_coded(const ref path_t p, input blk_c b, input int cx, input int cy);
  if (cx >= b.cgs_w || cy >= b.cgs_h) return 1'b0;
  return p.cg_coded[cx][cy];
endfunction

// Reference trellis of one block, following the trellis specification
task automatic run_model(blk_c b);
  path_t  s;
  path_t  u;
  path_t  start_s;
  path_t  ns;
  path_t  nu;
  longint zsum;
  bit     zall;
  int     nstages;
  s           = '{default: 0};
  u           = '{default: 0};
  s.reach     = 1'b0;
  u.reach     = 1'b1;
  u.cost      = 0;
  s.left_u_cg = -1;
  u.left_u_cg = -1;
  start_s     = s;
  zsum        = 0;
  zall        = 1'b1;
  for (int c = b.last_cg; c >= 0; c--) begin
    int cx;
    int cy;
    cx      = b.cg_x[c];
    cy      = b.cg_y[c];
    start_s = s;
    zsum    = 0;
    zall    = 1'b1;
    for (int n = 15; n >= 0; n--) begin
      int     gp;
      int     x;
      int     y;
      int     row     [RateEntries];
      longint cost    [          6];
      bit     valid   [          6];
      int     lvl     [          6];
      int     up      [          6];
      int     down    [          6];
      int     qe      [          6];
      int     lv      [          2];
      bit     lvv     [          2];
      longint ld      [          2];
      int     lq      [          2];
      int     cls;
      int     g;
      int     k;
      bit     csbf_on;
      int     ctx;
      int     best;
      gp  = 16 * c + n;
      x   = 4 * cx + ScanX[n];
      y   = 4 * cy + ScanY[n];
      row = rate_tab[b.bank][diag_row(b.chroma, x, y)];
      zsum += b.dzero[gp];
      zall &= b.zero_ok[gp];

      // Nonzero candidates, smaller first
      lvv = '{0, 0};
      for (int p = 0; p < 2; p++) begin
        if (b.cv[gp][p] && b.cl[gp][p] != 0) begin
          if (!lvv[0]) begin
            lvv[0] = 1'b1;
            lv[0]  = b.cl[gp][p];
            ld[0]  = b.cd[gp][p];
            lq[0]  = b.cq[gp][p];
          end else begin
            lvv[1] = 1'b1;
            lv[1]  = b.cl[gp][p];
            ld[1]  = b.cd[gp][p];
            lq[1]  = b.cq[gp][p];
          end
        end
      end
      if (lvv[1] && lv[1] < lv[0]) begin
        int     ti;
        longint tl;
        ti    = lv[0];
        lv[0] = lv[1];
        lv[1] = ti;
        tl    = ld[0];
        ld[0] = ld[1];
        ld[1] = tl;
        ti    = lq[0];
        lq[0] = lq[1];
        lq[1] = ti;
      end

      valid = '{0, 0, 0, 0, 0, 0};
      up    = '{0, 0, 0, 0, 0, 0};
      down  = '{0, 0, 0, 0, 0, 0};
      lvl   = '{0, 0, 0, 0, 0, 0};
      qe    = '{0, 0, 0, 0, 0, 0};

      // Skip edge
      if (n == 0 && start_s.reach && c != 0 && start_s.left_u_cg != c && zall) begin
        ctx = (cg_is_coded(start_s, b, cx + 1, cy) || cg_is_coded(start_s, b, cx, cy + 1)) ? 1 : 0;
        valid[0] = 1'b1;
        cost[0] = start_s.cost + zsum +
            conv(rate_tab[b.bank][14][(b.chroma?4 : 0)+2*ctx], b.rshift);
      end

      // Coded edges from S
      if (s.reach) begin
        longint g1;
        classes(s, b, x, y, cls, g, k);
        csbf_on = (n == 0) && (c != 0) && (s.left_u_cg != c);
        ctx     = (cg_is_coded(s, b, cx + 1, cy) || cg_is_coded(s, b, cx, cy + 1)) ? 1 : 0;
        g1      = csbf_on ? conv(rate_tab[b.bank][14][(b.chroma?4 : 0)+2*ctx+1], b.rshift) : 0;
        if (b.zero_ok[gp]) begin
          valid[1] = 1'b1;
          cost[1]  = s.cost + b.dzero[gp] + coef_cost(row, 0, 1, cls, g, k, b.rshift) + g1;
          qe[1]    = b.qzero[gp];
        end
        for (int i = 0; i < 2; i++) begin
          if (lvv[i]) begin
            valid[2+i] = 1'b1;
            lvl[2+i]   = lv[i];
            cost[2+i]  = s.cost + ld[i] + coef_cost(row, lv[i], 1, cls, g, k, b.rshift) + g1;
            qe[2+i]    = lq[i];
          end
        end
        for (int i = 1; i < 4; i++) begin
          int m;
          int rm;
          m       = lvl[i];
          rm      = coef_rate(row, m, 1, cls, g, k);
          up[i]   = sat16(coef_rate(row, m + 1, 1, cls, g, k) - rm);
          down[i] = (m == 0) ? 0 : sat16(coef_rate(row, m - 1, 1, cls, g, k) - rm);
        end
      end

      // First edges from U
      if (u.reach) begin
        longint lc;
        lc = conv(rate_tab[b.bank][10+(b.chroma?2 : 0)][10*(b.log2w-2)+group_idx(x)], b.rshift) +
            conv(rate_tab[b.bank][11+(b.chroma?2 : 0)][10*(b.log2h-2)+group_idx(y)], b.rshift);
        lc += longint'(((group_idx(
            x
        ) > 3) ? (group_idx(
            x
        ) >> 1) - 1 : 0) + ((group_idx(
            y
        ) > 3) ? (group_idx(
            y
        ) >> 1) - 1 : 0)) << (b.rshift + 8);
        for (int i = 0; i < 2; i++) begin
          if (lvv[i]) begin
            int rm;
            valid[4+i] = 1'b1;
            lvl[4+i]   = lv[i];
            cost[4+i]  = u.cost + ld[i] + lc + coef_cost(row, lv[i], 0, 0, 0, 0, b.rshift);
            qe[4+i]    = lq[i];
            rm         = coef_rate(row, lv[i], 0, 0, 0, 0);
            up[4+i]    = sat16(coef_rate(row, lv[i] + 1, 0, 0, 0, 0) - rm);
            down[4+i]  = sat16(coef_rate(row, lv[i] - 1, 0, 0, 0, 0) - rm);
          end
        end
      end

      if (b.serial == dbg_serial) begin
        $display("MDL gp %0d v %b c %0d %0d %0d %0d %0d %0d U %0d/%0d S %0d/%0d", gp, {
                 valid[5], valid[4], valid[3], valid[2], valid[1], valid[0]}, cost[0], cost[1],
                 cost[2], cost[3], cost[4], cost[5], u.reach, u.cost, s.reach, s.cost);
      end
      // Select, ties to the lower rank
      best = -1;
      for (int i = 0; i < 6; i++) begin
        if (valid[i] && (best < 0 || cost[i] < cost[best])) best = i;
      end

      nu       = u;
      nu.reach = u.reach && b.zero_ok[gp];
      nu.cost  = u.cost + b.dzero[gp];

      if (best < 0) begin
        ns       = s;
        ns.reach = 1'b0;
      end else begin
        if (best == 0) ns = start_s;
        else if (best >= 4) begin
          ns           = u;
          ns.left_u_cg = c;
        end else ns = s;
        ns.reach = 1'b1;
        ns.cost  = cost[best];
        if (best == 0) begin
          for (int j = 0; j < 16; j++) begin
            ns.mag[4*cx+ScanX[j]][4*cy+ScanY[j]] = 0;
            ns.level[16*c+j]                     = 0;
            ns.qerr[16*c+j]                      = 0;
            ns.up[16*c+j]                        = 0;
            ns.down[16*c+j]                      = 0;
          end
        end else begin
          ns.mag[x][y] = lvl[best];
          ns.level[gp] = x_neg(b, gp) ? -lvl[best] : lvl[best];
          ns.qerr[gp]  = (best == 1) ? b.qzero[gp] : qe[best];
          ns.up[gp]    = b.sdh ? up[best] : 0;
          ns.down[gp]  = b.sdh ? down[best] : 0;
        end
        if (n == 0) begin
          ns.cg_coded[cx][cy] = (best != 0);
          ns.cgc[c]           = (best != 0);
        end
      end
      s = ns;
      u = nu;
    end
  end

  // Final node, U last on a tie
  if (s.reach && (!u.reach || s.cost <= u.cost)) begin
    for (int i = 0; i < 16 * b.num_cg; i++) begin
      b.exp_level[i] = (i < 16 * (b.last_cg + 1)) ? s.level[i] : 0;
      b.exp_qerr[i]  = (i < 16 * (b.last_cg + 1)) ? s.qerr[i] : 0;
      b.exp_up[i]    = (i < 16 * (b.last_cg + 1)) ? s.up[i] : 0;
      b.exp_down[i]  = (i < 16 * (b.last_cg + 1)) ? s.down[i] : 0;
      b.exp_state[i] = 0;
    end
    for (int c = 0; c < b.num_cg; c++) b.exp_coded[c] = (c <= b.last_cg) ? s.cgc[c] : 1'b0;
  end else begin
    for (int i = 0; i < 16 * b.num_cg; i++) begin
      b.exp_level[i] = 0;
      b.exp_qerr[i]  = 0;
      b.exp_up[i]    = 0;
      b.exp_down[i]  = 0;
      b.exp_state[i] = 0;
    end
    for (int c = 0; c < b.num_cg; c++) b.exp_coded[c] = 1'b0;
  end
  nstages = 0;
endtask

// ===========================================================================
// Reference DQ trellis: four coded states and U, written from the trellis
// specification (edges, edge costs, tie-breaks, templates, group flags)
// ===========================================================================
const int DqNext[4][2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};

function automatic longint last_cost(blk_c b, int x, int y);
  longint lc;
  int     gx;
  int     gy;
  gx = group_idx(x);
  gy = group_idx(y);
  lc = conv(rate_tab[b.bank][10+(b.chroma?2 : 0)][10*(b.log2w-2)+gx], b.rshift) +
      conv(rate_tab[b.bank][11+(b.chroma?2 : 0)][10*(b.log2h-2)+gy], b.rshift);
  lc += longint'(((gx > 3) ? (gx >> 1) - 1 : 0) + ((gy > 3) ? (gy >> 1) - 1 : 0)) << (b.rshift + 8);
  return lc;
endfunction

// Rate of magnitude a with state set ss, in the cost domain
function automatic longint dq_coef_cost(int row[RateEntries], int a, bit sig_on, int ss, int cls,
                                        int g, int k, int rs);
  longint r;
  r = 0;
  if (sig_on) r += conv(row[8*ss+2*cls+((a>0)?1 : 0)], rs);
  r += coef_cost(row, a, 1'b0, 0, g, k, rs);
  return r;
endfunction

task automatic run_model_dq(blk_c b);
  path_t  s      [4];
  path_t  u;
  path_t  start  [4];
  path_t  ns     [4];
  longint zsum;
  bit     zall;
  int     best_t;
  for (int t = 0; t < 4; t++) begin
    s[t]           = '{default: 0};
    s[t].reach     = 1'b0;
    s[t].left_u_cg = -1;
  end
  u           = '{default: 0};
  u.reach     = 1'b1;
  u.cost      = 0;
  u.left_u_cg = -1;
  for (int c = b.last_cg; c >= 0; c--) begin
    int cx;
    int cy;
    cx    = b.cg_x[c];
    cy    = b.cg_y[c];
    start = s;
    zsum  = 0;
    zall  = 1'b1;
    for (int n = 15; n >= 0; n--) begin
      int     gp;
      int     x;
      int     y;
      int     row[RateEntries];
      // Candidates per quantizer: magnitude and distortion, zero first
      int     qn [          2];
      int     qa [          2] [3];
      longint qd [          2] [3];
      gp  = 16 * c + n;
      x   = 4 * cx + ScanX[n];
      y   = 4 * cy + ScanY[n];
      row = rate_tab[b.bank][diag_row(b.chroma, x, y)];
      zsum += b.dzero[gp];
      zall &= b.zero_ok[gp];
      for (int q = 0; q < 2; q++) begin
        qn[q] = 0;
        if (b.zero_ok[gp]) begin
          qa[q][0] = 0;
          qd[q][0] = b.dzero[gp];
          qn[q]    = 1;
        end
        for (int p = 0; p < 2; p++) begin
          bit     v;
          int     l;
          longint d;
          v = (q == 0) ? b.cv[gp][p] : b.cv1[gp][p];
          l = (q == 0) ? b.cl[gp][p] : b.cl1[gp][p];
          d = (q == 0) ? b.cd[gp][p] : b.cd1[gp][p];
          if (v && l != 0) begin
            qa[q][qn[q]] = l;
            qd[q][qn[q]] = d;
            qn[q]++;
          end
        end
        // Magnitude order
        for (int i = 0; i < qn[q]; i++) begin
          for (int j = i + 1; j < qn[q]; j++) begin
            if (qa[q][j] < qa[q][i]) begin
              int     ti;
              longint td;
              ti       = qa[q][i];
              qa[q][i] = qa[q][j];
              qa[q][j] = ti;
              td       = qd[q][i];
              qd[q][i] = qd[q][j];
              qd[q][j] = td;
            end
          end
        end
      end

      for (int t = 0; t < 4; t++) begin
        bit     found;
        longint bcost;
        int     bkind;  // 0 coded, 1 skip, 2 from U
        int     bsrc;
        int     blvl;
        found = 1'b0;
        bcost = 0;
        bkind = 0;
        bsrc  = 0;
        blvl  = 0;
        for (int src = 0; src < 4; src++) begin
          // Skip edge into t counts as an edge from source t, ranked first
          if (src == t && n == 0 && c != 0 && start[t].reach && start[t].left_u_cg != c && zall)
          begin
            int     ctx;
            longint cost;
            ctx = (cg_is_coded(start[t], b, cx + 1, cy) || cg_is_coded(start[t], b, cx, cy + 1)) ?
                1 : 0;
            cost = start[t].cost + zsum +
                conv(rate_tab[b.bank][14][(b.chroma?4 : 0)+2*ctx], b.rshift);
            if (!found || cost < bcost) begin
              found = 1'b1;
              bcost = cost;
              bkind = 1;
              bsrc  = t;
              blvl  = 0;
            end
          end
          if (s[src].reach) begin
            int     q;
            int     ss;
            int     cls;
            int     g;
            int     k;
            int     ctx;
            longint g1;
            q  = src >> 1;
            ss = (src == 0) ? 0 : src - 1;
            classes(s[src], b, x, y, cls, g, k);
            ctx = (cg_is_coded(s[src], b, cx + 1, cy) || cg_is_coded(s[src], b, cx, cy + 1)) ? 1 :
                0;
            g1 = (n == 0 && c != 0 && s[src].left_u_cg != c) ?
                conv(rate_tab[b.bank][14][(b.chroma?4 : 0)+2*ctx+1], b.rshift) : 0;
            for (int i = 0; i < qn[q]; i++) begin
              if (DqNext[src][qa[q][i]&1] == t) begin
                longint cost;
                cost = s[src].cost + qd[q][i] +
                    dq_coef_cost(row, qa[q][i], 1'b1, ss, cls, g, k, b.rshift) + g1;
                if (!found || cost < bcost) begin
                  found = 1'b1;
                  bcost = cost;
                  bkind = 0;
                  bsrc  = src;
                  blvl  = qa[q][i];
                end
              end
            end
          end
        end
        // Edges from U, quantizer 0 nonzero candidates
        if (u.reach) begin
          for (int i = 0; i < qn[0]; i++) begin
            if (qa[0][i] != 0 && DqNext[0][qa[0][i]&1] == t) begin
              longint cost;
              cost = u.cost + qd[0][i] + last_cost(b, x, y) +
                  dq_coef_cost(row, qa[0][i], 1'b0, 0, 0, 0, 0, b.rshift);
              if (!found || cost < bcost) begin
                found = 1'b1;
                bcost = cost;
                bkind = 2;
                bsrc  = 0;
                blvl  = qa[0][i];
              end
            end
          end
        end

        if (!found) begin
          ns[t]       = s[t];
          ns[t].reach = 1'b0;
        end else begin
          if (bkind == 1) begin
            ns[t] = start[t];
            for (int j = 0; j < 16; j++) begin
              ns[t].mag[4*cx+ScanX[j]][4*cy+ScanY[j]] = 0;
              ns[t].level[16*c+j] = 0;
              // Sixteen zeros from t: states 1 and 2 alternate
              ns[t].st[16*c+j] = ((t == 1 || t == 2) && (j % 2 == 0)) ? 3 - t : t;
            end
          end else if (bkind == 2) begin
            ns[t]           = u;
            ns[t].left_u_cg = c;
          end else begin
            ns[t] = s[bsrc];
          end
          ns[t].reach = 1'b1;
          ns[t].cost  = bcost;
          if (bkind != 1) begin
            ns[t].mag[x][y] = blvl;
            ns[t].level[gp] = x_neg(b, gp) ? -blvl : blvl;
            ns[t].st[gp]    = bsrc;
          end
          if (n == 0) begin
            ns[t].cg_coded[cx][cy] = (bkind != 1);
            ns[t].cgc[c]           = (bkind != 1);
          end
        end
      end
      u.reach = u.reach && b.zero_ok[gp];
      u.cost  = u.cost + b.dzero[gp];
      s       = ns;
    end
  end

  // Final node: lowest cost, ties to the lower state, U last
  best_t = -1;
  for (int t = 0; t < 4; t++) begin
    if (s[t].reach && (best_t < 0 || s[t].cost < s[best_t].cost)) best_t = t;
  end
  if (best_t >= 0 && u.reach && u.cost < s[best_t].cost) best_t = -1;
  for (int i = 0; i < 16 * b.num_cg; i++) begin
    bit in_path;
    in_path        = (best_t >= 0) && (i < 16 * (b.last_cg + 1));
    b.exp_level[i] = in_path ? s[best_t].level[i] : 0;
    b.exp_state[i] = in_path ? s[best_t].st[i] : 0;
    b.exp_qerr[i]  = 0;
    b.exp_up[i]    = 0;
    b.exp_down[i]  = 0;
  end
  for (int c = 0; c < b.num_cg; c++) begin
    b.exp_coded[c] = (best_t >= 0 && c <= b.last_cg) ? s[best_t].cgc[c] : 1'b0;
  end
endtask

// ===========================================================================
// Reference transform-skip trellis: one coded state, forward from global
// position 0, left and above template, level remapping against the
// predictor, sign classes and transform-skip group flags
// ===========================================================================
localparam int KindCoded = 1;
localparam int KindSkip = 3;

// Rate of signed level v of the transform-skip row in the cost domain
function automatic longint ts_coef_cost(int row[RateEntries], int v, int nl, int pred, int sc,
                                        int rs);
  longint r;
  int     a;
  int     b;
  a = (v < 0) ? -v : v;
  r = conv(row[2*nl+((a>0)?1 : 0)], rs);
  if (a == 0) return r;
  b = (a == pred) ? 1 : (a < pred) ? a + 1 : a;
  r += conv(row[6+2*nl+((b>1)?1 : 0)], rs);
  if (b > 1) r += conv(row[12+(b&1)], rs) + conv(row[14+((b>3)?1 : 0)], rs);
  if (b > 3) r += longint'(rem_len((b - 4) >> 1, 1)) << (rs + 8);
  r += conv(row[16+2*sc+((v<0)?1 : 0)], rs);
  return r;
endfunction

task automatic run_model_ts(blk_c b);
  int     lev        [     MaxPos];
  int     qe         [     MaxPos];
  bit     cgc        [         64];
  int     at         [         32] [32];
  int     cg_of      [          8] [ 8];
  longint cost;
  longint start_cost;
  longint zsum;
  bit     zall;
  bit     any_before;
  int     row        [RateEntries];
  for (int c = 0; c < b.num_cg; c++) begin
    cg_of[b.cg_x[c]][b.cg_y[c]] = c;
    for (int n = 0; n < 16; n++) at[4*b.cg_x[c]+ScanX[n]][4*b.cg_y[c]+ScanY[n]] = 16 * c + n;
  end
  row  = rate_tab[b.bank][8+(b.chroma?1 : 0)];
  cost = 0;
  for (int c = 0; c < b.num_cg; c++) begin
    int cx;
    int cy;
    int nc;
    bit inferred;
    cx         = b.cg_x[c];
    cy         = b.cg_y[c];
    start_cost = cost;
    zsum       = 0;
    zall       = 1'b1;
    any_before = 1'b0;
    for (int j = 0; j < c; j++) any_before |= cgc[j];
    inferred = (c == b.num_cg - 1) && !any_before;
    nc       = 0;
    if (cx > 0) nc += cgc[cg_of[cx-1][cy]];
    if (cy > 0) nc += cgc[cg_of[cx][cy-1]];
    for (int n = 0; n < 16; n++) begin
      int     gp;
      int     x;
      int     y;
      int     left;
      int     above;
      int     nl;
      int     pred;
      int     sgn;
      int     sc;
      bit     neg;
      longint g1;
      longint best_cost;
      int     best;
      int     best_mag;
      int     best_qerr;
      int     mags      [3];
      longint dists     [3];
      int     qerrs     [3];
      int     count;
      gp = 16 * c + n;
      x  = 4 * cx + ScanX[n];
      y  = 4 * cy + ScanY[n];
      zsum += b.dzero[gp];
      zall &= b.zero_ok[gp];
      left = (x > 0) ? lev[at[x-1][y]] : 0;
      above = (y > 0) ? lev[at[x][y-1]] : 0;
      nl = ((left != 0) ? 1 : 0) + ((above != 0) ? 1 : 0);
      pred  = ((left < 0) ? -left : left) > ((above < 0) ? -above : above) ?
          ((left < 0) ? -left : left) : ((above < 0) ? -above : above);
      sgn   = ((left > 0) ? 1 : 0) - ((left < 0) ? 1 : 0) + ((above > 0) ? 1 : 0)
          - ((above < 0) ? 1 : 0);
      sc = (sgn == 0) ? 0 : (sgn > 0) ? 1 : 2;
      neg = x_neg(b, gp);
      g1 = (n == 15 && !inferred) ? conv(row[22+2*nc+1], b.rshift) : 0;

      // Candidates by magnitude: zero, then the nonzero ones smallest first
      count = 0;
      if (b.zero_ok[gp]) begin
        mags[count]  = 0;
        dists[count] = b.dzero[gp];
        qerrs[count] = b.qzero[gp];
        count++;
      end
      for (int p = 0; p < 2; p++) begin
        if (b.cv[gp][p] && b.cl[gp][p] != 0) begin
          mags[count]  = b.cl[gp][p];
          dists[count] = b.cd[gp][p];
          qerrs[count] = b.cq[gp][p];
          count++;
        end
      end
      for (int i = 0; i < count; i++) begin
        for (int j = i + 1; j < count; j++) begin
          if (mags[j] < mags[i]) begin
            int     ti;
            longint tl;
            ti       = mags[i];
            mags[i]  = mags[j];
            mags[j]  = ti;
            tl       = dists[i];
            dists[i] = dists[j];
            dists[j] = tl;
            ti       = qerrs[i];
            qerrs[i] = qerrs[j];
            qerrs[j] = ti;
          end
        end
      end

      // Skip edge first in rank, then the coded edges; ties to the earlier
      best      = -1;
      best_cost = 0;
      best_mag  = 0;
      best_qerr = 0;
      if (n == 15 && !inferred && zall) begin
        best      = 0;
        best_cost = start_cost + zsum + conv(row[22+2*nc], b.rshift);
      end
      for (int i = 0; i < count; i++) begin
        longint ec;
        ec = cost + dists[i] + g1 +
            ts_coef_cost(row, neg ? -mags[i] : mags[i], nl, pred, sc, b.rshift);
        if (best < 0 || ec < best_cost) begin
          best      = 1 + i;
          best_cost = ec;
          best_mag  = mags[i];
          best_qerr = qerrs[i];
        end
      end

      cost                = best_cost;
      b.exp_cost[gp]      = cost;
      b.exp_kind[gp]      = (best == 0) ? KindSkip : KindCoded;
      b.exp_rec_level[gp] = best_mag;
      b.exp_rec_qerr[gp]  = best_qerr;
      if (best == 0) begin
        for (int j = 16 * c; j < 16 * c + 16; j++) begin
          lev[j] = 0;
          qe[j]  = 0;
        end
        cgc[c] = 1'b0;
      end else begin
        lev[gp] = neg ? -best_mag : best_mag;
        qe[gp]  = best_qerr;
        if (n == 15) cgc[c] = 1'b1;
      end
    end
  end
  for (int i = 0; i < 16 * b.num_cg; i++) begin
    b.exp_level[i] = lev[i];
    b.exp_qerr[i]  = qe[i];
    b.exp_up[i]    = 0;
    b.exp_down[i]  = 0;
    b.exp_state[i] = 0;
  end
  for (int c = 0; c < b.num_cg; c++) b.exp_coded[c] = cgc[c];
endtask
