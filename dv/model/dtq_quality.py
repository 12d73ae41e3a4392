#!/usr/bin/env python3
# =============================================================================
# dtq_quality.py : quality target on a dump of quantized blocks
# =============================================================================

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dtq_float_trellis as ft  # noqa: E402

COMPONENTS = ("Y", "Cb", "Cr")
METHODS = ("DZ", "RDOQ", "SDH", "DQ")
TOLERANCE = 0.001
BATCH = 64
JOB_FIELDS = ("tag", "set_id", "log2w", "log2h", "comp", "qp", "intra", "ts", "scaling_id",
              "method", "seed")

# A joint job adds two records to the ordinary ones, which keep their order:
#   job   the eleven fields of JOB_FIELDS, as for any job
#   joint MODE CSIGN SAT, right after the job line: the descriptor's joint mode
#         (1 to 3) and CSign bit, and the metric record's saturation flag
#   coef  the Cb block of the coded region, raster order
#   cr    the Cr block of the coded region, raster order, right after coef
#   level the joint levels as emitted
#   metric status, D, R and J as for any job
# A dump without joint lines is read as before.
JOINT_FIELDS = ("joint", "csign", "sat")


class DumpError(Exception):
    pass


# -----------------------------------------------------------------------------
# Dump parser
# -----------------------------------------------------------------------------
def integers(tokens, number):
    try:
        return [int(token) for token in tokens]
    except ValueError as error:
        raise DumpError(f"line {number}: not a decimal integer") from error


def parse_dump(path):
    """Image paths by set id and one record per job, in dump order."""
    images = {}
    records = []
    record = None
    with open(path, encoding="ascii", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            kind = tokens[0]
            if kind == "image":
                if len(tokens) != 3:
                    raise DumpError(f"line {number}: image needs a set id and a path")
                if records or record:
                    raise DumpError(f"line {number}: image line after the first job")
                set_id = integers(tokens[1:2], number)[0]
                if set_id in images and images[set_id] != tokens[2]:
                    raise DumpError(f"line {number}: set {set_id} named twice")
                images[set_id] = tokens[2]
            elif kind == "job":
                if record is not None:
                    raise DumpError(f"line {number}: job before the metric of the previous job")
                if len(tokens) != 1 + len(JOB_FIELDS):
                    raise DumpError(f"line {number}: job needs {len(JOB_FIELDS)} fields")
                record = dict(zip(JOB_FIELDS, integers(tokens[1:], number)))
                record["line"] = number
            elif kind == "joint":
                if record is None or "joint" in record or "coef" in record:
                    raise DumpError(f"line {number}: joint out of order")
                if len(tokens) != 1 + len(JOINT_FIELDS):
                    raise DumpError(f"line {number}: joint needs {len(JOINT_FIELDS)} fields")
                record.update(zip(JOINT_FIELDS, integers(tokens[1:], number)))
                if record["joint"] not in (1, 2, 3) or record["csign"] not in (0, 1) or \
                        record["sat"] not in (0, 1):
                    raise DumpError(f"line {number}: joint mode, sign or flag out of range")
            elif kind == "cr":
                if record is None or "joint" not in record or "coef" not in record or \
                        "cr" in record or "level" in record:
                    raise DumpError(f"line {number}: cr out of order or on an ordinary job")
                record["cr"] = integers(tokens[1:], number)
            elif kind in ("coef", "level"):
                if record is None or kind in record or (kind == "coef" and "level" in record):
                    raise DumpError(f"line {number}: {kind} out of order")
                if kind == "level" and "joint" in record and "coef" in record and "cr" not in record:
                    raise DumpError(f"line {number}: joint job without its cr line")
                record[kind] = integers(tokens[1:], number)
            elif kind == "metric":
                if record is None or len(tokens) != 5:
                    raise DumpError(f"line {number}: metric out of order or not 4 fields")
                record["status"], record["D"], record["R"], record["J"] = integers(tokens[1:], number)
                records.append(record)
                record = None
            else:
                raise DumpError(f"line {number}: unknown record '{kind}'")
    if record is not None:
        raise DumpError(f"job of line {record['line']} has no metric line")
    return images, records


def load_images(images, dump_path):
    """TableSet by set id; a path is taken as given, else beside the dump."""
    tables = {}
    for set_id, name in images.items():
        candidates = [name, os.path.join(os.path.dirname(os.path.abspath(dump_path)), name)]
        found = next((path for path in candidates if os.path.isfile(path)), None)
        if found is None:
            raise DumpError(f"image of set {set_id} not found: {name}")
        try:
            tables[set_id] = ft.TableSet.from_file(found)
        except ValueError as error:
            raise DumpError(f"image of set {set_id} ({name}): {error}") from error
    return tables


def make_job(tables, record):
    if record["set_id"] not in tables:
        raise DumpError(f"line {record['line']}: set {record['set_id']} has no image line")
    try:
        job = ft.Job(tables[record["set_id"]], record["log2w"], record["log2h"], record["comp"],
                     record["qp"], record["ts"], record["scaling_id"], record["method"],
                     record.get("joint", 0), record["intra"])
    except ValueError as error:
        raise DumpError(f"line {record['line']}: job with status 0 is illegal ({error})") from error
    count = job.geometry.count
    for kind in ("coef", "cr", "level") if job.joint else ("coef", "level"):
        values = record.get(kind)
        if values is None or len(values) != count:
            raise DumpError(f"line {record['line']}: {kind} needs {count} values")
        if min(values) < -32768 or max(values) > 32767:
            raise DumpError(f"line {record['line']}: {kind} outside 16 bits")
    return job


# -----------------------------------------------------------------------------
# Worker: the double-precision trellis and both costs for a batch of blocks
# -----------------------------------------------------------------------------
WORKER_TABLES = {}


def worker_init(tables):
    WORKER_TABLES.update(tables)


def measure(batch):
    """Both J of every block. A joint block is costed on its unrounded joint
    coefficients with the weight on the error and without the orthogonal total
    (on both sides), and its reported D is recomputed from the stored
    coefficients, their remainders and the reconstruction. A DZ block is
    compared with the dead-zone rule in double precision."""
    jobs = [make_job(WORKER_TABLES, record) for record in batch]
    blocks = [ft.JointBlock(record["joint"], record["csign"], record["coef"], record["cr"])
              if job.joint else None for job, record in zip(jobs, batch)]
    coefs = [block.real if block else np.array(record["coef"], dtype=np.int64)
             for block, record in zip(blocks, batch)]
    trellis = [i for i, job in enumerate(jobs) if job.scalar_method != ft.METHOD_DZ]
    levels = [ft.dz_levels(job, coef) for job, coef in zip(jobs, coefs)]
    for i, level in zip(trellis, ft.float_levels([jobs[i] for i in trellis],
                                                 [coefs[i] for i in trellis])):
        levels[i] = level
    results = []
    for job, coef, block, record, float_level in zip(jobs, coefs, blocks, batch, levels):
        level = np.array(record["level"], dtype=np.int64)
        dist, rate8, j_given = job.evaluate(coef, level)
        _, _, j_float = job.evaluate(coef, float_level)
        if block:
            dist = job.joint_distortion(block, level)
            recon, _ = job.reconstruct(level)
            error = block.true_error4(recon) // 4
            exact = dist <= error if block.sat else dist == error
        recomputed = (dist, rate8, job.metric(dist, rate8))
        metric_ok = recomputed == (record["D"], record["R"], record["J"])
        if block:
            metric_ok = metric_ok and exact and block.sat == record["sat"]
            recomputed += (block.sat,)
        results.append((j_given, j_float, metric_ok, recomputed))
    return results


def batches(tables, records):
    """Blocks grouped by region shape and trellis kind, at most BATCH per batch."""
    groups = {}
    for record in records:
        job = make_job(tables, record)
        key = (job.geometry.width, job.geometry.height, job.ts, job.dq, job.joint != 0)
        groups.setdefault(key, []).append(record)
    for members in groups.values():
        for first in range(0, len(members), BATCH):
            yield members[first:first + BATCH]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def describe(record, bit_depth):
    width = 4 << (record["log2w"] - 2)
    height = 4 << (record["log2h"] - 2)
    joint = (f" joint {record['joint']} csign {record['csign']} sat {record['sat']}"
             if "joint" in record else "")
    return (f"tag {record['tag']} seed {record['seed']} line {record['line']} {width}x{height} "
            f"{COMPONENTS[record['comp']]} {METHODS[record['method']]} qp {record['qp']} "
            f"bits {bit_depth} ts {record['ts']} list {record['scaling_id']}{joint}")


def run_joint_share(args, records, tables):
    """Share of joint blocks within the tolerance, every method, with every miss.
    A trellis method passes at most TOLERANCE above the double-precision
    trellis; a DZ block, whose reference is a rule and no optimum, passes
    within TOLERANCE of it on either side."""
    checked = [r for r in records if r["status"] == 0 and "joint" in r]
    skipped = len(records) - len(checked)
    if not checked:
        raise DumpError("the dump holds no joint block with status 0")
    work = list(batches(tables, checked))
    if args.jobs > 1:
        with ProcessPoolExecutor(max_workers=args.jobs, initializer=worker_init,
                                 initargs=(tables,)) as pool:
            answers = list(pool.map(measure, work))
    else:
        worker_init(tables)
        answers = [measure(batch) for batch in work]

    label = f" ({args.label})" if args.label else ""
    passed = misses = metric_bad = clear = clear_passed = 0
    by_kind = {}
    for batch, answer in zip(work, answers):
        for record, (j_given, j_float, metric_ok, recomputed) in zip(batch, answer):
            bits = tables[record["set_id"]].bit_depth
            if record["method"] == ft.METHOD_DZ:
                ok = abs(j_given - j_float) <= TOLERANCE * j_float
            else:
                ok = j_given <= j_float * (1.0 + TOLERANCE)
            kind = f"mode {record['joint']} {METHODS[record['method']]}" + (" TS" if record["ts"] else "")
            tally = by_kind.setdefault(kind, [0, 0])
            tally[0] += 1
            tally[1] += ok
            passed += ok
            clear += not record["sat"]
            clear_passed += ok and not record["sat"]
            if not ok:
                misses += 1
                gap = (j_given - j_float) / j_float if j_float > 0 else float("inf")
                print(f"miss {describe(record, bits)} J {j_given:.9g} J_float {j_float:.9g} "
                      f"gap {100.0 * gap:+.4f}%")
            if not metric_ok:
                metric_bad += 1
                if metric_bad <= args.show_metric:
                    print(f"note metric {describe(record, bits)} reported D {record['D']} R {record['R']} "
                          f"J {record['J']}, recomputed D {recomputed[0]} R {recomputed[1]} "
                          f"J {recomputed[2]} sat {recomputed[3]}")
    for kind in sorted(by_kind):
        count, good = by_kind[kind]
        print(f"joint share{label} {kind}: {good} of {count} blocks within {100 * TOLERANCE:g}%")
    print(f"joint share{label}: skipped {skipped} ordinary jobs or jobs with a status other than 0")
    print(f"joint share{label}: metric D, R, J or sat differs from the recomputation on "
          f"{metric_bad} of {len(checked)} blocks")
    if clear:
        print(f"joint share{label}: {clear_passed} of {clear} blocks without sat within "
              f"{100 * TOLERANCE:g}% ({100.0 * clear_passed / clear:.2f}%), "
              f"{len(checked) - clear} blocks with sat")
    if args.require_metric and metric_bad:
        print(f"joint share{label}: FAIL, metric fields differ from the recomputation")
        return 1
    print(f"joint share{label}: {passed} of {len(checked)} joint blocks within "
          f"{100 * TOLERANCE:g}% of the double-precision J ({100.0 * passed / len(checked):.2f}%), "
          f"{misses} misses")
    return 0


def run(args):
    images, records = parse_dump(args.dump)
    if not records:
        raise DumpError("the dump holds no job")
    tables = load_images(images, args.dump)
    if args.joint_share:
        return run_joint_share(args, records, tables)

    skipped_status = [r for r in records if r["status"] != 0]
    skipped_dz = [r for r in records if r["status"] == 0 and r["method"] == ft.METHOD_DZ]
    checked = [r for r in records if r["status"] == 0 and r["method"] != ft.METHOD_DZ]
    if not checked:
        raise DumpError("the dump holds no block of the quality target")
    for record in skipped_dz:
        make_job(tables, record)

    work = list(batches(tables, checked))
    if args.jobs > 1:
        with ProcessPoolExecutor(max_workers=args.jobs, initializer=worker_init,
                                 initargs=(tables,)) as pool:
            answers = list(pool.map(measure, work))
    else:
        worker_init(tables)
        answers = [measure(batch) for batch in work]

    label = f" ({args.label})" if args.label else ""
    passed = 0
    joint_total = 0
    joint_passed = 0
    metric_bad = 0
    by_method = {}
    for batch, answer in zip(work, answers):
        for record, (j_given, j_float, metric_ok, recomputed) in zip(batch, answer):
            bits = tables[record["set_id"]].bit_depth
            ok = j_given <= j_float * (1.0 + TOLERANCE)
            kind = METHODS[record["method"]] + (" TS" if record["ts"] else "")
            if "joint" in record:
                joint_total += 1
                joint_passed += ok
                kind += f" joint {record['joint']}"
            else:
                passed += ok
            tally = by_method.setdefault(kind, [0, 0])
            tally[0] += 1
            tally[1] += ok
            if not ok:
                gap = (j_given - j_float) / j_float if j_float > 0 else float("inf")
                print(f"miss {describe(record, bits)} J {j_given:.6g} J_float {j_float:.6g} "
                      f"gap {100.0 * gap:+.4f}%")
            if not metric_ok:
                metric_bad += 1
                if metric_bad <= args.show_metric:
                    sat = f" sat {recomputed[3]}" if len(recomputed) > 3 else ""
                    print(f"note metric {describe(record, bits)} reported D {record['D']} R {record['R']} "
                          f"J {record['J']}, recomputed D {recomputed[0]} R {recomputed[1]} J {recomputed[2]}"
                          f"{sat}")

    # Joint blocks are reported apart and stay out of the target's fraction
    total = len(checked) - joint_total
    if total == 0:
        raise DumpError("the dump holds no ordinary block of the quality target")
    fraction = passed / total
    for kind in sorted(by_method):
        count, good = by_method[kind]
        print(f"quality{label} {kind}: {good} of {count} blocks within {100 * TOLERANCE:g}%")
    print(f"quality{label}: skipped {len(skipped_dz)} DZ blocks and {len(skipped_status)} jobs "
          f"with a status other than 0")
    if joint_total:
        print(f"quality{label} joint share: {joint_passed} of {joint_total} joint blocks within "
              f"{100 * TOLERANCE:g}% of the double-precision J "
              f"({100.0 * joint_passed / joint_total:.2f}%), reported apart, not in the target")
    print(f"quality{label}: metric D, R or J differs from the recomputation on {metric_bad} of "
          f"{total + joint_total} blocks")
    verdict = "PASS" if fraction >= args.min_pass else "FAIL"
    print(f"quality{label}: {passed} of {total} blocks within {100 * TOLERANCE:g}% of the "
          f"double-precision J ({100.0 * fraction:.2f}%), minimum {100.0 * args.min_pass:.2f}%: {verdict}")
    if verdict == "FAIL":
        return 1
    if args.require_metric and metric_bad:
        print(f"quality{label}: FAIL, metric fields differ from the recomputation")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description="Quality target on a dump of quantized blocks")
    parser.add_argument("dump", help="dump file written by the testbench or the model driver")
    parser.add_argument("--min-pass", type=float, default=0.99,
                        help="smallest passing fraction of blocks (default 0.99)")
    parser.add_argument("--jobs", type=int, default=1, help="worker processes (at most 4)")
    parser.add_argument("--label", default="", help="name of the level source in the summary")
    parser.add_argument("--show-metric", type=int, default=10,
                        help="metric differences printed (all are counted)")
    parser.add_argument("--require-metric", action="store_true",
                        help="also fail when a reported D, R or J differs from the recomputation")
    parser.add_argument("--joint-share", action="store_true",
                        help="joint blocks only, DZ included; report the share and every miss, "
                             "no minimum")
    args = parser.parse_args()
    if not 1 <= args.jobs <= 4:
        parser.error("--jobs must be 1 to 4")
    if not 0.0 < args.min_pass <= 1.0:
        parser.error("--min-pass must be in (0, 1]")
    try:
        return run(args)
    except (DumpError, OSError) as error:
        print(f"quality: FAIL, the check cannot run: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
