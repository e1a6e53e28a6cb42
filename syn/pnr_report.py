#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_KEYS = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")]
RESET_KEYS = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("recovery", "removal")]
NET_KEYS = ["nets_routed", "nets_unrouted"]
AREA_KEYS = [
    "finish__design__instance__count__stdcell",
    "finish__design__instance__count__macros",
    "finish__design__instance__area",
    "finish__design__instance__area__stdcell",
    "finish__design__instance__utilization",
]
DRC_KEY = "detailedroute__route__drc_errors"
STEP_END = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                      r"Peak memory: (\d+)KB\.")


def fail(message):
    print(f"pnr_report: {message}", file=sys.stderr)
    sys.exit(1)


def read_summary(path, keys):
    if not path.is_file():
        fail(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match or match[1] not in keys:
            fail(f"unparsed line in {path}: {line!r}")
        values[match[1]] = float(match[2])
    for key in keys:
        if key not in values:
            fail(f"{key} missing from {path}")
    return values


def read_metrics(path, keys):
    if not path.is_file():
        fail(f"missing {path}")
    metrics = json.loads(path.read_text())
    for key in keys:
        if not isinstance(metrics.get(key), (int, float)):
            fail(f"{key} missing from {path}")
    return metrics


def count_drc(path):
    if not path.is_file():
        fail(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def run_cost(log_dir):
    seconds = 0.0
    peak_kb = 0
    logs = sorted(log_dir.glob("[0-9]_*.log"))
    if not logs:
        fail(f"no step logs in {log_dir}")
    for log in logs:
        matches = STEP_END.findall(log.read_text(errors="replace"))
        if not matches:
            fail(f"no elapsed time and peak memory in {log}")
        for hours, minutes, secs, memory in matches:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def read_layout(work):
    designs = sorted(work.glob("reports/asap7/*/base"))
    if len(designs) != 1:
        fail(f"no single design under {work}/reports/asap7")
    design = designs[0].parent.name
    reports = work / "reports/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"

    layout = read_summary(reports / "6_bdo_summary.txt", SLACK_KEYS + RESET_KEYS + NET_KEYS)
    layout.update(read_metrics(logs / "6_report.json", AREA_KEYS))
    drc = int(read_metrics(logs / "5_2_route.json", [DRC_KEY])[DRC_KEY])
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    if drc_listed != drc:
        fail(f"{design}: DRC report lists {drc_listed} violations, the router metric says {drc}")
    layout["drc"] = drc
    layout["utilization"] = 100 * layout["finish__design__instance__utilization"]
    seconds, peak_kb = run_cost(logs)
    layout["minutes"] = seconds / 60
    layout["peak_gb"] = peak_kb / 1e6
    return design, layout


def failures_of(layout, keys):
    failures = []
    if layout["nets_unrouted"] > 0:
        failures.append("unrouted nets")
    if layout["drc"] > 0:
        failures.append("router DRC violations")
    for key in keys:
        if key in layout and layout[key] < 0:
            failures.append(f"negative {key.replace('_', ' ')}")
    return failures


def main():
    if len(sys.argv) < 2:
        fail("usage: pnr_report.py WORK_HOME ...")
    layouts = [read_layout(Path(work)) for work in sys.argv[1:]]

    def row(name, key, form):
        values = [form.format(layout[key]) for _, layout in layouts]
        return name, values

    rows = [
        row("standard cells", "finish__design__instance__count__stdcell", "{:.0f}"),
        row("macros", "finish__design__instance__count__macros", "{:.0f}"),
        row("nets routed", "nets_routed", "{:.0f}"),
        row("nets unrouted", "nets_unrouted", "{:.0f}"),
        row("router DRC violations", "drc", "{}"),
    ]
    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            rows.append(row(f"worst {check} slack {corner} (ps)", f"{check}_slack_{corner}", "{:.1f}"))
    rows += [
        row("total cell area (um2)", "finish__design__instance__area", "{:.1f}"),
        row("standard-cell area (um2)", "finish__design__instance__area__stdcell", "{:.1f}"),
        row("utilization (%)", "utilization", "{:.1f}"),
        row("run time (min)", "minutes", "{:.0f}"),
        row("peak memory (GB)", "peak_gb", "{:.1f}"),
    ]

    names = [design.removeprefix("bdo_otl_") for design, _ in layouts]
    width = max(11, *(len(name) + 1 for name in names))
    print(f"{'':<32}" + "".join(f"{name:>{width}}" for name in names))
    for name, values in rows:
        print(f"{name:<32}" + "".join(f"{value:>{width}}" for value in values))

    failed = False
    for design, layout in layouts:
        failures = failures_of(layout, SLACK_KEYS + RESET_KEYS)
        if failures:
            print(f"pnr FAILED {design}: " + ", ".join(failures))
            failed = True
    if failed:
        sys.exit(1)
    print("pnr passed")


if __name__ == "__main__":
    main()
