#!/usr/bin/env python3
# =============================================================================
# layout_report.py : summary table of OpenROAD flow layouts
# =============================================================================
"""Usage: layout_report.py WORK_HOME... Each WORK_HOME is a flow work folder
(build/syn/<design>). Exits non-zero if any report is missing or unparsed, or
if a layout misses routing, DRC, slack, maximum slew or maximum capacitance.
The slew and capacitance columns give the count of pins over the limit and
the worst slack as a fraction of the limit, negative when over it."""

import json
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
STEPS = ("1_2_yosys", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
         "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
         "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
         "5_3_fillcell", "6_1_fill", "6_report")

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*"
                     r"Peak memory: (\d+)KB")
CORNER_LINE = re.compile(r"^(setup|hold)\s+(\S+)\s+(-?[\d.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted\s+(\d+)$")
KILLED = re.compile(r"Command terminated by signal (\d+)")
EXITED = re.compile(r"Command exited with non-zero status (\d+)")
FIRST_ERROR = re.compile(r"^\[ERROR ([A-Z]+-\d+)\]", re.MULTILINE)


class Layout:
    def __init__(self, work_home):
        self.work_home = pathlib.Path(work_home)
        self.design = self.work_home.name
        base = (PLATFORM, self.design, VARIANT)
        self.logs = self.work_home.joinpath("logs", *base)
        self.reports = self.work_home.joinpath("reports", *base)
        self.problems = []
        self.values = {}

    def read(self):
        self.read_logs()
        metrics = self.read_metrics()
        if metrics is None:
            return
        for key, name in (("cells", "finish__design__instance__count__stdcell"),
                          ("area", "finish__design__instance__area"),
                          ("util", "finish__design__instance__utilization"),
                          ("drc", "detailedroute__route__drc_errors"),
                          ("slew", "finish__timing__drv__max_slew"),
                          ("slew_margin", "finish__timing__drv__max_slew_limit"),
                          ("cap", "finish__timing__drv__max_cap"),
                          ("cap_margin", "finish__timing__drv__max_cap_limit")):
            if name in metrics:
                self.values[key] = metrics[name]
            else:
                self.problems.append(f"metric {name} missing")
        self.read_corners()

    def read_logs(self):
        seconds = 0.0
        peak_kb = 0
        last_step = None
        for step in STEPS:
            log = self.logs / f"{step}.log"
            if not log.is_file():
                continue
            text = log.read_text(errors="replace")
            killed = KILLED.search(text)
            match = ELAPSED.search(text)
            last_step = step
            if match:
                hours, minutes, secs, kb = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(kb))
            if killed:
                self.problems.append(f"{step} killed by signal {killed.group(1)}")
                break
            exited = EXITED.search(text)
            if exited:
                error = FIRST_ERROR.search(text)
                cause = f", {error.group(1)}" if error else ""
                self.problems.append(f"{step} failed with status {exited.group(1)}{cause}")
                break
            if not match:
                self.problems.append(f"{step} did not finish (no elapsed time in its log)")
                break
        if last_step is None:
            self.problems.append(f"no flow logs in {self.logs}")
        self.values["wall"] = seconds
        self.values["peak"] = peak_kb / 1024 / 1024
        self.values["last"] = last_step

    def read_metrics(self):
        if not (self.logs / "6_report.json").is_file():
            self.problems.append(f"stopped after {self.values.get('last')}, no 6_report.json")
            return None
        metrics = {}
        for step in STEPS:
            path = self.logs / f"{step}.json"
            if not path.is_file():
                continue
            try:
                metrics.update(json.loads(path.read_text()))
            except json.JSONDecodeError:
                self.problems.append(f"unparsed {path.name}")
        return metrics

    def read_corners(self):
        path = self.reports / "6_corners.rpt"
        if not path.is_file():
            self.problems.append("6_corners.rpt missing")
            return
        for line in path.read_text().splitlines():
            line = line.strip()
            corner = CORNER_LINE.match(line)
            unrouted = UNROUTED_LINE.match(line)
            if corner:
                self.values[f"{corner.group(1)}_{corner.group(2)}"] = float(corner.group(3))
            elif unrouted:
                self.values["unrouted"] = int(unrouted.group(1))
            elif line:
                self.problems.append(f"unparsed line in 6_corners.rpt: {line}")
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if f"{check}_{corner}" not in self.values:
                    self.problems.append(f"{check} slack at {corner} missing")
        if "unrouted" not in self.values:
            self.problems.append("unrouted net count missing")

    def verdict(self):
        if self.problems:
            return "FAIL: " + "; ".join(self.problems)
        misses = []
        for check in ("setup", "hold"):
            for corner in CORNERS:
                if self.values[f"{check}_{corner}"] < 0:
                    misses.append(f"{check} {corner}")
        if self.values["drc"]:
            misses.append("DRC")
        if self.values["slew"]:
            misses.append("max slew")
        if self.values["cap"]:
            misses.append("max capacitance")
        if self.values["unrouted"]:
            misses.append("unrouted nets")
        return "FAIL: " + ", ".join(misses) if misses else "PASS"


def cell(values, key, form):
    return form.format(values[key]) if key in values else "-"


def main():
    if len(sys.argv) < 2:
        print("layout_report: FAIL: no layout folder given")
        return 1

    # Table
    header = ("design", "cells", "area um2", "util %", "setup WC", "setup BC",
              "hold WC", "hold BC", "DRC", "unrouted", "slew over", "slew margin", "cap over",
              "cap margin", "wall h", "peak GB", "verdict")
    print("| " + " | ".join(header) + " |")
    print("|" + "|".join(" --- " for _ in header) + "|")
    failed = 0
    for work_home in sys.argv[1:]:
        layout = Layout(work_home)
        layout.read()
        values = layout.values
        if "util" in values:
            values["util_pct"] = values["util"] * 100
        if "wall" in values:
            values["wall_h"] = values["wall"] / 3600
        verdict = layout.verdict()
        failed += verdict != "PASS"
        row = (layout.design, cell(values, "cells", "{:,}"), cell(values, "area", "{:,.1f}"),
               cell(values, "util_pct", "{:.1f}"), cell(values, "setup_WC", "{:+,.1f}"),
               cell(values, "setup_BC", "{:+,.1f}"), cell(values, "hold_WC", "{:+,.1f}"),
               cell(values, "hold_BC", "{:+,.1f}"), cell(values, "drc", "{}"),
               cell(values, "unrouted", "{}"), cell(values, "slew", "{}"),
               cell(values, "slew_margin", "{:+.3f}"), cell(values, "cap", "{}"),
               cell(values, "cap_margin", "{:+.3f}"), cell(values, "wall_h", "{:.2f}"),
               cell(values, "peak", "{:.1f}"), verdict)
        print("| " + " | ".join(row) + " |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
