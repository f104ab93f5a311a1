#!/usr/bin/env python3
# =============================================================================
# osd_pnr_report.py : sign-off figures of each routed block
# =============================================================================
"""Print the sign-off figures of each block laid out by make pnr.

Usage: osd_pnr_report.py PNR_DIR [--lanes "BLOCK ..."] BLOCK [BLOCK ...]

A block named in --lanes is a lane block that its unit places as a macro,
and its abstract LEF and timing models must also be present.

The exit status is 1 when a report, a section or a figure is missing or
cannot be parsed, 2 when every figure was read and a block misses sign-off,
and 0 when every block passes.
"""

import json
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Flow reports
# -----------------------------------------------------------------------------
def design_name(unit):
    """Flow top of a unit, its flat-port wrapper where one exists."""
    short = unit[len("osd_"):] if unit.startswith("osd_") else unit
    wrapper = ROOT / "syn" / f"osd_pnr_{short}.sv"
    return wrapper.stem if wrapper.exists() else unit


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(path, key):
    try:
        data = json.loads(read_text(path))
    except json.JSONDecodeError as err:
        raise ReportError(f"unparsed {path}: {err}") from err
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def read_signoff(path):
    """Slack per check and corner, and the unrouted net count."""
    slack = {}
    counts = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in CHECKS and len(fields) == 3 and fields[1] in CORNERS:
            slack[(fields[0], fields[1])] = float(fields[2])
        elif fields[0] in ("nets", "unrouted") and len(fields) == 2:
            counts[fields[0]] = int(fields[1])
        elif fields[0] != "unrouted_net":
            raise ReportError(f"unparsed line in {path}: {line}")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in slack:
                raise ReportError(f"no {check} slack at {corner} in {path}")
    for key in ("nets", "unrouted"):
        if key not in counts:
            raise ReportError(f"no {key} count in {path}")
    return slack, counts


def worst_path(path):
    """Start and end point of the first path of a report_checks file."""
    text = read_text(path)
    start = re.search(r"^Startpoint:\s+(\S+)", text, re.M)
    end = re.search(r"^Endpoint:\s+(\S+)", text, re.M)
    if not start or not end:
        if "No paths found" in text:
            return "no path", "no path"
        raise ReportError(f"no start or end point in {path}")
    return start.group(1), end.group(1)


def block_figures(pnr_dir, unit, lane):
    design = design_name(unit)
    logs = pnr_dir / "logs" / "asap7" / design / "base"
    reports = pnr_dir / "reports" / "asap7" / design / "base"
    results = pnr_dir / "results" / "asap7" / design / "base"

    figures = {"unit": unit, "design": design}
    figures["cells"] = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    figures["macros"] = metric(logs / "6_report.json", "finish__design__instance__count__macros")
    figures["area"] = metric(logs / "6_report.json", "finish__design__instance__area")
    figures["drc"] = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    slack, counts = read_signoff(reports / "6_osd_signoff.rpt")
    figures["slack"] = slack
    figures.update(counts)
    figures["paths"] = {
        (check, corner): worst_path(reports / f"6_osd_paths_{check}_{corner}.rpt")
        for check in CHECKS
        for corner in CORNERS
    }
    if lane:
        for name in [f"{design}.lef"] + [f"{design}_{corner}.lib" for corner in CORNERS]:
            if not (results / name).is_file():
                raise ReportError(f"missing abstract {results / name}")
    figures["pass"] = (
        figures["unrouted"] == 0
        and figures["drc"] == 0
        and all(value >= 0.0 for value in slack.values())
    )
    return figures


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main(argv):
    args = argv[1:]
    lanes = set()
    if len(args) >= 2 and args[1] == "--lanes":
        lanes = set(args[2].split()) if len(args) > 2 else set()
        del args[1:3]
    if len(args) < 2:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 1
    pnr_dir = Path(args[0])
    status = 0

    header = f"{'block':<24}{'cells':>9}{'macros':>7}{'area':>10}{'nets':>8}{'unrouted':>9}{'drc':>6}"
    header += "".join(f"{check + ' ' + corner:>12}" for check in CHECKS for corner in CORNERS)
    print(header + "  result")
    failing = []
    for unit in args[1:]:
        try:
            fig = block_figures(pnr_dir, unit, unit in lanes)
        except (ReportError, ValueError) as err:
            print(f"{unit:<24}error: {err}")
            status = 1
            continue
        line = f"{unit:<24}{fig['cells']:>9}{fig['macros']:>7}{fig['area']:>10.0f}{fig['nets']:>8}"
        line += f"{fig['unrouted']:>9}{fig['drc']:>6}"
        line += "".join(f"{fig['slack'][(c, k)]:>12.1f}" for c in CHECKS for k in CORNERS)
        print(line + ("  pass" if fig["pass"] else "  FAIL"))
        for (check, corner), (start, end) in fig["paths"].items():
            if fig["slack"][(check, corner)] < 0.0:
                failing.append(f"{unit} {check} {corner}: {start} -> {end}")
        if not fig["pass"] and status == 0:
            status = 2

    for line in failing:
        print("failing " + line)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
