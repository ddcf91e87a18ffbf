#!/usr/bin/env python3
"""Layout figures of one unit from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path

# Stages of the stock flow whose logs must end in a run time
STAGES = [
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_report",
]
STEPS = ["synthesis", "flow", "signoff", "equivalence"]
CORNERS = ["WC", "BC"]

ELAPSED_RE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
CELLS_RE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells\s*$")
CORNER_RE = re.compile(
    r"^signoff: corner (\w+) setup slack (-?[\d.]+) ps, hold slack (-?[\d.]+) ps$")
PORT_HOLD_RE = re.compile(
    r"^signoff: corner (\w+) port hold slack, inputs (-?[\d.]+|none) ps, outputs (-?[\d.]+|none) ps$")
CLOCK_RE = re.compile(r"^signoff: earliest register clock (-?[\d.]+) ps$")
COUNT_RE = re.compile(
    r"^signoff: (unrouted signal nets|router violations|final layout violations) (\d+)$")
OTHER_RE = re.compile(
    r"^signoff: (unrouted net \S+|constraint findings (none|present)|no router violation report"
    r"|no final layout violation report|no register clock pin"
    r"|FAILED .+|passed)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        values[key] = metrics[key]
    return values


def stage_seconds(log_dir, stage):
    text = read_text(log_dir / f"{stage}.log")
    for line in text.splitlines():
        match = ELAPSED_RE.match(line)
        if match:
            hours, minutes, seconds = match.groups()
            return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    raise ReportError(f"{log_dir / stage}.log has no run time line")


def synthesis_cells(area_file):
    for line in read_text(area_file).splitlines():
        match = CELLS_RE.match(line)
        if match:
            return int(match.group(1)), float(match.group(2))
    raise ReportError(f"{area_file} has no cell count line")


def signoff_figures(log_file):
    corners = {}
    port_hold = {}
    earliest_clock = None
    counts = {}
    for line in read_text(log_file).splitlines():
        if not line.startswith("signoff:"):
            continue
        match = CORNER_RE.match(line)
        if match:
            corners[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = PORT_HOLD_RE.match(line)
        if match:
            port_hold[match.group(1)] = (match.group(2), match.group(3))
            continue
        match = CLOCK_RE.match(line)
        if match:
            earliest_clock = float(match.group(1))
            continue
        match = COUNT_RE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        if not OTHER_RE.match(line):
            raise ReportError(f"{log_file}: unparsed line {line!r}")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{log_file} has no slack line for corner {corner}")
        if corner not in port_hold:
            raise ReportError(f"{log_file} has no port hold line for corner {corner}")
    if earliest_clock is None:
        raise ReportError(f"{log_file} has no earliest register clock line")
    for name in ("unrouted signal nets", "router violations", "final layout violations"):
        if name not in counts:
            raise ReportError(f"{log_file} has no line for {name}")
    return corners, port_hold, earliest_clock, counts


def repair_limit_stages(log_dir, message):
    stages = []
    for stage in STAGES:
        if message in read_text(log_dir / f"{stage}.log"):
            stages.append(stage)
    return stages


def collect(pnr_dir, top, hold_limit_message):
    flow = pnr_dir / "flow"
    log_dir = flow / "logs" / "asap7" / top / "base"
    lines = []

    # Source and synthesis
    commit = read_text(pnr_dir / "rtl_commit.txt").splitlines()
    if not commit:
        raise ReportError(f"{pnr_dir / 'rtl_commit.txt'} is empty")
    lines.append(f"top {top}")
    lines.append(f"rtl_commit {commit[0]}")
    lines.append(f"rtl_changed_files {len(commit) - 1}")
    cells, area = synthesis_cells(pnr_dir / "synth" / "area.txt")
    lines.append(f"synthesis_cells {cells}")
    lines.append(f"synthesis_area_um2 {area:.1f}")

    # Placed and routed design
    finish = read_metrics(log_dir / "6_report.json", [
        "finish__design__instance__count",
        "finish__design__instance__count__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area",
        "finish__design__instance__utilization",
        "finish__design__die__area",
    ])
    lines.append(f"layout_instances {finish['finish__design__instance__count']}")
    lines.append(f"layout_stdcells {finish['finish__design__instance__count__stdcell']}")
    lines.append(f"layout_macros {finish['finish__design__instance__count__macros']}")
    lines.append(f"layout_area_um2 {finish['finish__design__instance__area']:.1f}")
    lines.append(f"layout_die_area_um2 {finish['finish__design__die__area']:.1f}")
    lines.append(f"layout_utilization_percent {100 * finish['finish__design__instance__utilization']:.1f}")
    route = read_metrics(log_dir / "5_2_route.json", ["detailedroute__route__drc_errors"])
    lines.append(f"router_drc_errors {route['detailedroute__route__drc_errors']}")

    # Sign-off timing and checks from the extracted wires
    corners, port_hold, earliest_clock, counts = signoff_figures(pnr_dir / "signoff.log")
    for corner in CORNERS:
        setup, hold = corners[corner]
        lines.append(f"setup_slack_ps_{corner} {setup:.1f}")
        lines.append(f"hold_slack_ps_{corner} {hold:.1f}")
        inputs, outputs = port_hold[corner]
        lines.append(f"input_hold_slack_ps_{corner} {inputs}")
        lines.append(f"output_hold_slack_ps_{corner} {outputs}")
    lines.append(f"earliest_register_clock_ps {earliest_clock:.1f}")
    lines.append(f"unrouted_nets {counts['unrouted signal nets']}")
    lines.append(f"signoff_router_violations {counts['router violations']}")
    lines.append(f"signoff_final_layout_violations {counts['final layout violations']}")
    verdict = read_text(pnr_dir / "signoff" / "result.txt").splitlines()
    lines.append(f"signoff_result {'passed' if verdict == ['passed'] else 'FAILED'}")

    # Hold repair in the flow's stages, which must never stop at its buffer limit
    stopped = repair_limit_stages(log_dir, hold_limit_message)
    lines.append(f"hold_repair_limit_stops {','.join(stopped) if stopped else 'none'}")

    # Run times, per flow stage and per step
    for stage in STAGES:
        lines.append(f"seconds_{stage} {stage_seconds(log_dir, stage):.0f}")
    for step in STEPS:
        path = pnr_dir / "times" / f"{step}.txt"
        if step == "equivalence" and not path.is_file():
            lines.append("seconds_equivalence not_run")
            continue
        text = read_text(path).strip()
        if not re.fullmatch(r"\d+", text):
            raise ReportError(f"{path} holds {text!r}, not a number of seconds")
        lines.append(f"seconds_{step} {text}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr", required=True, help="the unit's layout folder, such as build/pnr/mz_host")
    parser.add_argument("--top", required=True, help="the unit's module name")
    parser.add_argument("--out", required=True, help="file for the figures, one name and value a line")
    parser.add_argument("--hold-limit-message", required=True,
                        help="log text of a hold repair that stopped at its buffer limit")
    args = parser.parse_args()

    print(f"pnr report: reading {args.pnr}")
    try:
        lines = collect(Path(args.pnr), args.top, args.hold_limit_message)
    except ReportError as error:
        print(f"pnr report: FAILED, {error}")
        return 1
    Path(args.out).write_text("".join(line + "\n" for line in lines))
    for line in lines:
        print(f"  {line}")
    print(f"pnr report: figures in {args.out}")

    # Fail after writing the figures, so that they can still be read
    stopped = [line for line in lines if line.startswith("hold_repair_limit_stops ") and not line.endswith(" none")]
    if stopped:
        print(f"pnr report: FAILED, hold repair stopped at its buffer limit ({stopped[0].split()[1]})")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
