#!/usr/bin/env python3
# =============================================================================
# dtq_model_dump.py : dump of random blocks quantized by the C model
# =============================================================================

import argparse
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dtq_float_trellis as ft  # noqa: E402

# Table sets of the dump: flat 10-bit, flat 8-bit, 10-bit scaling lists
IMAGES = {
    1: "dv/tests/cases/table_image_b10.hex",
    3: "dv/tests/cases/table_image_b8.hex",
    2: "dv/tests/cases/table_image_b10_lists.hex",
}

# Joint images, loaded only when the dump has joint blocks
JOINT_IMAGES = {
    4: "dv/tests/cases/table_image_b10_joint.hex",
    5: "dv/tests/cases/table_image_b10_joint_p6.hex",
    6: "dv/tests/cases/table_image_b8_joint.hex",
}


class Desc(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("tag", "log2w", "log2h", "comp", "qp", "intra", "ts", "scaling_id", "method",
                 "joint", "csign")]


class Result(ctypes.Structure):
    _fields_ = [("status", ctypes.c_int), ("tag", ctypes.c_int), ("nonzero", ctypes.c_int),
                ("last_x", ctypes.c_int), ("last_y", ctypes.c_int), ("any_nonzero", ctypes.c_int),
                ("distortion", ctypes.c_uint64), ("rate", ctypes.c_uint32),
                ("cost", ctypes.c_uint64), ("lambda_", ctypes.c_uint64),
                ("joint", ctypes.c_int), ("sat", ctypes.c_int), ("orth", ctypes.c_uint64),
                ("metric", ctypes.c_uint32 * 8), ("energy", ctypes.c_uint64),
                ("qsum", ctypes.c_int64), ("psum", ctypes.c_int64)]


def load_model(path, root, images):
    lib = ctypes.CDLL(path)
    lib.dtq_ref_reset()
    tables = {}
    for set_id, name in images.items():
        words = ft.read_hex_image(os.path.join(root, name))
        # The model's LOAD checks the header's set id, so it is rewritten to the dump's
        words[1] = (words[1] & ~0xF00) | (set_id << 8)
        image = (ctypes.c_uint32 * len(words))(*words)
        if lib.dtq_ref_load_image(set_id, image, len(words)) != 0:
            raise SystemExit(f"the model refused {name}")
        tables[set_id] = ft.TableSet(words)
    return lib, tables


# -----------------------------------------------------------------------------
# Random jobs and coefficients
# -----------------------------------------------------------------------------
def random_job(rng):
    """Descriptor fields spread over every size, component, QP and method."""
    ts = int(rng.random() < 0.125)
    comp = int(rng.choice(3, p=[0.6, 0.2, 0.2]))
    largest = 5 if (ts or comp) else 6
    log2w = int(rng.integers(2, largest + 1))
    log2h = int(rng.integers(2, largest + 1))
    lists = not ts and rng.random() < 0.3
    set_id = 2 if lists else int(rng.choice([1, 3]))
    scaling_id = int(rng.integers(0, 28)) if lists else 31
    low_qp = -12 if set_id != 3 else 0
    qp = int(rng.integers(low_qp, 64))
    return dict(set_id=set_id, log2w=log2w, log2h=log2h, comp=comp, qp=qp,
                intra=int(rng.integers(0, 2)), ts=ts, scaling_id=scaling_id,
                method=int(rng.integers(0, 4)))


def corner_jobs():
    """Jobs at the corners of the specification, ahead of the random ones."""
    jobs = []
    base = dict(set_id=1, comp=0, intra=1, ts=0, scaling_id=31)
    for method in (1, 2, 3):
        jobs.append((dict(base, log2w=6, log2h=6, qp=-12, method=method), True))
        jobs.append((dict(base, log2w=2, log2h=2, qp=63, method=method), True))
        jobs.append((dict(base, log2w=5, log2h=5, comp=1, qp=-12, method=method), False))
        jobs.append((dict(base, log2w=5, log2h=4, comp=2, qp=63, intra=0, method=method), False))
    for log2w, log2h in ((2, 4), (5, 3), (2, 3), (4, 3), (5, 6)):
        jobs.append((dict(base, log2w=log2w, log2h=log2h, qp=32, method=3), False))
    for log2w in range(2, 6):
        for log2h in range(2, 6):
            jobs.append((dict(base, log2w=log2w, log2h=log2h, qp=27, ts=1, method=1 + (log2w + log2h) % 3), False))
    jobs.append((dict(base, set_id=2, log2w=6, log2h=6, qp=30, scaling_id=26, method=3), False))
    jobs.append((dict(base, set_id=2, log2w=5, log2h=5, comp=1, qp=35, scaling_id=21, method=2), False))
    jobs.append((dict(base, set_id=3, log2w=4, log2h=4, qp=0, method=1), False))
    return jobs


def random_joint_job(rng, index):
    """Joint descriptor: mode, sign, method and transform skip in turn by the
    block's index (every fourth round transform skip), intra, or inter in mode 2."""
    joint = 1 + index % 3
    csign = (index // 3) % 2
    method = (index // 6) % 4
    ts = int((index // 24) % 4 == 3)
    return dict(set_id=int(rng.choice(list(JOINT_IMAGES))), log2w=int(rng.integers(2, 6)),
                log2h=int(rng.integers(2, 6)), comp=2 if joint == 3 else 1, qp=None,
                intra=1 if joint != 2 else int(rng.integers(0, 2)), ts=ts, scaling_id=31,
                method=method, joint=joint, csign=csign)


def random_block(rng, job, full_scale=False):
    """Laplacian coefficients around a few steps, falling off with frequency."""
    geo = job.geometry
    ys, xs = np.divmod(np.arange(geo.count), geo.width)
    step = float(np.median(job.step)) * (2.0 if job.dq else 1.0)
    kind = rng.random()
    if full_scale or kind < 0.03:
        return np.where(rng.random(geo.count) < 0.5, 32767, -32768)
    decay = rng.uniform(0.0, 4.0)
    scale = step * 2.0 ** rng.uniform(-1.5, 4.0) * 2.0 ** (-decay * (xs + ys) / (geo.width + geo.height))
    coef = rng.laplace(0.0, 1.0, geo.count) * scale
    if kind < 0.15:
        coef *= rng.random(geo.count) < rng.uniform(0.01, 0.1)
    return np.clip(np.round(coef), -32768, 32767).astype(np.int64)


def main():
    parser = argparse.ArgumentParser(description="Dump of random blocks quantized by the C model")
    parser.add_argument("--lib", required=True, help="shared library of the C model")
    parser.add_argument("--blocks", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--joint-blocks", type=int, default=0,
                        help="joint Cb-Cr blocks after the ordinary ones (default 0)")
    parser.add_argument("--root", default=".", help="repository root, where the images are")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    images = {**IMAGES, **JOINT_IMAGES} if args.joint_blocks else IMAGES
    lib, tables = load_model(args.lib, args.root, images)
    corners = corner_jobs()
    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# levels of the C reference model, seed {args.seed}, {args.blocks} blocks, "
                  f"the first {min(len(corners), args.blocks)} at fixed corners\n")
        if args.joint_blocks:
            out.write(f"# then {args.joint_blocks} joint blocks\n")
        for set_id, name in images.items():
            out.write(f"image {set_id} {name}\n")
        for index in range(args.blocks + args.joint_blocks):
            seed = args.seed * 1000003 + index
            rng = np.random.default_rng(seed)
            if index >= args.blocks:
                fields, full_scale = random_joint_job(rng, index - args.blocks), rng.random() < 0.03
                low_qp = -6 * (tables[fields["set_id"]].bit_depth - 8)
                fields["qp"] = int(rng.integers(low_qp, 64))
            elif index < len(corners):
                fields, full_scale = corners[index]
            else:
                fields, full_scale = random_job(rng), False
            joint = fields.get("joint", 0)
            job = ft.Job(tables[fields["set_id"]], fields["log2w"], fields["log2h"], fields["comp"],
                         fields["qp"], fields["ts"], fields["scaling_id"], fields["method"], joint,
                         fields["intra"])
            coef = random_block(rng, job, full_scale)
            count = job.geometry.count
            desc = Desc(index & 0xFF, fields["log2w"], fields["log2h"], fields["comp"], fields["qp"],
                        fields["intra"], fields["ts"], fields["scaling_id"], fields["method"], joint,
                        fields.get("csign", 0))
            levels = (ctypes.c_int16 * count)()
            recon = (ctypes.c_int16 * count)()
            result = Result()
            if joint:
                # Cr near s x Cb (mode 2) or s x Cb / 2 (mode 1); Cb near s x Cr / 2 (mode 3)
                sign = -1 if fields["csign"] else 1
                spread = rng.uniform(0.0, 1.0)
                other = random_block(rng, job, full_scale)
                if joint == 3:
                    mixed = np.clip(np.round(sign * coef / 2 + spread * other), -32768, 32767)
                    coef, other = mixed.astype(np.int64), coef
                else:
                    factor = 1.0 if joint == 2 else 0.5
                    other = np.clip(np.round(sign * factor * coef + spread * other), -32768, 32767)
                cr = other.astype(np.int64)
                lib.dtq_ref_joint_job(fields["set_id"], ctypes.byref(desc),
                                      (ctypes.c_int16 * count)(*coef), (ctypes.c_int16 * count)(*cr),
                                      levels, recon, ctypes.byref(result))
            else:
                lib.dtq_ref_job(fields["set_id"], ctypes.byref(desc), (ctypes.c_int16 * count)(*coef),
                                levels, recon, ctypes.byref(result))
            out.write(f"job {index & 0xFF} {fields['set_id']} {fields['log2w']} {fields['log2h']} "
                      f"{fields['comp']} {fields['qp']} {fields['intra']} {fields['ts']} "
                      f"{fields['scaling_id']} {fields['method']} {seed}\n")
            if joint:
                out.write(f"joint {joint} {fields['csign']} {result.sat}\n")
            out.write("coef " + " ".join(str(int(v)) for v in coef) + "\n")
            if joint:
                out.write("cr " + " ".join(str(int(v)) for v in cr) + "\n")
            out.write("level " + " ".join(str(v) for v in levels) + "\n")
            out.write(f"metric {result.status} {result.distortion} {result.rate} {result.cost}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
