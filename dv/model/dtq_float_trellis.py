#!/usr/bin/env python3
# =============================================================================
# dtq_float_trellis.py : double-precision trellis and cost of levels
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Normative constants and the rate model
# -----------------------------------------------------------------------------
LEVEL_SCALE = [[40, 45, 51, 57, 64, 72], [57, 64, 72, 80, 90, 102]]
STATE_NEXT = [[0, 2], [2, 0], [1, 3], [3, 1]]
DIAG4 = [(0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (2, 0), (0, 3), (1, 2),
         (2, 1), (3, 0), (1, 3), (2, 2), (3, 1), (2, 3), (3, 2), (3, 3)]
GROUP_IDX = [0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
             8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9]
RICE = np.array([0] * 7 + [1] * 7 + [2] * 10 + [3] * 8)
NUM_QP = 76
NUM_LISTS = 28
LEVEL_MAX = 32767
COST_MAX = (1 << 48) - 1

METHOD_DZ, METHOD_RDOQ, METHOD_SDH, METHOD_DQ = 0, 1, 2, 3

# Dead-zone offsets after reset, in 1/512 of a step
DZ_INTRA, DZ_INTER = 171, 85
JOINT_NONE, JOINT_MODE1, JOINT_MODE2, JOINT_MODE3 = 0, 1, 2, 3

# Table image layout, in 16-byte beats
IMAGE_MAGIC = 0x54515444
BEAT_LAMBDA = 3
BEAT_CHROMA = 41
BYTE_CBCR = 160
CHROMA_BEATS = 10
JOINT_CHROMA_BEATS = 15

# Sections after the chroma tables start CHROMA_BEATS - 10 beats later
BEAT_LISTS = 51
BEAT_LIST_DC = 163
BEAT_LIST_MIN = 165
BEAT_RATE = 167
RATE_ROW_ENTRIES = 54
RATE_ROWS_USED = 15

# Rate rows
ROW_COEF_LUMA, ROW_COEF_CHROMA = 0, 4
ROW_TS_LUMA, ROW_TS_CHROMA = 8, 9
ROW_LAST_X_LUMA, ROW_LAST_Y_LUMA = 10, 11
ROW_LAST_X_CHROMA, ROW_LAST_Y_CHROMA = 12, 13
ROW_GROUP = 14


def bit_length(values):
    """floor(log2(v)) + 1 of non-negative integers, 0 for 0."""
    values = np.asarray(values, dtype=np.int64)
    _, exponent = np.frexp(values.astype(np.float64))
    return np.where(values > 0, exponent, 0)


def rem_len(value, rice):
    """Golomb-Rice length with a prefix cutoff of 5 and an Exp-Golomb escape."""
    value = np.asarray(value, dtype=np.int64)
    rice = np.asarray(rice, dtype=np.int64)
    prefix = value >> rice
    escape = np.maximum(value - (5 << rice), 0)
    n = bit_length((escape >> rice) + 1) - 1
    return np.where(prefix < 5, prefix + 1 + rice, 6 + 2 * n + rice)


# -----------------------------------------------------------------------------
# Table image
# -----------------------------------------------------------------------------
def read_hex_image(path):
    """32-bit words of a hex image, one per line, '//' comments allowed."""
    words = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            try:
                words.append(int(text, 16) & 0xFFFFFFFF)
            except ValueError as error:
                raise ValueError(f"{path}:{number}: not a hex word") from error
    return words


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class TableSet:
    """The tables of one image as a bank holds them."""

    def __init__(self, words):
        if len(words) < 4 * BEAT_RATE or words[0] != IMAGE_MAGIC or (words[1] & 0xFF) != 1:
            raise ValueError("not a table image (header)")
        rows = words[3] & 0xFFFF
        row_beats = words[3] >> 16
        chroma_beats = words[6]
        if chroma_beats not in (CHROMA_BEATS, JOINT_CHROMA_BEATS):
            raise ValueError(f"CHROMA_BEATS {chroma_beats}")
        moved = chroma_beats - CHROMA_BEATS
        if (words[2] != 4 * len(words) or
                16 * (BEAT_RATE + moved + rows * row_beats) != 4 * len(words)):
            raise ValueError("image length does not match its header")
        if rows < RATE_ROWS_USED:
            raise ValueError(f"image holds {rows} rate rows, {RATE_ROWS_USED} are used")

        def byte(beat, index):
            return (words[4 * beat + index // 4] >> (8 * (index % 4))) & 0xFF

        self.set_id = (words[1] >> 8) & 0xF
        self.bit_depth = words[8] & 0xF
        if not 8 <= self.bit_depth <= 10:
            raise ValueError(f"bit depth {self.bit_depth}")
        self.cb_offset = sign_extend(words[9], 5)
        self.cr_offset = sign_extend(words[10], 5)
        self.ts_min_qp = words[11] & 0x7F
        self.joint = chroma_beats == JOINT_CHROMA_BEATS
        self.cbcr_offset = sign_extend(words[11] >> 8, 5)
        self.kappa_fixed = [words[4 * BEAT_LAMBDA + 2 * i + 1] for i in range(NUM_QP)]
        self.kappa = [k / 2.0 ** 24 for k in self.kappa_fixed]
        # Cb, Cr and, in a joint image, CbCr
        self.chroma_qp = [[sign_extend(byte(BEAT_CHROMA, 80 * c + i), 7) for i in range(NUM_QP)]
                          for c in range(3 if self.joint else 2)]
        self.lists = [[byte(BEAT_LISTS + moved + 4 * s, k) for k in range(64)]
                      for s in range(NUM_LISTS)]
        self.list_dc = [byte(BEAT_LIST_DC + moved, s) for s in range(NUM_LISTS)]
        self.rate = np.zeros((RATE_ROWS_USED, RATE_ROW_ENTRIES), dtype=np.int64)
        for row in range(RATE_ROWS_USED):
            base = 4 * (BEAT_RATE + moved + row * row_beats)
            for entry in range(RATE_ROW_ENTRIES):
                self.rate[row, entry] = (words[base + entry // 2] >> (16 * (entry % 2))) & 0xFFFF

    @classmethod
    def from_file(cls, path):
        return cls(read_hex_image(path))


# -----------------------------------------------------------------------------
# Joint Cb-Cr block
# -----------------------------------------------------------------------------
class JointBlock:
    """Joint coefficients of a Cb and a Cr block in one mode and sign.

    t is the exact combination and k its divisor, so t / k is the unrounded,
    unsaturated joint coefficient. stored is the rounded and clipped
    coefficient c' of the design and rem its remainder rho = t - k c' (0 at a
    saturated position of modes 1 and 3). sat is the saturation flag, orth
    the exact orthogonal total (sum of u^2) and psum the total P of
    2 k rho c' + rho^2.
    """

    def __init__(self, mode, csign, cb, cr):
        a = np.asarray(cb, dtype=np.int64)
        b = np.asarray(cr, dtype=np.int64)
        if a.shape != b.shape:
            raise ValueError("Cb and Cr blocks differ in size")
        s = -1 if csign else 1
        if mode == JOINT_MODE2:
            t, u, k = a + s * b, a - s * b, 2
        elif mode == JOINT_MODE1:
            t, u, k = 4 * a + 2 * s * b, a - 2 * s * b, 5
        elif mode == JOINT_MODE3:
            t, u, k = 4 * b + 2 * s * a, b - 2 * s * a, 5
        else:
            raise ValueError(f"joint mode {mode}")
        rounded = np.sign(t) * ((np.abs(t) + k // 2) // k)
        self.mode, self.csign, self.sign = mode, csign, s
        self.cb, self.cr = a, b
        self.t, self.k = t, k
        self.real = t / float(k)
        self.stored = np.clip(rounded, -32768, 32767)

        # Mode 2 keeps rho = 1 at t = 65535; modes 1 and 3 saturate
        clipped = self.stored != rounded
        saturated = clipped if k == 5 else np.zeros_like(clipped)
        self.rem = np.where(saturated, 0, t - k * self.stored)
        self.sat = int(saturated.any())
        self.orth = int(np.sum(u * u))
        self.psum = int(np.sum(2 * k * self.rem * self.stored + self.rem * self.rem))

    def distortion(self, recon):
        """Reported D from E, P, Q and orth, for the joint reconstruction recon."""
        recon = np.asarray(recon, dtype=np.int64)
        energy = int(np.sum((self.stored - recon) ** 2))
        qsum = int(np.sum(self.rem * recon))
        if self.mode == JOINT_MODE2:
            return (4 * energy + self.psum - 4 * qsum + self.orth) // 2
        return (25 * energy + self.psum - 10 * qsum + 4 * self.orth) // 20

    def true_error4(self, recon):
        """Four times the squared error of Cb and Cr in the transform domain, each
        reconstructed from recon by the mode's rule (exact integers)."""
        r2 = 2 * np.asarray(recon, dtype=np.int64)
        if self.mode == JOINT_MODE1:
            cb2, cr2 = r2, self.sign * r2 // 2
        elif self.mode == JOINT_MODE2:
            cb2, cr2 = r2, self.sign * r2
        else:
            cb2, cr2 = self.sign * r2 // 2, r2
        return int(np.sum((2 * self.cb - cb2) ** 2 + (2 * self.cr - cr2) ** 2))


# -----------------------------------------------------------------------------
# Coded-region geometry and scans
# -----------------------------------------------------------------------------
class Geometry:
    """Scan of a coded region, by log2 width and height (2..5)."""

    _cache = {}

    @classmethod
    def get(cls, log2w, log2h):
        key = (log2w, log2h)
        if key not in cls._cache:
            cls._cache[key] = cls(log2w, log2h)
        return cls._cache[key]

    def __init__(self, log2w, log2h):
        self.width = 1 << log2w
        self.height = 1 << log2h
        self.count = self.width * self.height
        self.cgs_w = self.width // 4
        self.cgs_h = self.height // 4
        self.num_cgs = self.cgs_w * self.cgs_h

        # CG scan by up-right diagonals, positions the same way inside each CG
        self.cg_pos = []
        for diag in range(self.cgs_w + self.cgs_h - 1):
            for cy in range(self.cgs_h - 1, -1, -1):
                cx = diag - cy
                if 0 <= cx < self.cgs_w:
                    self.cg_pos.append((cx, cy))
        index = {pos: i for i, pos in enumerate(self.cg_pos)}

        def neighbour_cg(dx, dy):
            return np.array([index.get((cx + dx, cy + dy), -1) for cx, cy in self.cg_pos])

        self.cg_right = neighbour_cg(1, 0)
        self.cg_below = neighbour_cg(0, 1)
        self.cg_left = neighbour_cg(-1, 0)
        self.cg_above = neighbour_cg(0, -1)

        xs, ys = [], []
        for cx, cy in self.cg_pos:
            for px, py in DIAG4:
                xs.append(4 * cx + px)
                ys.append(4 * cy + py)
        self.scan_x = np.array(xs)
        self.scan_y = np.array(ys)
        self.raster = self.scan_y * self.width + self.scan_x
        self.to_scan = np.zeros(self.count, dtype=np.int64)
        self.to_scan[self.raster] = np.arange(self.count)
        sums = self.scan_x + self.scan_y
        self.diag = np.where(sums < 2, 0, np.where(sums < 5, 1, np.where(sums < 10, 2, 3)))

        # Template neighbours of the reverse scan and of transform skip
        self.neighbours = []
        self.ts_left = np.full(self.count, -1)
        self.ts_above = np.full(self.count, -1)
        for k in range(self.count):
            x, y = int(self.scan_x[k]), int(self.scan_y[k])
            found = []
            for n, (dx, dy) in enumerate(((1, 0), (2, 0), (0, 1), (0, 2), (1, 1))):
                nx, ny = x + dx, y + dy
                if nx >= self.width or ny >= self.height:
                    continue
                if n == 4 and x % 4 == 3 and y % 4 == 3:
                    continue
                found.append(int(self.to_scan[ny * self.width + nx]))
            self.neighbours.append(np.array(found, dtype=np.int64))
            if x > 0:
                self.ts_left[k] = self.to_scan[y * self.width + x - 1]
            if y > 0:
                self.ts_above[k] = self.to_scan[(y - 1) * self.width + x]


# -----------------------------------------------------------------------------
# One job: quantizer values, weights, lambda and its rate rows
# -----------------------------------------------------------------------------
class Job:
    def __init__(self, tables, log2w, log2h, comp, qp, ts, scaling_id, method, joint=0, intra=1):
        offset = 6 * (tables.bit_depth - 8)
        if not (2 <= log2w <= 6 and 2 <= log2h <= 6):
            raise ValueError("size outside 4..64")
        if comp not in (0, 1, 2) or method not in (0, 1, 2, 3) or ts not in (0, 1):
            raise ValueError("reserved component, method or transform-skip value")
        if (comp or ts) and (log2w > 5 or log2h > 5):
            raise ValueError("chroma or transform-skip block above 32")
        if not (0 <= scaling_id < NUM_LISTS or scaling_id == 31):
            raise ValueError("reserved scaling list id")
        if joint not in (0, 1, 2, 3):
            raise ValueError("joint mode outside 0..3")
        if joint and comp != (2 if joint == JOINT_MODE3 else 1):
            raise ValueError(f"joint mode {joint} on component {comp}")
        if joint and joint != JOINT_MODE2 and not intra:
            raise ValueError(f"joint mode {joint} on an inter job")
        if joint and not tables.joint:
            raise ValueError("joint job on a table set without the CbCr table")
        if not -offset <= qp <= 63:
            raise ValueError("QP outside the range of the bit depth")

        self.tables = tables
        self.log2w, self.log2h = log2w, log2h
        self.comp, self.qp, self.ts = comp, qp, ts
        self.scaling_id, self.method = scaling_id, method
        self.joint = joint
        self.intra = intra
        self.geometry = Geometry.get(min(log2w, 5), min(log2h, 5))
        geo = self.geometry

        # QP of the step and of lambda: mode 2 steps at Qp'CbCr and prices bits at Qp'Cb
        def chroma(table, delta):
            qpi = min(max(qp, -offset), 63)
            return min(max(tables.chroma_qp[table][qpi + offset] + delta, -offset), 63) + offset

        if comp == 0:
            qp_prime = qp + offset
        else:
            qp_prime = chroma(comp - 1, tables.cb_offset if comp == 1 else tables.cr_offset)
        qp_lambda = qp_prime
        if joint == JOINT_MODE2:
            qp_prime = chroma(2, tables.cbcr_offset)
        if ts:
            qp_prime = max(qp_prime, tables.ts_min_qp)
            qp_lambda = max(qp_lambda, tables.ts_min_qp)
        self.qp_prime = qp_prime
        self.qp_lambda = qp_lambda

        # Weight of the joint residual's squared error
        self.joint_weight = {JOINT_NONE: 1.0, JOINT_MODE2: 2.0}.get(joint, 1.25)

        # Effective method and quantizer values
        self.dq = method == METHOD_DQ and not ts
        self.scalar_method = METHOD_RDOQ if ts and method in (METHOD_SDH, METHOD_DQ) else method
        self.sdh = self.scalar_method == METHOD_SDH and not ts
        self.gamma = 0 if ts else (log2w + log2h) & 1
        bd = 10 if ts else tables.bit_depth + self.gamma + (log2w + log2h) // 2 - 5
        qpq = qp_prime + self.dq
        self.pq, self.mq = qpq // 6, qpq % 6
        self.bdq = bd + self.dq
        self.exp_e = qp_prime // 6 + 4 - bd
        ml, el = qp_lambda % 6, qp_lambda // 6 + 4 - bd
        step0 = LEVEL_SCALE[self.gamma][ml] * 2.0 ** el
        self.lam = tables.kappa[qp_lambda] * step0 ** 2

        # The trellis costs the unweighted error, so bits are priced at lambda / w
        self.lam_trellis = self.lam / self.joint_weight

        # Lambda of the metric path (U32.16), for the cross-check of reported J
        product = tables.kappa_fixed[qp_lambda] * LEVEL_SCALE[self.gamma][ml] ** 2
        shift = 2 * el - 8
        self.lambda_fixed = min(product << shift, COST_MAX) if shift >= 0 else product >> -shift

        # Weights by raster position, nearest neighbour from the 8x8 grid
        weight = np.full(geo.count, 16, dtype=np.int64)
        if not ts and scaling_id < NUM_LISTS:
            log2m = 1 if scaling_id < 2 else (2 if scaling_id < 8 else 3)
            grid = tables.lists[scaling_id]
            for r in range(geo.count):
                x, y = r % geo.width, r // geo.width
                weight[r] = grid[8 * ((y << log2m) >> log2h) + ((x << log2m) >> log2w)]
            if scaling_id > 13:
                weight[0] = tables.list_dc[scaling_id]
        self.weight = weight
        self.recon_scale = weight * (LEVEL_SCALE[self.gamma][self.mq] << self.pq)
        self.step = np.maximum(weight, 1) * LEVEL_SCALE[self.gamma][self.mq] * 2.0 ** (self.pq - self.bdq)

        # Rate rows, U8.8 integers
        rate = tables.rate
        luma = comp == 0
        self.coef_rows = rate[(ROW_COEF_LUMA if luma else ROW_COEF_CHROMA) + np.arange(4)]
        self.ts_row = rate[ROW_TS_LUMA if luma else ROW_TS_CHROMA]
        self.last_x_row = rate[ROW_LAST_X_LUMA if luma else ROW_LAST_X_CHROMA][10 * (log2w - 2):10 * (log2w - 1)]
        self.last_y_row = rate[ROW_LAST_Y_LUMA if luma else ROW_LAST_Y_CHROMA][10 * (log2h - 2):10 * (log2h - 1)]
        self.group_row = rate[ROW_GROUP][(0 if luma else 4):(0 if luma else 4) + 4].reshape(2, 2)
        self.ts_group_row = self.ts_row[22:28].reshape(3, 2)

        # Last-position rate of every scan position
        gx = np.array(GROUP_IDX)[geo.scan_x]
        gy = np.array(GROUP_IDX)[geo.scan_y]
        suffix = np.where(gx > 3, (gx >> 1) - 1, 0) + np.where(gy > 3, (gy >> 1) - 1, 0)
        self.last_rate8 = self.last_x_row[gx] + self.last_y_row[gy] + 256 * suffix

    # -------------------------------------------------------------------------
    # Normative reconstruction
    # -------------------------------------------------------------------------
    def recon(self, level, raster, state=0):
        """Reconstruction of signed levels at raster positions, in the given DQ states."""
        level = np.asarray(level, dtype=np.int64)
        if self.dq:
            mag = np.abs(level)
            dz = np.sign(level) * (2 * mag - (np.asarray(state) > 1))
        else:
            dz = level
        value = (dz * self.recon_scale[raster] + (1 << (self.bdq - 1))) >> self.bdq
        return np.clip(value, -32768, 32767)

    def dq_states(self, by_scan):
        """State in which each scan position is quantized, from the last level down."""
        states = np.zeros(len(by_scan), dtype=np.int64)
        if not self.dq:
            return states
        nonzero = np.flatnonzero(by_scan)
        if len(nonzero) == 0:
            return states
        state = 0
        parity = (np.abs(by_scan) & 1).tolist()
        for k in range(int(nonzero[-1]), -1, -1):
            states[k] = state
            state = STATE_NEXT[state][parity[k]]
        return states

    # -------------------------------------------------------------------------
    # Exact cost of final levels: D, R (U8.8 integer) and J in double
    # -------------------------------------------------------------------------
    def reconstruct(self, level):
        """Normative reconstruction (raster order) and the DQ states by scan position."""
        geo = self.geometry
        by_scan = level[geo.raster]
        states = self.dq_states(by_scan)
        recon = np.zeros(geo.count, dtype=np.int64)
        recon[geo.raster] = self.recon(by_scan, geo.raster, states)
        return recon, states

    def evaluate(self, coef, level):
        """D, R and J of levels; a joint job's coef is its unrounded joint block and its
        D, in double, the weighted error without the orthogonal total."""
        level = np.asarray(level, dtype=np.int64)
        recon, states = self.reconstruct(level)
        rate8 = self.rate_ts(level) if self.ts else self.rate_regular(level, states)
        if self.joint:
            error = np.asarray(coef, dtype=np.float64) - recon
            dist = self.joint_weight * float(np.sum(error * error))
        else:
            dist = int(np.sum((np.asarray(coef, dtype=np.int64) - recon) ** 2))
        return dist, rate8, dist + self.lam * rate8 / 256.0

    def joint_distortion(self, block, level):
        """Reported D of a joint job, from E, P, Q and orth of its reconstruction."""
        recon, _ = self.reconstruct(np.asarray(level, dtype=np.int64))
        return block.distortion(recon)

    def evaluate_unrounded(self, coef, level):
        """J with the squared error against the unrounded reconstruction, as the trellis costs it
        (bits at lambda / w for a joint job)."""
        geo = self.geometry
        coef = np.asarray(coef, dtype=np.float64 if self.joint else np.int64)
        level = np.asarray(level, dtype=np.int64)
        by_scan = level[geo.raster]
        states = self.dq_states(by_scan)
        mag = np.abs(by_scan)
        steps = np.where(mag > 0, 2 * mag - (states > 1), 0) if self.dq else mag
        error = np.abs(coef[geo.raster]) - steps * self.step[geo.raster]
        rate8 = self.rate_ts(level) if self.ts else self.rate_regular(level, states)
        return float(np.sum(error * error)) + self.lam_trellis * rate8 / 256.0

    def template_sums(self, mag2d):
        """sumAbs1, numSig and sumAbs of every raster position from final magnitudes."""
        geo = self.geometry
        a6 = np.minimum(mag2d, 63)
        parts = (np.minimum(a6, 4 + (a6 & 1)), (a6 > 0).astype(np.int64), a6)
        ys, xs = np.mgrid[0:geo.height, 0:geo.width]
        diag_ok = ~((xs % 4 == 3) & (ys % 4 == 3))
        sums = []
        for part in parts:
            pad = np.zeros((geo.height + 2, geo.width + 2), dtype=np.int64)
            pad[:geo.height, :geo.width] = part
            total = (pad[0:geo.height, 1:geo.width + 1] + pad[0:geo.height, 2:geo.width + 2] +
                     pad[1:geo.height + 1, 0:geo.width] + pad[2:geo.height + 2, 0:geo.width] +
                     pad[1:geo.height + 1, 1:geo.width + 1] * diag_ok)
            sums.append(total.reshape(-1))
        return sums

    def coef_rate8(self, diag, state_set, sig_class, gtx, rice, mag, with_sig):
        """Coefficient rate R_c in U8.8 (arrays of equal shape)."""
        rows = self.coef_rows[diag]
        take = lambda entry: np.take_along_axis(rows, np.asarray(entry)[..., None], axis=-1)[..., 0]
        rate = np.where(with_sig, take(8 * state_set + 2 * sig_class + (mag > 0)), 0)
        base = 24 + 6 * gtx
        rate = rate + np.where(mag > 0, take(base + (mag > 1)) + 256, 0)
        rate = rate + np.where(mag > 1, take(base + 2 + (mag & 1)) + take(base + 4 + (mag > 3)), 0)
        rate = rate + np.where(mag > 3, 256 * rem_len(np.maximum(mag - 4, 0) >> 1, rice), 0)
        return rate

    def rate_regular(self, level, states):
        geo = self.geometry
        by_scan = level[geo.raster]
        nonzero = np.flatnonzero(by_scan)
        if len(nonzero) == 0:
            return 0
        last = int(nonzero[-1])
        last_cg = last >> 4
        cg_nz = np.abs(by_scan).reshape(geo.num_cgs, 16).any(axis=1)
        rate = int(self.last_rate8[last])

        # Group flags of CGs 1 to last_cg - 1
        for cg in range(1, last_cg):
            right, below = geo.cg_right[cg], geo.cg_below[cg]
            ctx = int((right >= 0 and cg_nz[right]) or (below >= 0 and cg_nz[below]))
            rate += int(self.group_row[ctx, int(cg_nz[cg])])

        # Coefficients of coded CGs, from the last position down
        coded_cg = cg_nz.copy()
        coded_cg[0] = True
        coded_cg[last_cg] = True
        scan = np.arange(geo.count)
        coded = (scan <= last) & coded_cg[scan >> 4]
        mag = np.abs(level)
        sum_abs1, num_sig, sum_abs = self.template_sums(mag.reshape(geo.height, geo.width))
        raster = geo.raster[coded]
        state_set = np.maximum(states[coded] - 1, 0) if self.dq else np.zeros(len(raster), dtype=np.int64)
        sig_class = np.minimum((sum_abs1[raster] + 1) >> 1, 3)
        gtx = np.minimum(sum_abs1[raster] - num_sig[raster], 4)
        rice = RICE[np.clip(sum_abs[raster] - 20, 0, 31)]
        with_sig = scan[coded] != last
        rate += int(np.sum(self.coef_rate8(geo.diag[coded], state_set, sig_class, gtx, rice,
                                           mag[raster], with_sig)))

        # Hidden signs
        if self.sdh:
            for cg in np.flatnonzero(cg_nz):
                where = np.flatnonzero(by_scan[16 * cg:16 * cg + 16])
                if where[-1] - where[0] > 3:
                    rate -= 256
        return rate

    def ts_rate8(self, left, above, level):
        """Transform-skip coefficient rate in U8.8 (arrays of equal shape)."""
        row = self.ts_row
        left, above, level = (np.asarray(v, dtype=np.int64) for v in (left, above, level))
        nl = (left != 0).astype(np.int64) + (above != 0)
        pred = np.maximum(np.abs(left), np.abs(above))
        sign_sum = np.sign(left) + np.sign(above)
        sign_class = np.where(sign_sum == 0, 0, np.where(sign_sum > 0, 1, 2))
        mag = np.abs(level)
        coded = np.where(mag == pred, 1, np.where(mag < pred, mag + 1, mag))
        rate = row[2 * nl + (mag > 0)]
        rate = rate + np.where(mag > 0, row[6 + 2 * nl + (coded > 1)] + row[16 + 2 * sign_class + (level < 0)], 0)
        rate = rate + np.where(coded > 1, row[12 + (coded & 1)] + row[14 + (coded > 3)], 0)
        rate = rate + np.where((mag > 0) & (coded > 3), 256 * rem_len(np.maximum(coded - 4, 0) >> 1, 1), 0)
        return rate

    def rate_ts(self, level):
        geo = self.geometry
        by_scan = level[geo.raster]
        if not by_scan.any():
            return 0
        cg_nz = np.abs(by_scan).reshape(geo.num_cgs, 16).any(axis=1)
        left = np.where(geo.ts_left >= 0, by_scan[np.maximum(geo.ts_left, 0)], 0)
        above = np.where(geo.ts_above >= 0, by_scan[np.maximum(geo.ts_above, 0)], 0)
        per_position = self.ts_rate8(left, above, by_scan)
        rate = 0
        last = geo.num_cgs - 1
        for cg in range(geo.num_cgs):
            inferred = cg == last and not cg_nz[:last].any()
            if not inferred:
                nc = sum(int(cg_nz[n]) for n in (geo.cg_left[cg], geo.cg_above[cg]) if n >= 0)
                rate += int(self.ts_group_row[nc, int(cg_nz[cg])])
                if not cg_nz[cg]:
                    continue
            rate += int(np.sum(per_position[16 * cg:16 * cg + 16]))
        return rate

    def metric(self, dist, rate8):
        """J of the metric record: (D << 8) + ((lambda * R) >> 16), 64 bits."""
        return ((dist << 8) + ((self.lambda_fixed * rate8) >> 16)) & ((1 << 64) - 1)


# -----------------------------------------------------------------------------
# Trellis over a batch of jobs of one region shape and kind
# -----------------------------------------------------------------------------
INF = np.inf
EDGE_NONE, EDGE_SKIP, EDGE_CODED, EDGE_UU, EDGE_UC = 0, 1, 2, 3, 4


class Batch:
    """Per-block arrays of jobs that share a region shape, by scan position."""

    def __init__(self, jobs, coefs):
        geo = jobs[0].geometry
        self.geometry = geo
        self.size = len(jobs)
        self.index = np.arange(self.size)
        # Joint blocks are real-valued; ordinary blocks stay integers
        kind = np.float64 if any(job.joint for job in jobs) else np.int64
        coef = np.array([np.asarray(c, dtype=kind)[geo.raster] for c in coefs])
        self.coef = coef
        self.sign = np.where(coef < 0, -1, 1)
        self.mag = np.abs(coef)
        self.dist_zero = (coef * coef).astype(np.float64)
        self.step = np.array([job.step[geo.raster] for job in jobs])
        self.x = self.mag / self.step
        self.lam = np.array([job.lam_trellis for job in jobs])
        self.dq = jobs[0].dq
        # Rates in bits
        self.coef_rows = np.array([job.coef_rows for job in jobs]) / 256.0
        self.ts_row = np.array([job.ts_row for job in jobs]) / 256.0
        self.last_rate = np.array([job.last_rate8 for job in jobs]) / 256.0
        self.group_row = np.array([job.group_row for job in jobs]) / 256.0
        self.ts_group_row = np.array([job.ts_group_row for job in jobs]) / 256.0

    def distortion(self, k, mag, state_is_high):
        """Squared error against the unrounded reconstruction of magnitude arrays."""
        steps = 2 * mag - state_is_high if self.dq else mag
        error = self.mag[:, k] - steps * self.step[:, k]
        return error * error

    def candidates(self, k, quantizer):
        """Nonzero candidate magnitudes (smaller, larger) and their validity."""
        x = self.x[:, k]
        if not self.dq:
            high = np.minimum(np.floor(x + 0.5), LEVEL_MAX).astype(np.int64)
            low = high - 1
        elif quantizer == 0:
            low = np.minimum(np.floor(x / 2), LEVEL_MAX - 1).astype(np.int64)
            high = low + 1
        else:
            low = np.minimum(np.floor((x + 1) / 2), LEVEL_MAX - 1).astype(np.int64)
            high = low + 1
        return [(low, low >= 1), (high, high >= 1)]

    def coef_rate(self, k, state_set, sums, mag, with_sig):
        """R_c in bits at scan position k, for magnitudes of shape (..., blocks)."""
        rows = self.coef_rows[self.index, self.geometry.diag[k]]
        sum_abs1, num_sig, sum_abs = sums
        sig_class = np.minimum((sum_abs1 + 1) >> 1, 3)
        gtx = np.minimum(sum_abs1 - num_sig, 4)
        rice = RICE[np.clip(sum_abs - 20, 0, 31)]
        take = lambda entry: rows[self.index, entry]
        rate = take(8 * state_set + 2 * sig_class + (mag > 0)) if with_sig else 0.0
        base = 24 + 6 * gtx
        rate = rate + np.where(mag > 0, take(base + (mag > 1)) + 1.0, 0.0)
        rate = rate + np.where(mag > 1, take(base + 2 + (mag & 1)) + take(base + 4 + (mag > 3)), 0.0)
        rate = rate + np.where(mag > 3, rem_len(np.maximum(mag - 4, 0) >> 1, rice), 0.0)
        return rate


def template(levels, neighbours):
    """Template sums of a node's path at one position (levels: blocks x count)."""
    if len(neighbours) == 0:
        zero = np.zeros(levels.shape[0], dtype=np.int64)
        return zero, zero, zero
    a6 = np.minimum(np.abs(levels[:, neighbours]).astype(np.int64), 63)
    return (np.minimum(a6, 4 + (a6 & 1)).sum(axis=1), (a6 > 0).sum(axis=1), a6.sum(axis=1))


def trellis_regular(batch):
    """Reverse-scan trellis with the uncoded state, in double precision."""
    geo = batch.geometry
    blocks, index = batch.size, batch.index
    states = 4 if batch.dq else 1
    nodes = states + 1
    uncoded = states

    cost = np.full((nodes, blocks), INF)
    cost[uncoded] = 0.0
    levels = np.zeros((nodes, blocks, geo.count), dtype=np.int16)
    coded = np.zeros((nodes, blocks, geo.num_cgs), dtype=bool)
    left = np.full((nodes, blocks), -1)
    zero_sum = np.zeros(blocks)
    start = None

    for k in range(geo.count - 1, -1, -1):
        cg, pos = k >> 4, k & 15
        if pos == 15:
            start = (cost[:states].copy(), levels[:states].copy(), coded[:states].copy(), left[:states].copy())
            zero_sum[:] = 0.0
        zero_sum += batch.dist_zero[:, k]
        sign = batch.sign[:, k]
        neighbours = geo.neighbours[k]

        best_cost = np.full((nodes, blocks), INF)
        best_src = np.zeros((nodes, blocks), dtype=np.int64)
        best_mag = np.zeros((nodes, blocks), dtype=np.int64)
        best_kind = np.zeros((nodes, blocks), dtype=np.int64)

        def offer(dest, edge_cost, source, mag, kind, valid, targets):
            for d in targets:
                take = valid & (dest == d) & (edge_cost < best_cost[d])
                best_cost[d] = np.where(take, edge_cost, best_cost[d])
                best_src[d] = np.where(take, source, best_src[d])
                best_mag[d] = np.where(take, mag, best_mag[d])
                best_kind[d] = np.where(take, kind, best_kind[d])

        def group_ctx(flags):
            ctx = np.zeros(blocks, dtype=np.int64)
            for n in (geo.cg_right[cg], geo.cg_below[cg]):
                if n >= 0:
                    ctx |= flags[:, n]
            return ctx

        # Edges from coded states: skip, then candidates by magnitude
        for s in range(states):
            if pos == 0 and cg > 0:
                reach = np.isfinite(start[0][s])
                skip = start[0][s] + zero_sum + batch.lam * batch.group_row[index, group_ctx(start[2][s]), 0]
                offer(s, skip, s, 0, EDGE_SKIP, reach, (s,))
            reach = np.isfinite(cost[s])
            if not reach.any():
                continue
            state_set = max(s - 1, 0) if batch.dq else 0
            sums = template(levels[s], neighbours)
            flag = 0.0
            if pos == 0 and cg > 0:
                flag = np.where(left[s] != cg, batch.group_row[index, group_ctx(coded[s]), 1], 0.0)
            (low, low_ok), (high, high_ok) = batch.candidates(k, s >> 1)
            mags = np.stack((np.zeros(blocks, dtype=np.int64), low, high))
            dist = np.where(mags == 0, batch.dist_zero[:, k], batch.distortion(k, mags, int(s > 1)))
            edge = cost[s] + dist + batch.lam * (batch.coef_rate(k, state_set, sums, mags, True) + flag)
            dests = np.array(STATE_NEXT[s])[mags & 1] if batch.dq else np.zeros_like(mags)
            for mag, valid, dest, edge_cost in zip(mags, (reach, low_ok & reach, high_ok & reach), dests, edge):
                offer(dest, edge_cost, s, mag, EDGE_CODED, valid, STATE_NEXT[s] if batch.dq else (0,))

        # Edges from the uncoded state
        reach = np.isfinite(cost[uncoded])
        zero = np.zeros(blocks, dtype=np.int64)
        offer(uncoded, cost[uncoded] + batch.dist_zero[:, k], uncoded, 0, EDGE_UU, reach, (uncoded,))
        (low, low_ok), (high, high_ok) = batch.candidates(k, 0)
        mags = np.stack((low, high))
        rate = batch.last_rate[:, k] + batch.coef_rate(k, 0, (zero, zero, zero), mags, False)
        edge = cost[uncoded] + batch.distortion(k, mags, 0) + batch.lam * rate
        dests = np.array(STATE_NEXT[0])[mags & 1] if batch.dq else np.zeros_like(mags)
        for mag, valid, dest, edge_cost in zip(mags, (low_ok & reach, high_ok & reach), dests, edge):
            offer(dest, edge_cost, uncoded, mag, EDGE_UC, valid, STATE_NEXT[0] if batch.dq else (0,))

        # Survivors
        new_levels = np.empty_like(levels)
        new_coded = np.empty_like(coded)
        new_left = np.empty_like(left)
        for d in range(nodes):
            kind = best_kind[d]
            source = best_src[d]
            from_start = kind == EDGE_SKIP
            lv = levels[source, index]
            cd = coded[source, index]
            lf = left[source, index]
            if from_start.any():
                state = np.minimum(source, states - 1)
                lv = np.where(from_start[:, None], start[1][state, index], lv)
                cd = np.where(from_start[:, None], start[2][state, index], cd)
                lf = np.where(from_start, start[3][state, index], lf)
            lv[:, k] = np.where(from_start, 0, sign * best_mag[d])
            cd[:, cg] = np.where((kind == EDGE_CODED) | (kind == EDGE_UC), True,
                                 np.where(from_start, False, cd[:, cg]))
            new_levels[d] = lv
            new_coded[d] = cd
            new_left[d] = np.where(kind == EDGE_UC, cg, lf)
        cost, levels, coded, left = best_cost, new_levels, new_coded, new_left

    # Lowest cost, lower state first, U last
    final = np.argmin(cost, axis=0)
    out = levels[final, index].astype(np.int64)
    out[final == uncoded] = 0
    return out, cost[final, index], coded[final, index]


def trellis_ts(batch):
    """Forward transform-skip trellis with one coded state, in double precision."""
    geo = batch.geometry
    blocks, index = batch.size, batch.index
    last_cg = geo.num_cgs - 1

    cost = np.zeros(blocks)
    levels = np.zeros((blocks, geo.count), dtype=np.int64)
    coded = np.zeros((blocks, geo.num_cgs), dtype=bool)
    zero_sum = np.zeros(blocks)
    start = None
    inferred = np.zeros(blocks, dtype=bool)

    def group_class(flags, cg):
        nc = np.zeros(blocks, dtype=np.int64)
        for n in (geo.cg_left[cg], geo.cg_above[cg]):
            if n >= 0:
                nc += flags[:, n]
        return nc

    for k in range(geo.count):
        cg, pos = k >> 4, k & 15
        if pos == 0:
            start = (cost.copy(), levels.copy(), coded.copy())
            zero_sum[:] = 0.0
            inferred = np.full(blocks, cg == last_cg) & ~coded[:, :cg].any(axis=1)
        zero_sum += batch.dist_zero[:, k]
        sign = batch.sign[:, k]
        left = levels[:, geo.ts_left[k]] if geo.ts_left[k] >= 0 else np.zeros(blocks, dtype=np.int64)
        above = levels[:, geo.ts_above[k]] if geo.ts_above[k] >= 0 else np.zeros(blocks, dtype=np.int64)
        nl = (left != 0).astype(np.int64) + (above != 0)
        pred = np.maximum(np.abs(left), np.abs(above))
        sign_sum = np.sign(left) + np.sign(above)
        sign_class = np.where(sign_sum == 0, 0, np.where(sign_sum > 0, 1, 2))
        row = batch.ts_row

        best_cost = np.full(blocks, INF)
        best_mag = np.zeros(blocks, dtype=np.int64)
        best_skip = np.zeros(blocks, dtype=bool)

        flag = 0.0
        if pos == 15:
            skip = start[0] + zero_sum + batch.lam * batch.ts_group_row[index, group_class(start[2], cg), 0]
            take = ~inferred & (skip < best_cost)
            best_cost = np.where(take, skip, best_cost)
            best_skip = take
            flag = np.where(inferred, 0.0, batch.ts_group_row[index, group_class(coded, cg), 1])

        zero = np.zeros(blocks, dtype=np.int64)
        options = [(zero, np.ones(blocks, dtype=bool))] + batch.candidates(k, 0)
        for mag, valid in options:
            remap = np.where(mag == pred, 1, np.where(mag < pred, mag + 1, mag))
            rate = row[index, 2 * nl + (mag > 0)]
            rate = rate + np.where(mag > 0, row[index, 6 + 2 * nl + (remap > 1)] +
                                   row[index, 16 + 2 * sign_class + (sign < 0)], 0.0)
            rate = rate + np.where(remap > 1, row[index, 12 + (remap & 1)] + row[index, 14 + (remap > 3)], 0.0)
            rate = rate + np.where((mag > 0) & (remap > 3), rem_len(np.maximum(remap - 4, 0) >> 1, 1), 0.0)
            dist = np.where(mag == 0, batch.dist_zero[:, k], batch.distortion(k, mag, 0))
            edge = cost + dist + batch.lam * (rate + flag)
            take = valid & (edge < best_cost)
            best_cost = np.where(take, edge, best_cost)
            best_mag = np.where(take, mag, best_mag)
            best_skip = best_skip & ~take

        levels[:, k] = sign * best_mag
        coded[:, cg] = True
        if best_skip.any():
            levels = np.where(best_skip[:, None], start[1], levels)
            coded = np.where(best_skip[:, None], start[2], coded)
        cost = best_cost

    return levels, cost, coded


# -----------------------------------------------------------------------------
# Sign-hiding parity fix-up in double precision
# -----------------------------------------------------------------------------
def sdh_fixup(job, coef, level):
    """Apply the cheapest allowed move to every CG that breaks the parity rule.

    A move costs its change of squared error against the unrounded
    reconstruction plus lambda times the change of the moved position's own
    rate in the contexts of the trellis levels, as in the fixed-point
    fix-up but without its quantized terms.
    """
    geo = job.geometry
    coef = np.asarray(coef, dtype=np.float64 if job.joint else np.int64)
    level = np.array(level, dtype=np.int64)
    by_scan = level[geo.raster]
    nonzero = np.flatnonzero(by_scan)
    if len(nonzero) == 0:
        return level
    last = int(nonzero[-1])

    # Rate changes of every position, from the levels before any move
    mag = np.abs(level)
    sum_abs1, num_sig, sum_abs = job.template_sums(mag.reshape(geo.height, geo.width))
    raster = geo.raster
    sig_class = np.minimum((sum_abs1[raster] + 1) >> 1, 3)
    gtx = np.minimum(sum_abs1[raster] - num_sig[raster], 4)
    rice = RICE[np.clip(sum_abs[raster] - 20, 0, 31)]
    with_sig = np.arange(geo.count) != last
    magnitude = mag[raster]

    def rate(value):
        return job.coef_rate8(geo.diag, 0, sig_class, gtx, rice, value, with_sig)

    here = rate(magnitude)
    rate_up = rate(magnitude + 1) - here
    rate_down = rate(np.maximum(magnitude - 1, 0)) - here
    step = job.step[raster]
    error = np.abs(coef[raster]) / step - magnitude
    cost_up = step * step * (1 - 2 * error) + job.lam_trellis * rate_up / 256.0
    cost_down = step * step * (1 + 2 * error) + job.lam_trellis * rate_down / 256.0

    fixed = by_scan.copy()
    for cg in range(geo.num_cgs):
        cg_levels = by_scan[16 * cg:16 * cg + 16]
        where = np.flatnonzero(cg_levels)
        if len(where) == 0:
            continue
        first, end = int(where[0]), int(where[-1])
        total = int(np.sum(np.abs(cg_levels)))
        if end - first <= 3 or (cg_levels[first] < 0) == (total & 1):
            continue

        best = None
        for n in range(16):
            k = 16 * cg + n
            value = int(cg_levels[n])
            moves = []
            if value == 0:
                if first < n < end:
                    moves.append(1)
            else:
                if abs(value) < LEVEL_MAX:
                    moves.append(1)
                if abs(value) >= 2 or first < n < end:
                    moves.append(-1)
                elif n == first:
                    following = first + 1
                    while cg_levels[following] == 0:
                        following += 1
                    if end - following > 3 and (cg_levels[following] < 0) == ((total - 1) & 1):
                        moves.append(-1)
            for move in moves:
                move_cost = cost_up[k] if move > 0 else cost_down[k]
                if best is None or move_cost < best[0]:
                    best = (move_cost, k, move)
        _, k, move = best
        value = int(by_scan[k])
        if value == 0:
            fixed[k] = -1 if coef[raster[k]] < 0 else 1
        else:
            fixed[k] = value + move if value > 0 else value - move

    level[raster] = fixed
    return level


# -----------------------------------------------------------------------------
# Dead-zone quantizer in double precision
# -----------------------------------------------------------------------------
def dz_levels(job, coef, dz_offset=None):
    """Levels (raster order) of the plain dead-zone rule floor(x + dz / 512) on
    real coefficients, with the offset of the job's intra bit after reset."""
    if dz_offset is None:
        dz_offset = DZ_INTRA if job.intra else DZ_INTER
    coef = np.asarray(coef, dtype=np.float64)
    mag = np.minimum(np.floor(np.abs(coef) / job.step + dz_offset / 512.0), LEVEL_MAX)
    return np.where(coef < 0, -1, 1) * mag.astype(np.int64)


# -----------------------------------------------------------------------------
# Levels of the double-precision trellis for any list of jobs
# -----------------------------------------------------------------------------
def float_levels(jobs, coefs, batch_size=64):
    """Levels (raster order) of every job; DZ jobs are not a trellis and are refused."""
    results = [None] * len(jobs)
    groups = {}
    for i, job in enumerate(jobs):
        if job.scalar_method == METHOD_DZ:
            raise ValueError("the dead-zone method is not a trellis")
        key = (job.geometry.width, job.geometry.height, bool(job.ts), bool(job.dq))
        groups.setdefault(key, []).append(i)
    for (_, _, ts, _), members in groups.items():
        for first in range(0, len(members), batch_size):
            chunk = members[first:first + batch_size]
            batch = Batch([jobs[i] for i in chunk], [coefs[i] for i in chunk])
            by_scan, _, _ = trellis_ts(batch) if ts else trellis_regular(batch)
            for row, i in enumerate(chunk):
                level = np.zeros(jobs[i].geometry.count, dtype=np.int64)
                level[jobs[i].geometry.raster] = by_scan[row]
                if jobs[i].sdh:
                    level = sdh_fixup(jobs[i], coefs[i], level)
                results[i] = level
    return results


# -----------------------------------------------------------------------------
# Self-check: the cost of the trellis path against its levels costed again
# -----------------------------------------------------------------------------
def self_check(tables, blocks, seed, per_job=8):
    """Blocks of every shape whose path cost differs from the whole-block cost.

    A path that codes a group flag of 1 for a CG of zeros is charged by the
    accountant's rule as uncoded, so such blocks are counted and left out.
    With a joint image every third group of blocks is a joint job of a
    random mode and sign, fed its unrounded joint coefficients.
    """
    rng = np.random.default_rng(seed)
    checked = differ = left_out = joint_checked = 0
    for index in range(0, blocks, per_job):
        ts = (index // per_job) % 4 == 3
        log2w = int(rng.integers(2, 6 if ts else 7))
        log2h = int(rng.integers(2, 6 if ts else 7))
        method = int(rng.choice([METHOD_RDOQ, METHOD_DQ]))
        qp = int(rng.integers(-6 * (tables.bit_depth - 8), 64))
        comp = int(rng.integers(0, 3)) if max(log2w, log2h) < 6 else 0
        scaling_id = int(rng.choice([31, int(rng.integers(0, NUM_LISTS))]))
        joint = csign = 0
        if tables.joint and (index // per_job) % 3 == 2:
            log2w, log2h = min(log2w, 5), min(log2h, 5)
            joint = int(rng.integers(1, 4))
            csign = int(rng.integers(0, 2))
            comp = 2 if joint == JOINT_MODE3 else 1
        job = Job(tables, log2w, log2h, comp, qp, int(ts), scaling_id, method, joint)
        geo = job.geometry
        count = min(per_job, blocks - index)
        coefs = []
        for _ in range(count):
            scale = float(np.median(job.step)) * 2.0 ** rng.uniform(-1, 4)
            if joint:
                cb, cr = (np.clip(np.round(rng.laplace(0, scale, geo.count)), -32768, 32767)
                          for _ in range(2))
                coefs.append(JointBlock(joint, csign, cb, cr).real)
            else:
                coefs.append(np.clip(np.round(rng.laplace(0, scale, geo.count)), -32768, 32767).astype(np.int64))
        by_scan, cost, coded = (trellis_ts if ts else trellis_regular)(Batch([job] * count, coefs))
        for row in range(count):
            level = np.zeros(geo.count, dtype=np.int64)
            level[geo.raster] = by_scan[row]
            nonzero = np.abs(by_scan[row]).reshape(geo.num_cgs, 16).any(axis=1)
            if (coded[row] & ~nonzero).any():
                left_out += 1
                continue
            checked += 1
            joint_checked += joint != 0
            again = job.evaluate_unrounded(coefs[row], level)
            if abs(again - cost[row]) > 1e-9 * max(abs(again), 1.0):
                differ += 1
                print(f"self-check {4 << (log2w - 2)}x{4 << (log2h - 2)} ts {int(ts)} method {method} "
                      f"qp {qp} list {scaling_id} joint {joint}: path {cost[row]:.9g}, levels {again:.9g}")
    return checked, differ, left_out, joint_checked


def main():
    import argparse
    parser = argparse.ArgumentParser(description="Self-check of the double-precision trellis")
    parser.add_argument("image", help="table image, hex words")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    tables = TableSet.from_file(args.image)
    checked, differ, left_out, joint_checked = self_check(tables, args.blocks, args.seed)
    joint_note = f", {joint_checked} of them joint" if tables.joint else ""
    print(f"trellis self-check, {tables.bit_depth} bits: {checked - differ} of {checked} path costs "
          f"equal to their levels costed again{joint_note}, {left_out} blocks with a coded CG of "
          f"zeros left out")
    if tables.joint and not joint_checked:
        print("trellis self-check: FAIL, a joint image gave no joint block")
        return 1
    return 0 if checked and not differ else 1


if __name__ == "__main__":
    raise SystemExit(main())
