#!/usr/bin/env python3
# =============================================================================
# cov_report.py : per-module coverage table and cover-point verdict
# =============================================================================
import argparse
import collections
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BRANCH_LINE_KINDS = ("case", "elsif")
PLAN = "doc/verification.rst"


def parse_key(text):
    fields = {}
    for part in text.split("\x01")[1:]:
        name, sep, value = part.partition("\x02")
        if not sep:
            raise ValueError(part)
        fields[name] = value
    return fields


def read_points(path, problems):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            try:
                if not match:
                    raise ValueError(line)
                points.append((parse_key(match.group(1)), int(match.group(2))))
            except ValueError:
                problems.append(f"{path}:{number}: unparsed line")
    return points


def line_set(spec):
    lines = set()
    for item in spec.split(","):
        if not item:
            continue
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


RULE = re.compile(r'(\S+)\s+"((?:[^"\\]|\\.)*)"\s+"((?:[^"\\]|\\.)*)"\s+(\S.*)')


def anchor_range(path, start, end):
    """Line range of one exclusion, or a reason why it does not resolve."""
    if not os.path.exists(path):
        return None, f"{path} does not exist"
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read().splitlines()
    firsts = [n for n, line in enumerate(text, 1) if re.search(start, line)]
    if len(firsts) != 1:
        return None, f"start pattern {start!r} matches {len(firsts)} lines of {path}"
    last = next((n for n, line in enumerate(text, 1)
                 if n > firsts[0] and re.search(end, line)), None)
    if last is None:
        return None, f"end pattern {end!r} matches no line after {path}:{firsts[0]}"
    return (firsts[0], last), None


def read_exclusions(path, problems):
    lines, covers, known = [], {}, {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if words[0] in ("cover", "known"):
                if len(words) < 3:
                    problems.append(f"{path}:{number}: exclusion without a reason")
                elif words[0] == "cover":
                    covers[words[1].upper()] = words[2]
                else:
                    known[words[1]] = words[2]
                continue
            match = RULE.fullmatch(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed exclusion (file, two quoted "
                                "patterns and a reason expected)")
                continue
            try:
                span, error = anchor_range(match.group(1), match.group(2), match.group(3))
            except re.error as fault:
                span, error = None, f"bad pattern ({fault})"
            if error:
                problems.append(f"{path}:{number}: exclusion does not resolve, {error}")
                continue
            lines.append({"file": match.group(1), "first": span[0], "last": span[1],
                          "start": match.group(2), "reason": match.group(4),
                          "lines": 0, "branches": 0})
    return lines, covers, known


def plan_cover_points():
    ids = []
    if os.path.exists(PLAN):
        with open(PLAN, encoding="utf-8") as handle:
            for raw in handle:
                match = re.match(r"\s+\* - (C\d+)\s*$", raw)
                if match:
                    ids.append(match.group(1))
    return list(dict.fromkeys(ids))


def cover_id(name):
    match = re.match(r"(?:cg_)?c(\d\d)_", name)
    return f"C{int(match.group(1))}" if match else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", required=True)
    parser.add_argument("--dat-dir", required=True)
    parser.add_argument("--expect", nargs="*", default=[])
    args = parser.parse_args()
    problems = []

    # Inputs
    for name in args.expect:
        path = os.path.join(args.dat_dir, name)
        if not os.path.exists(path) or os.path.getsize(path) == 0:
            problems.append(f"missing coverage file {path}")
    if not os.path.exists(args.merged):
        problems.append(f"missing merged file {args.merged}")
        points = []
    else:
        points = read_points(args.merged, problems)
    exclusions, cover_waivers, known = read_exclusions(args.exclusions, problems)

    # Code points of rtl/, instances folded together
    code = collections.defaultdict(int)
    spans = {}
    design_covers = collections.defaultdict(int)
    plan_props = collections.defaultdict(int)
    plan_bins = collections.defaultdict(dict)
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        comment = fields.get("o", "")
        if path == args.cover_file and kind == "user":
            plan_props[comment] += count
        elif path == args.cover_file and kind == "covergroup":
            group = fields.get("page", "").split("/", 1)[-1]
            plan_bins[group][fields.get("h", "")] = plan_bins[group].get(fields.get("h", ""), 0) + count
        elif path.startswith("rtl/") and kind == "user":
            design_covers[(path, comment)] += count
        elif path.startswith("rtl/") and kind in ("line", "branch"):
            key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, comment)
            code[key] += count
            spans[key] = line_set(fields.get("S", ""))

    # Exclusions
    kept = {}
    for key, count in code.items():
        path, line = key[0], key[1]
        rule = next((e for e in exclusions
                     if e["file"] == path and e["first"] <= line <= e["last"]), None)
        if rule:
            rule["branches"] += is_branch(key)
            continue
        kept[key] = count
    for rule in exclusions:
        listed = set()
        for key in code:
            if key[0] == rule["file"]:
                listed |= {n for n in spans[key] if rule["first"] <= n <= rule["last"]}
        rule["lines"] = len(listed)
        if not listed and rule["branches"] == 0:
            problems.append(f"exclusion {rule['file']} {rule['first']}-{rule['last']} "
                            "matches no coverage point")

    # Lines: a line is hit when every point that lists it was hit
    line_hit = {}
    for key, count in kept.items():
        for number in spans[key]:
            if any(e["file"] == key[0] and e["first"] <= number <= e["last"] for e in exclusions):
                continue
            where = (key[0], number)
            line_hit[where] = line_hit.get(where, True) and count > 0

    # Per-module table
    modules = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(list)
    for (path, number), hit in line_hit.items():
        row = modules[path]
        row[0] += hit
        row[1] += 1
        if not hit:
            holes[path].append(number)
    branch_holes = collections.defaultdict(list)
    for key, count in kept.items():
        if is_branch(key):
            modules[key[0]][2] += count > 0
            modules[key[0]][3] += 1
            if count == 0:
                branch_holes[key[0]].append(f"{key[1]}:{key[4]}")

    print("Line and branch coverage of rtl/ (instances folded per module)")
    print(f"{'module':<24} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for path in sorted(modules):
        row = modules[path]
        total = [a + b for a, b in zip(total, row)]
        name = os.path.splitext(os.path.basename(path))[0]
        print(f"{name:<24} {row[0]:>6}/{row[1]:<6} {pct(row[0], row[1]):>6} "
              f"{row[2]:>6}/{row[3]:<6} {pct(row[2], row[3]):>6}")
    print(f"{'total':<24} {total[0]:>6}/{total[1]:<6} {pct(total[0], total[1]):>6} "
          f"{total[2]:>6}/{total[3]:<6} {pct(total[2], total[3]):>6}")

    print(f"\nExclusions ({args.exclusions})")
    for rule in exclusions:
        print(f"  {rule['file']} {rule['first']}-{rule['last']} ({rule['start']}): "
              f"{rule['lines']} lines, {rule['branches']} branches excluded")
    print(f"  total: {sum(r['lines'] for r in exclusions)} lines, "
          f"{sum(r['branches'] for r in exclusions)} branches excluded")

    print("\nHoles (lines and branch points never hit)")
    for path in sorted(set(holes) | set(branch_holes)):
        print(f"  {path}: lines {ranges(sorted(holes[path])) or '-'}; "
              f"branches {' '.join(branch_holes[path]) or '-'}")

    # Cover points of the test plan
    print("\nTest plan cover points")
    names = collections.defaultdict(list)
    misses = collections.defaultdict(list)
    for name, count in sorted(plan_props.items()):
        print(f"  {cover_id(name) or '?':<4} {name:<32} {count} hits")
        names[cover_id(name)].append(name)
        if count == 0:
            misses[cover_id(name)].append(name)
    for group, bins in sorted(plan_bins.items()):
        missed = sorted(h for h, c in bins.items() if c == 0)
        print(f"  {cover_id(group) or '?':<4} {group:<32} {len(bins) - len(missed)}/{len(bins)} "
              "bins hit" + (f", missed: {' '.join(missed)}" if missed else ""))
        names[cover_id(group)].append(group)
        if missed:
            misses[cover_id(group)].append(group)
    if None in names:
        problems.append(f"{' '.join(names[None])} names no cover point")
    for name in known:
        if not any(name in listed for listed in names.values()):
            problems.append(f"known issue {name} names no cover property")
    plan_ids = plan_cover_points()
    if not plan_ids:
        problems.append(f"no cover points found in {PLAN}")
    met = {ident: not misses[ident] for ident in plan_ids if ident in names}
    issues = []
    for ident in plan_ids:
        if ident in cover_waivers:
            print(f"  {ident:<4} waived: {cover_waivers[ident]}")
        elif ident not in names:
            problems.append(f"cover point {ident} has no cover property and no waiver")
        elif all(name in known for name in misses[ident]):
            issues += [f"{ident} {name} not hit: {known[name]}" for name in misses[ident]]
        else:
            problems.append(f"cover point {ident} not hit ({' '.join(misses[ident])})")
    for name in known:
        if any(name in listed for listed in names.values()) and plan_props.get(name, 0):
            print(f"coverage: NOTE {name} is listed as a known issue and is now hit")
    for issue in issues:
        print(f"coverage: KNOWN-ISSUE {issue}")

    print("\nDesign cover points (rtl/, not gated)")
    for (path, name), count in sorted(design_covers.items()):
        print(f"  {os.path.splitext(os.path.basename(path))[0]:<24} {name:<30} {count} hits")
    unhit = sorted(name for (_, name), count in design_covers.items() if count == 0)
    print(f"coverage: design cover points hit {len(design_covers) - len(unhit)}/{len(design_covers)}"
          + (f", not hit: {' '.join(unhit)}" if unhit else ""))

    # Verdict
    line_pct = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_pct = 100.0 * total[2] / total[3] if total[3] else 0.0
    if total[1] == 0 or line_pct < LINE_TARGET:
        problems.append(f"line coverage {line_pct:.1f}% below {LINE_TARGET:.0f}%")
    if total[3] == 0 or branch_pct < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% below {BRANCH_TARGET:.0f}%")
    print()
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"cover points met {sum(met.values())}/{len(met)}, waived {len(cover_waivers)}, "
          f"known issues {len(issues)}, "
          f"{'PASS' if not problems else 'FAIL'}")
    return 1 if problems else 0


def is_branch(key):
    return key[3] == "branch" or (key[3] == "line" and key[4] in BRANCH_LINE_KINDS)


def pct(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def ranges(numbers):
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


if __name__ == "__main__":
    sys.exit(main())
