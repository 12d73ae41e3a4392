#!/usr/bin/env python3
# =============================================================================
# verdict.py : pass or fail the mutant run
# =============================================================================
"""Every row of the table must have a result. A survivor fails the run unless
an equivalence proof named in the table passed in this run, the table's
waiver list names it with a reason (at most two), or the table lists it as an
open known issue with its reason, which is printed on every run."""

import sys


def main():
    results_path, table_path, work = sys.argv[1], sys.argv[2], sys.argv[3]
    rows = [line.split("\t")[0] for line in open(table_path)
            if line.startswith("m")]
    waived = {}
    for line in open(table_path):
        if line.startswith("# waive "):
            ident, _, reason = line[len("# waive "):].partition(" ")
            waived[ident] = reason.strip()
    known = {}
    for line in open(table_path):
        if line.startswith("# open "):
            ident, _, reason = line[len("# open "):].partition(" ")
            known[ident] = reason.strip()
    proved = set()
    for line in open(table_path):
        if line.startswith("# equivalent "):
            ident = line.split()[2]
            status = f"{work}/eqy_{ident}.status"
            try:
                verdict = open(status).read().strip()
            except OSError:
                verdict = "missing"
            if verdict != "PASS":
                print(f"mutants: FAIL: equivalence proof of {ident}: {verdict}")
                sys.exit(1)
            proved.add(ident)
    if len(waived) > 2:
        print("mutants: FAIL: more than two waivers")
        sys.exit(1)
    results = {}
    for line in open(results_path):
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 3:
            print(f"mutants: FAIL: unparsed result line {line!r}")
            sys.exit(1)
        results[fields[0]] = fields[1]
    missing = [ident for ident in rows if ident not in results]
    if missing:
        print(f"mutants: FAIL: no result for {' '.join(missing)}")
        sys.exit(1)
    bad = [f"{i} {results[i]}" for i in rows
           if results[i] != "killed" and i not in waived and i not in proved
           and i not in known]
    for ident, reason in known.items():
        state = results.get(ident, "no result")
        note = "still open" if state != "killed" else "now killed, remove the open line"
        print(f"mutants: known issue {ident} ({state}), {note}: {reason}")
    killed = sum(1 for i in rows if results[i] == "killed")
    print(f"mutants: {killed} killed, {len(proved)} proved equivalent, "
          f"{len(waived)} waived, {len(known)} known issues, {len(bad)} unhandled")
    if bad:
        print("mutants: FAIL: " + ", ".join(bad))
        sys.exit(1)


if __name__ == "__main__":
    main()
