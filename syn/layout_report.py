#!/usr/bin/env python3
# =============================================================================
# layout_report.py : summary table of OpenROAD flow layouts
# =============================================================================
"""Usage: layout_report.py WORK_HOME... Each WORK_HOME is a flow work folder
(build/syn/<design>). Exits non-zero if any report is missing or unparsed, or
if a layout misses routing, DRC, slack, reset recovery or removal, the port
hold budget, maximum slew or maximum capacitance. The slew and capacitance
columns give the count of pins over the limit and the worst slack as a
fraction of the limit, negative when over it. The loss is the slow-corner
setup slack before placement (the floorplan step, which only resizes on a
violation) less that of the final layout, and the largest loss must not
exceed the synthesis margin of sta.tcl. The hold budget meets when no input
is credited with more than every output guarantees, so the largest minimum
input delay plus the largest minimum output delay is at most zero."""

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
RESET_LINE = re.compile(r"^(recovery|removal)\s+(\S+)\s+(?:none|(-?[\d.]+)\s+(\S+)\s+(\S+))$")
BUDGET_LINE = re.compile(r"^budget\s+input_min\s+(none|-?[\d.]+)\s+output_min\s+(none|-?[\d.]+)"
                         r"\s+unset\s+(\d+)$")
FLOORPLAN_MAX = re.compile(r"report_checks -path_delay max\n-+\n(.*?)(?:\n=+\n|\Z)", re.S)
PATH_CORNER = re.compile(r"^Corner: (\S+)$.*?^\s*(-?[\d.]+)\s+slack \(", re.M | re.S)
MARGIN = re.compile(r"^set margin_ps (\d+)$", re.M)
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
                          ("cap_margin", "finish__timing__drv__max_cap_limit"),
                          ("floorplan_WC", "floorplan__timing__setup__ws")):
            if name in metrics:
                self.values[key] = metrics[name]
            else:
                self.problems.append(f"metric {name} missing")
        self.read_floorplan_corner()
        self.read_corners()
        if "floorplan_WC" in self.values and "setup_WC" in self.values:
            self.values["loss"] = self.values["floorplan_WC"] - self.values["setup_WC"]

    def read_floorplan_corner(self):
        """The floorplan metric is the worst over both corners, so the worst of the
        report's paths (one per path group) must be at WC."""
        path = self.reports / "2_floorplan_final.rpt"
        if not path.is_file():
            self.problems.append("2_floorplan_final.rpt missing")
            return
        section = FLOORPLAN_MAX.search(path.read_text(errors="replace"))
        paths = PATH_CORNER.findall(section.group(1)) if section else []
        if not paths:
            self.problems.append("no worst setup path in 2_floorplan_final.rpt")
            return
        corner = min(paths, key=lambda found: float(found[1]))[0]
        if corner != CORNERS[0]:
            self.problems.append(f"floorplan worst setup path at {corner}, not {CORNERS[0]}")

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
            reset = RESET_LINE.match(line)
            budget = BUDGET_LINE.match(line)
            unrouted = UNROUTED_LINE.match(line)
            if corner:
                self.values[f"{corner.group(1)}_{corner.group(2)}"] = float(corner.group(3))
            elif reset:
                check, name, slack = reset.group(1), reset.group(2), reset.group(3)
                if slack is None:
                    self.problems.append(f"{check} at {name} not timed")
                else:
                    self.values[f"{check}_{name}"] = float(slack)
            elif budget:
                if "none" in budget.group(1, 2):
                    self.problems.append("port minimum delays missing")
                else:
                    self.values["budget_in"] = float(budget.group(1))
                    self.values["budget_out"] = float(budget.group(2))
                self.values["budget_unset"] = int(budget.group(3))
            elif unrouted:
                self.values["unrouted"] = int(unrouted.group(1))
            elif line:
                self.problems.append(f"unparsed line in 6_corners.rpt: {line}")
        for check in ("setup", "hold", "recovery", "removal"):
            for corner in CORNERS:
                if f"{check}_{corner}" not in self.values and \
                        f"{check} at {corner} not timed" not in self.problems:
                    self.problems.append(f"{check} slack at {corner} missing")
        if "budget_unset" not in self.values:
            self.problems.append("hold budget line missing")
        if "unrouted" not in self.values:
            self.problems.append("unrouted net count missing")

    def verdict(self):
        if self.problems:
            return "FAIL: " + "; ".join(self.problems)
        misses = []
        for check in ("setup", "hold", "recovery", "removal"):
            for corner in CORNERS:
                if self.values[f"{check}_{corner}"] < 0:
                    misses.append(f"{check} {corner}")
        if self.values["budget_unset"]:
            misses.append(f"{self.values['budget_unset']} ports without a minimum delay")
        if self.values["budget_in"] + self.values["budget_out"] > 0:
            misses.append("hold budgets do not meet")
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


def pair(values, first, second, form):
    return f"{cell(values, first, form)} / {cell(values, second, form)}"


def main():
    if len(sys.argv) < 2:
        print("layout_report: FAIL: no layout folder given")
        return 1

    # Table
    header = ("design", "cells", "area um2", "util %", "floorplan WC", "setup WC", "loss WC",
              "setup BC", "hold WC", "hold BC", "recovery WC / BC", "removal WC / BC",
              "port min in / out", "DRC", "unrouted", "slew over", "slew margin", "cap over",
              "cap margin", "wall h", "peak GB", "verdict")
    print("| " + " | ".join(header) + " |")
    print("|" + "|".join(" --- " for _ in header) + "|")
    failed = 0
    losses = []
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
        if "loss" in values:
            losses.append((values["loss"], layout.design))
        row = (layout.design, cell(values, "cells", "{:,}"), cell(values, "area", "{:,.1f}"),
               cell(values, "util_pct", "{:.1f}"), cell(values, "floorplan_WC", "{:+,.1f}"),
               cell(values, "setup_WC", "{:+,.1f}"), cell(values, "loss", "{:,.1f}"),
               cell(values, "setup_BC", "{:+,.1f}"), cell(values, "hold_WC", "{:+,.1f}"),
               cell(values, "hold_BC", "{:+,.1f}"),
               pair(values, "recovery_WC", "recovery_BC", "{:+,.1f}"),
               pair(values, "removal_WC", "removal_BC", "{:+,.1f}"),
               pair(values, "budget_in", "budget_out", "{:+.1f}"), cell(values, "drc", "{}"),
               cell(values, "unrouted", "{}"), cell(values, "slew", "{}"),
               cell(values, "slew_margin", "{:+.3f}"), cell(values, "cap", "{}"),
               cell(values, "cap_margin", "{:+.3f}"), cell(values, "wall_h", "{:.2f}"),
               cell(values, "peak", "{:.1f}"), verdict)
        print("| " + " | ".join(row) + " |")

    # Largest loss against the synthesis margin
    sta_tcl = pathlib.Path(__file__).with_name("sta.tcl")
    margin = MARGIN.search(sta_tcl.read_text()) if sta_tcl.is_file() else None
    if not margin:
        print(f"layout_report: FAIL: no synthesis margin in {sta_tcl}")
        return 1
    margin_ps = int(margin.group(1))
    if losses:
        loss, design = max(losses)
        status = "within" if loss <= margin_ps else "FAIL: above"
        print(f"\nlargest loss {loss:,.1f} ps ({design}), {status} the synthesis margin of "
              f"{margin_ps} ps")
        failed += loss > margin_ps
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
