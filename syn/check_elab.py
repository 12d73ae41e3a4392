#!/usr/bin/env python3
# =============================================================================
# check_elab.py : verdict on the elaboration log and reports
# =============================================================================
"""Fails unless the Yosys elaboration shows no latch, loop, undriven or
multiply driven net. A missing or unparsed report is a failure."""

import pathlib
import re
import sys


def fail(message):
    print(f"elab: FAIL: {message}")
    sys.exit(1)


def main():
    log_path = pathlib.Path(sys.argv[1])
    report_dir = log_path.parent
    if not log_path.is_file():
        fail(f"missing log {log_path}")
    log = log_path.read_text(errors="replace")
    if "End of script." not in log:
        fail("Yosys did not finish the script")

    latches = report_dir / "latches.txt"
    check = report_dir / "check.txt"
    memories = report_dir / "memories.il"
    for report in (latches, check, memories):
        if not report.is_file():
            fail(f"missing report {report}")

    latch_cells = [line for line in latches.read_text().splitlines()
                   if line.strip() and not line.startswith("#")]
    if latch_cells:
        fail("latches or SR cells inferred:\n  " + "\n  ".join(latch_cells))

    for pattern in (r"Latch inferred", r"combinational loop",
                    r"logic loop", r"multiple conflicting drivers"):
        if re.search(pattern, log, re.IGNORECASE):
            fail(f"log reports '{pattern}'")

    # Arrays above 4,096 bits must sit inside a RAM wrapper
    loose = []
    for block in memories.read_text().split("cell $mem_v2")[1:]:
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

    text = check.read_text()
    match = re.search(r"Found and reported (\d+) problems", text)
    if not match:
        fail("no problem count in the check report")
    problems = int(match.group(1))
    if problems:
        fail(f"check found {problems} problems:\n{text}")

    print("elab: PASS (no latch, loop, undriven or multiply driven net, "
          "no unwrapped array above 4,096 bits)")


if __name__ == "__main__":
    main()
