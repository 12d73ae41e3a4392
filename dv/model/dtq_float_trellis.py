#!/usr/bin/env python3
# =============================================================================
# dtq_float_trellis.py : double-precision trellis for the quality target
# =============================================================================

import argparse
import ctypes
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Normative constants and the rate model
# -----------------------------------------------------------------------------
LEVEL_SCALE = [[40, 45, 51, 57, 64, 72], [57, 64, 72, 80, 90, 102]]
STATE_NEXT = np.array([[0, 2], [2, 0], [1, 3], [3, 1]])
DIAG4 = [(0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (2, 0), (0, 3), (1, 2),
         (2, 1), (3, 0), (1, 3), (2, 2), (3, 1), (2, 3), (3, 2), (3, 3)]
GROUP_IDX = [0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
             8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9]
RICE = np.array([0] * 7 + [1] * 7 + [2] * 10 + [3] * 8)
INF = np.inf


def read_hex_image(path):
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line:
                words.append(int(line, 16))
    return words


class TableSet:
    """Tables of one image, rates in bits."""

    def __init__(self, words):
        def byte(beat, index):
            word = words[4 * beat + index // 4]
            return (word >> (8 * (index % 4))) & 0xFF

        self.words = list(words)
        self.bit_depth = words[8] & 0xF
        self.kappa = [words[12 + 2 * i + 1] / 2.0 ** 24 for i in range(76)]
        self.lists = [[byte(51 + 4 * s, k) for k in range(64)] for s in range(28)]
        self.list_dc = [byte(163, s) for s in range(28)]
        rows = words[3] & 0xFFFF
        self.rate = np.zeros((16, 54))
        for row in range(min(rows, 16)):
            base = 4 * (167 + 7 * row)
            for entry in range(54):
                word = words[base + entry // 2]
                self.rate[row, entry] = ((word >> (16 * (entry % 2))) & 0xFFFF) / 256.0


def rem_len(value, rice):
    value = np.asarray(value)
    prefix = value >> rice
    escape = np.maximum(value - (5 << rice), 0)
    n = np.floor(np.log2((escape >> rice) + 1.0))
    return np.where(prefix < 5, prefix + 1 + rice, 6 + 2 * n + rice)


# -----------------------------------------------------------------------------
# Job geometry, steps and lambda in double precision
# -----------------------------------------------------------------------------
class Job:
    def __init__(self, tables, log2w, log2h, comp, qp, method, scaling_id=31):
        self.tables = tables
        self.log2w, self.log2h, self.comp = log2w, log2h, comp
        self.dq = method == 3
        self.sdh = method == 2
        self.width = 1 << min(log2w, 5)
        self.height = 1 << min(log2h, 5)
        self.count = self.width * self.height
        cgs_w, cgs_h = self.width // 4, self.height // 4

        # Scan
        self.scan = []
        for diag in range(cgs_w + cgs_h - 1):
            for cy in range(cgs_h - 1, -1, -1):
                cx = diag - cy
                if 0 <= cx < cgs_w:
                    for px, py in DIAG4:
                        self.scan.append((4 * cx + px, 4 * cy + py))
        self.raster = np.array([y * self.width + x for x, y in self.scan])
        self.to_scan = np.zeros(self.count, dtype=int)
        self.to_scan[self.raster] = np.arange(self.count)
        self.cg_pos = [(x // 4, y // 4) for x, y in self.scan[::16]]
        self.cg_index = {pos: i for i, pos in enumerate(self.cg_pos)}

        # QP and steps
        offset = 6 * (tables.bit_depth - 8)
        if comp == 0:
            qp_prime = qp + offset
        else:
            # Chroma mapping is read from the image like the fixed-point path
            qpi = min(max(qp, -offset), 63)
            word = tables.words[4 * 41 + (80 * (comp - 1) + qpi + offset) // 4]
            qpc = (word >> (8 * ((80 * (comp - 1) + qpi + offset) % 4))) & 0x7F
            qpc = qpc - 128 if qpc & 0x40 else qpc
            cb = tables.words[9] & 0x1F
            cr = tables.words[10] & 0x1F
            delta = cb if comp == 1 else cr
            delta = delta - 32 if delta & 0x10 else delta
            qp_prime = min(max(qpc + delta, -offset), 63) + offset
        gamma = (log2w + log2h) & 1
        bd = tables.bit_depth + gamma + (log2w + log2h) // 2 - 5
        qpq = qp_prime + self.dq
        step0 = 16 * LEVEL_SCALE[gamma][qp_prime % 6] * 2.0 ** (qp_prime // 6 - bd)
        self.lam = tables.kappa[qp_prime] * step0 ** 2
        base = LEVEL_SCALE[gamma][qpq % 6] * 2.0 ** (qpq // 6 - bd - self.dq)
        weight = np.full(self.count, 16.0)
        if scaling_id < 28:
            log2m = 1 if scaling_id < 2 else (2 if scaling_id < 8 else 3)
            for r in range(self.count):
                x, y = r % self.width, r // self.width
                i = (x << log2m) >> log2w
                j = (y << log2m) >> log2h
                weight[r] = tables.lists[scaling_id][8 * j + i]
                if scaling_id > 13 and x == 0 and y == 0:
                    weight[r] = tables.list_dc[scaling_id]
        self.step = np.maximum(weight, 1.0) * base
        self.row_base = 0 if comp == 0 else 4

    # Rate of magnitude a (arrays over blocks) with template classes
    def coef_rate(self, diag, ss, sig, gtx, rice, a, with_sig):
        row = self.tables.rate[self.row_base + diag]
        rate = np.zeros(a.shape)
        if with_sig:
            rate += row[8 * ss + 2 * sig + (a > 0)]
        base = 24 + 6 * gtx
        rate += np.where(a > 0, row[base + (a > 1)] + 1.0, 0.0)
        rate += np.where(a > 1, row[base + 2 + (a & 1)] + row[base + 4 + (a > 3)], 0.0)
        rate += np.where(a > 3, rem_len(np.maximum(a - 4, 0) >> 1, rice), 0.0)
        return rate

    def template(self, levels, x, y):
        sum_abs1 = np.zeros(levels.shape[0], dtype=int)
        num_sig = np.zeros_like(sum_abs1)
        sum_abs = np.zeros_like(sum_abs1)
        for n, (dx, dy) in enumerate(((1, 0), (2, 0), (0, 1), (0, 2), (1, 1))):
            nx, ny = x + dx, y + dy
            if nx >= self.width or ny >= self.height:
                continue
            if n == 4 and x % 4 == 3 and y % 4 == 3:
                continue
            a = np.minimum(np.abs(levels[:, self.to_scan[ny * self.width + nx]]), 63)
            sum_abs1 += np.minimum(a, 4 + (a & 1))
            num_sig += a > 0
            sum_abs += a
        sig = np.minimum((sum_abs1 + 1) >> 1, 3)
        gtx = np.minimum(sum_abs1 - num_sig, 4)
        rice = RICE[np.clip(sum_abs - 20, 0, 31)]
        return sig, gtx, rice

    def diag(self, x, y):
        s = x + y
        return 0 if s < 2 else (1 if s < 5 else (2 if s < 10 else 3))

    def last_rate(self, x, y):
        gx, gy = GROUP_IDX[x], GROUP_IDX[y]
        rows = (10, 11) if self.comp == 0 else (12, 13)
        rate = self.tables.rate[rows[0], 10 * (self.log2w - 2) + gx]
        rate += self.tables.rate[rows[1], 10 * (self.log2h - 2) + gy]
        rate += max(gx // 2 - 1, 0) if gx > 3 else 0
        rate += max(gy // 2 - 1, 0) if gy > 3 else 0
        return rate

    def group_rate(self, ctx, coded):
        return self.tables.rate[14, (0 if self.comp == 0 else 4) + 2 * ctx + coded]

    def group_ctx(self, coded, cg):
        cx, cy = self.cg_pos[cg]
        ctx = np.zeros(coded.shape[0], dtype=int)
        if (cx + 1, cy) in self.cg_index:
            ctx |= coded[:, self.cg_index[(cx + 1, cy)]]
        if (cx, cy + 1) in self.cg_index:
            ctx |= coded[:, self.cg_index[(cx, cy + 1)]]
        return ctx

    # -------------------------------------------------------------------------
    # Cost of given levels: D in double precision plus lambda times R
    # -------------------------------------------------------------------------
    def path_cost(self, coef, level):
        coef = np.asarray(coef, dtype=float)
        level = np.asarray(level, dtype=int)
        blocks = coef.shape[0]
        by_scan = level[:, self.raster]
        mag = np.abs(by_scan)
        recon_steps = np.zeros(by_scan.shape)
        rate = np.zeros(blocks)
        for b in range(blocks):
            nz = np.nonzero(mag[b])[0]
            if len(nz) == 0:
                continue
            last = nz[-1]
            x, y = self.scan[last]
            rate[b] += self.last_rate(x, y)
            coded = np.zeros((1, len(self.cg_pos)), dtype=int)
            for k in nz:
                coded[0, k >> 4] = 1
            state = 0
            for cg in range(last >> 4, -1, -1):
                if cg != last >> 4 and cg != 0:
                    rate[b] += self.group_rate(int(self.group_ctx(coded, cg)[0]), coded[0, cg])
                    if not coded[0, cg]:
                        continue
                top = (last & 15) if cg == last >> 4 else 15
                first, end = -1, -1
                for pos in range(top, -1, -1):
                    k = 16 * cg + pos
                    x, y = self.scan[k]
                    a = mag[b, k]
                    sig, gtx, rice = self.template(by_scan[b:b + 1], x, y)
                    ss = max(state - 1, 0) if self.dq else 0
                    rate[b] += self.coef_rate(self.diag(x, y), ss, sig[0], gtx[0], rice[0],
                                              np.array([a]), k != last)[0]
                    r = 2 * a - (state > 1) if (self.dq and a) else a
                    recon_steps[b, k] = r
                    if self.dq:
                        state = STATE_NEXT[state][a & 1]
                    if a:
                        end = pos if end < 0 else end
                        first = pos
                if self.sdh and first >= 0 and end - first > 3:
                    rate[b] -= 1.0
        step = self.step[self.raster]
        dist = np.sum((np.abs(coef[:, self.raster]) - recon_steps * step) ** 2, axis=1)
        return dist, rate, dist + self.lam * rate

    # -------------------------------------------------------------------------
    # Trellis over a batch of blocks (raster coefficients, shape blocks x count)
    # -------------------------------------------------------------------------
    def trellis(self, coef):
        coef = np.asarray(coef, dtype=float)
        blocks = coef.shape[0]
        states = 4 if self.dq else 1
        nodes = states + 1
        uncoded = states
        ncg = len(self.cg_pos)
        ar = np.arange(blocks)

        cost = np.full((nodes, blocks), INF)
        cost[uncoded] = 0.0
        levels = np.zeros((nodes, blocks, self.count), dtype=np.int32)
        coded = np.zeros((nodes, blocks, ncg), dtype=int)
        left = np.full((nodes, blocks), -1)
        zero_sum = np.zeros(blocks)

        for k in range(self.count - 1, -1, -1):
            cg, pos = k >> 4, k & 15
            x, y = self.scan[k]
            r = self.raster[k]
            c = np.abs(coef[:, r])
            step = self.step[r]
            v = c / step
            sign = np.where(coef[:, r] < 0, -1, 1)
            diag = self.diag(x, y)
            if pos == 15:
                start = (cost[:states].copy(), levels[:states].copy(), coded[:states].copy())
                zero_sum[:] = 0.0
            dzero = c ** 2
            zero_sum += dzero

            # Candidates per quantizer: (magnitude, reconstruction in steps)
            def cands(q):
                if not self.dq:
                    big = np.floor(v + 0.5).astype(int)
                    return [(np.zeros(blocks, dtype=int), np.zeros(blocks)),
                            (np.maximum(big - 1, 0), np.maximum(big - 1, 0).astype(float)),
                            (big, big.astype(float))]
                if q == 0:
                    ka = np.floor(v / 2).astype(int)
                    return [(np.zeros(blocks, dtype=int), np.zeros(blocks)),
                            (ka, 2.0 * ka), (ka + 1, 2.0 * (ka + 1))]
                ka = np.floor((v + 1) / 2).astype(int)
                return [(np.zeros(blocks, dtype=int), np.zeros(blocks)),
                        (ka, 2.0 * ka - 1), (ka + 1, 2.0 * ka + 1)]

            best_cost = np.full((nodes, blocks), INF)
            best_src = np.zeros((nodes, blocks), dtype=int)
            best_mag = np.zeros((nodes, blocks), dtype=int)
            best_kind = np.zeros((nodes, blocks), dtype=int)

            def offer(dest, cost_new, src, mag, kind, mask):
                for d in range(nodes):
                    take = mask & (dest == d) & (cost_new < best_cost[d])
                    best_cost[d] = np.where(take, cost_new, best_cost[d])
                    best_src[d] = np.where(take, src, best_src[d])
                    best_mag[d] = np.where(take, mag, best_mag[d])
                    best_kind[d] = np.where(take, kind, best_kind[d])

            for s in range(states):
                if pos == 0 and cg > 0:
                    ctx = self.group_ctx(start[2][s], cg)
                    skip = start[0][s] + zero_sum + self.lam * self.group_rate(ctx, 0)
                    offer(np.full(blocks, s), skip, s, 0, 1, np.isfinite(skip))
                reach = np.isfinite(cost[s])
                if not reach.any():
                    continue
                sig, gtx, rice = self.template(levels[s], x, y)
                ss = max(s - 1, 0) if self.dq else 0
                g1 = np.zeros(blocks)
                if pos == 0 and cg > 0:
                    g1 = np.where(left[s] != cg,
                                  self.lam * self.group_rate(self.group_ctx(coded[s], cg), 1), 0.0)
                for mag, rec in cands(s >> 1):
                    valid = reach & ((mag >= 1) | (rec == 0))
                    dist = np.where(mag == 0, dzero, (c - rec * step) ** 2)
                    rate = self.coef_rate(diag, ss, sig, gtx, rice, mag, True)
                    dest = STATE_NEXT[s][mag & 1] if self.dq else np.zeros(blocks, dtype=int)
                    offer(dest, cost[s] + dist + self.lam * rate + g1, s, mag, 2, valid)

            reach = np.isfinite(cost[uncoded])
            offer(np.full(blocks, uncoded), cost[uncoded] + dzero, uncoded, 0, 3, reach)
            last = self.last_rate(x, y)
            zeros = np.zeros(blocks, dtype=int)
            for mag, rec in cands(0)[1:]:
                valid = reach & (mag >= 1)
                dist = (c - rec * step) ** 2
                rate = last + self.coef_rate(diag, 0, zeros, zeros, zeros, mag, False)
                dest = STATE_NEXT[0][mag & 1] if self.dq else np.zeros(blocks, dtype=int)
                offer(dest, cost[uncoded] + dist + self.lam * rate, uncoded, mag, 4, valid)

            # Survivors
            new_levels = np.empty_like(levels)
            new_coded = np.empty_like(coded)
            new_left = np.empty_like(left)
            for d in range(nodes):
                src = best_src[d]
                kind = best_kind[d]
                from_start = kind == 1
                src_c = np.minimum(src, states - 1)
                lv = np.where(from_start[:, None], start[1][src_c, ar], levels[src, ar])
                cd = np.where(from_start[:, None], start[2][src_c, ar], coded[src, ar])
                lv[:, k] = np.where(from_start, 0, sign * best_mag[d])
                cd[:, cg] = np.where(from_start, 0, np.where(kind == 3, cd[:, cg], 1))
                new_levels[d] = lv
                new_coded[d] = cd
                new_left[d] = np.where(kind == 4, cg, left[src, ar])
            cost, levels, coded, left = best_cost, new_levels, new_coded, new_left

        final = np.argmin(cost, axis=0)
        out = np.zeros((blocks, self.count), dtype=int)
        out[:, self.raster] = levels[final, ar]
        return out, cost[final, ar]


# -----------------------------------------------------------------------------
# Comparison with the fixed-point model through its shared library
# -----------------------------------------------------------------------------
def compare(args):
    words = read_hex_image(args.image)
    tables = TableSet(words)
    lib = ctypes.CDLL(args.lib)
    image = (ctypes.c_uint32 * len(words))(*words)
    set_id = (words[1] >> 8) & 0xF
    if lib.dtq_ref_load_image(set_id, image, len(words)) != 0:
        print("image refused by the model")
        return 1

    class Desc(ctypes.Structure):
        _fields_ = [(name, ctypes.c_int) for name in
                    ("tag", "log2w", "log2h", "comp", "qp", "intra", "ts", "scaling_id", "method")]

    class Result(ctypes.Structure):
        _fields_ = [("status", ctypes.c_int), ("tag", ctypes.c_int), ("nonzero", ctypes.c_int),
                    ("last_x", ctypes.c_int), ("last_y", ctypes.c_int), ("any_nonzero", ctypes.c_int),
                    ("distortion", ctypes.c_uint64), ("rate", ctypes.c_uint32),
                    ("cost", ctypes.c_uint64), ("lambda_", ctypes.c_uint64),
                    ("metric", ctypes.c_uint32 * 8)]

    rng = np.random.default_rng(args.seed)
    misses = 0
    total = 0
    by_method = {1: [0, 0], 3: [0, 0]}
    same = 0
    nonzero = 0
    better = 0
    low_qp = -6 * (tables.bit_depth - 8)
    for batch in range(args.batches):
        log2w = args.log2 or int(rng.integers(2, args.max_log2 + 1))
        log2h = args.log2 or int(rng.integers(2, args.max_log2 + 1))
        comp = int(rng.integers(0, 3))
        qp = int(rng.integers(max(low_qp, 10), 52))
        method = int(rng.choice([1, 3]))
        job = Job(tables, log2w, log2h, comp, qp, method)
        scale = 2.0 ** rng.uniform(3, 11, size=(args.blocks, 1))
        coef = np.clip(np.round(rng.laplace(0, 1, size=(args.blocks, job.count)) * scale),
                       -32768, 32767).astype(int)
        float_levels, _ = job.trellis(coef)
        _, _, j_float = job.path_cost(coef, float_levels)

        fixed_levels = np.zeros_like(coef)
        desc = Desc(0, log2w, log2h, comp, qp, 1, 0, 31, method)
        for b in range(args.blocks):
            c_in = (ctypes.c_int16 * job.count)(*coef[b])
            lv = (ctypes.c_int16 * job.count)()
            rc = (ctypes.c_int16 * job.count)()
            result = Result()
            lib.dtq_ref_job(set_id, ctypes.byref(desc), c_in, lv, rc, ctypes.byref(result))
            fixed_levels[b] = np.frombuffer(lv, dtype=np.int16)
        _, _, j_fixed = job.path_cost(coef, fixed_levels)
        rel = (j_fixed - j_float) / np.maximum(j_float, 1e-9)
        same += int(np.sum(np.all(fixed_levels == float_levels, axis=1)))
        nonzero += int(np.count_nonzero(fixed_levels))
        better += int(np.sum(rel < -1e-9))
        by_method[method][0] += args.blocks
        by_method[method][1] += int(np.sum(rel > 0.001))
        for b in np.nonzero(rel > 0.001)[0]:
            misses += 1
            if misses <= args.show:
                print(f"miss: batch {batch} block {b} {4 << (log2w - 2)}x{4 << (log2h - 2)} "
                      f"comp {comp} qp {qp} method {method} J fixed {j_fixed[b]:.1f} "
                      f"float {j_float[b]:.1f} ({100 * rel[b]:+.3f}%)")
        total += args.blocks
    print(f"{same} blocks with equal levels, {better} where the fixed-point J is lower, "
          f"{nonzero} nonzero fixed-point levels")
    for method, (blocks, missed) in by_method.items():
        print(f"method {method}: {blocks - missed} of {blocks} blocks within 0.1%")
    print(f"{total - misses} of {total} blocks within 0.1%, {misses} misses "
          f"({100.0 * (total - misses) / max(total, 1):.2f}%)")
    return 0 if total and (total - misses) >= 0.99 * total else 1


# -----------------------------------------------------------------------------
# Quality check of given levels (for example the RTL's)
# -----------------------------------------------------------------------------
def check_file(args):
    """Each line: log2w log2h comp qp method : coefficients : levels (raster order)."""
    tables = TableSet(read_hex_image(args.image))
    groups = {}
    with open(args.levels) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            head, coef, level = line.split(":")
            key = tuple(int(field) for field in head.split())
            groups.setdefault(key, []).append(
                (number, [int(v) for v in coef.split()], [int(v) for v in level.split()]))

    total = 0
    misses = 0
    for key, rows in groups.items():
        log2w, log2h, comp, qp, method = key
        if method not in (1, 3):
            continue
        job = Job(tables, log2w, log2h, comp, qp, method)
        coef = np.array([row[1] for row in rows])
        given = np.array([row[2] for row in rows])
        float_levels, _ = job.trellis(coef)
        _, _, j_float = job.path_cost(coef, float_levels)
        _, _, j_given = job.path_cost(coef, given)
        rel = (j_given - j_float) / np.maximum(j_float, 1e-9)
        for index in np.nonzero(rel > 0.001)[0]:
            misses += 1
            print(f"miss: line {rows[index][0]} {key} J {j_given[index]:.1f} "
                  f"float {j_float[index]:.1f} ({100 * rel[index]:+.3f}%)")
        total += len(rows)
    print(f"{total - misses} of {total} blocks within 0.1%, {misses} misses "
          f"({100.0 * (total - misses) / max(total, 1):.2f}%)")
    return 0 if total and (total - misses) >= 0.99 * total else 1


def main():
    parser = argparse.ArgumentParser(description="Double-precision trellis")
    parser.add_argument("--image", required=True, help="table image, hex words")
    parser.add_argument("--lib", help="shared library of the C model")
    parser.add_argument("--levels", help="blocks with their levels, checked against 99%% within 0.1%%")
    parser.add_argument("--batches", type=int, default=20)
    parser.add_argument("--blocks", type=int, default=50)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--show", type=int, default=10)
    parser.add_argument("--max-log2", type=int, default=4, choices=(2, 3, 4, 5))
    parser.add_argument("--log2", type=int, choices=(2, 3, 4, 5),
                        help="log2 width and height of every block (default random)")
    args = parser.parse_args()
    if args.levels:
        return check_file(args)
    if not args.lib:
        parser.error("--lib or --levels is required")
    return compare(args)


if __name__ == "__main__":
    sys.exit(main())
