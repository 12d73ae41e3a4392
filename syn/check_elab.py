#!/usr/bin/env python3
# =============================================================================
# check_elab.py : verdict on the elaboration log and reports
# =============================================================================
"""Usage: check_elab.py LOG. Splits the reports that elab.ys prints into the
log out into files beside it, then fails unless they show no latch, loop,
undriven or multiply driven net. A missing or unparsed report is a failure."""

import pathlib
import re
import sys

REPORTS = {"latches": "latches.txt", "check": "check.txt", "memories": "memories.il"}


def fail(message):
    print(f"elab: FAIL: {message}")
    sys.exit(1)


def split_report(log, name):
    begin = f"elab report begin: {name}\n"
    end = f"elab report end: {name}\n"
    if log.count(begin) != 1 or log.count(end) != 1:
        fail(f"report '{name}' missing or repeated in the log")
    start = log.index(begin) + len(begin)
    stop = log.index(end)
    if stop < start:
        fail(f"report '{name}' unparsed")
    return log[start:stop]


def main():
    if len(sys.argv) != 2:
        fail("usage: check_elab.py LOG")
    log_path = pathlib.Path(sys.argv[1])
    report_dir = log_path.parent
    if not log_path.is_file():
        fail(f"missing log {log_path}")
    log = log_path.read_text(errors="replace")
    if "End of script." not in log:
        fail("Yosys did not finish the script")

    # Reports beside the log
    reports = {}
    for name, file_name in REPORTS.items():
        reports[name] = split_report(log, name)
        (report_dir / file_name).write_text(reports[name])

    latch_cells = [line.strip() for line in reports["latches"].splitlines()
                   if line.strip() and not line.startswith("#")]
    if latch_cells:
        fail("latches or SR cells inferred:\n  " + "\n  ".join(latch_cells))

    # The memory dump holds source names, so it is left out of this search
    searched = log.replace(reports["memories"], "")
    for pattern in (r"Latch inferred", r"combinational loop",
                    r"logic loop", r"multiple conflicting drivers"):
        if re.search(pattern, searched, re.IGNORECASE):
            fail(f"log reports '{pattern}'")

    # Arrays above 4,096 bits must sit inside a RAM wrapper
    loose = []
    for block in reports["memories"].split("cell $mem_v2")[1:]:
        memid = re.search(r'parameter \\MEMID "([^"]*)"', block)
        width = re.search(r"parameter \\WIDTH (\d+)", block)
        size = re.search(r"parameter \\SIZE (\d+)", block)
        if not (memid and width and size):
            fail("unparsed memory in the memory report")
        bits = int(width.group(1)) * int(size.group(1))
        if bits > 4096 and not memid.group(1).endswith("g_model.mem_q"):
            loose.append(f"{memid.group(1)}: {bits} bits")
    if loose:
        fail("arrays above 4,096 bits outside a RAM wrapper:\n  " + "\n  ".join(loose))

    match = re.search(r"Found and reported (\d+) problems", reports["check"])
    if not match:
        fail("no problem count in the check report")
    problems = int(match.group(1))
    if problems:
        fail(f"check found {problems} problems:\n{reports['check']}")

    print("elab: PASS (no latch, loop, undriven or multiply driven net, "
          "no unwrapped array above 4,096 bits)")


if __name__ == "__main__":
    main()
