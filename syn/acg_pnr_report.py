#!/usr/bin/env python3
"""Layout figures of one unit from the OpenROAD flow's final reports (make pnr).

Reads, in the flow's reports folder: acg_pnr.rpt (written at the final stage by
syn/acg_pnr_report.tcl: per corner and path group the setup and hold endpoints, worst and
total negative slack; cells, area, utilization; power per corner) and the detailed router's
DRC report; in the logs folder: the detailed-route log (final DRC count, antenna check) and
the final-report log. Prints per path group (one per clock, asynchronous for the reset
recovery and removal checks, cdc for the bounded crossings) the worst and total negative
setup and hold slack at each corner, the cells, area and utilization, the DRC and antenna
violations and the power. Fails (exit 1) on a missing report, an unparsed line or a figure it
cannot find; exits 2 when a figure misses the release criteria (negative slack, a DRC or
antenna violation).
"""

import argparse
import pathlib
import re
import sys

SLACK_RE = re.compile(r"^slack (\S+) (\S+) (setup|hold) endpoints (\d+) "
                      r"worst (none|-?[\d.]+) tns (none|-?[\d.]+)$")
CELLS_RE = re.compile(r"^cells (\d+) macros (\d+) area ([\d.]+) core ([\d.]+) die ([\d.]+) "
                      r"utilization ([\d.]+)$")
POWER_RE = re.compile(r"^power (\S+) total ([-+\d.eE]+)$")
DRT_VIOL_RE = re.compile(r"Number of violations = (\d+)\.")
ANT_NET_RE = re.compile(r"\[INFO ANT-\d+\] Found (\d+) net violations\.")
ANT_PIN_RE = re.compile(r"\[INFO ANT-\d+\] Found (\d+) pin violations\.")
DRC_ENTRY_RE = re.compile(r"^\s*violation type:")


def fail(msg):
    print(f"acg_pnr_report: {msg}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def last(lines, regex, path, what):
    found = [m for m in map(regex.search, lines) if m]
    if not found:
        fail(f"{path}: {what} not found")
    return found[-1]


def parse_pnr(path):
    slacks = []
    cells = None
    power = {}
    for n, line in enumerate(read(path), 1):
        if line.startswith("#") or not line.strip():
            continue
        m = SLACK_RE.match(line)
        if m:
            worst = None if m[5] == "none" else float(m[5])
            tns = None if m[6] == "none" else float(m[6])
            slacks.append((m[1], m[2], m[3], int(m[4]), worst, tns))
            continue
        m = CELLS_RE.match(line)
        if m:
            cells = (int(m[1]), int(m[2]), float(m[3]), float(m[4]), float(m[5]), float(m[6]))
            continue
        m = POWER_RE.match(line)
        if m:
            power[m[1]] = float(m[2])
            continue
        fail(f"{path}:{n}: unparsed line: {line}")
    if not slacks:
        fail(f"{path}: no slack lines")
    if cells is None:
        fail(f"{path}: no cell line")
    if not power:
        fail(f"{path}: no power lines")
    return slacks, cells, power


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--cfg", required=True, help="configuration name, for the heading")
    ap.add_argument("--unit", required=True, help="unit laid out, for the heading")
    ap.add_argument("reports", type=pathlib.Path, help="the flow's reports folder")
    ap.add_argument("logs", type=pathlib.Path, help="the flow's logs folder")
    args = ap.parse_args()

    slacks, cells, power = parse_pnr(args.reports / "acg_pnr.rpt")
    corners = sorted({s[0] for s in slacks}, reverse=True)
    if set(power) != set(corners):
        fail(f"power corners {sorted(power)} differ from slack corners {corners}")

    route_log_path = args.logs / "5_2_route.log"
    route_log = read(route_log_path)
    drc = int(last(route_log, DRT_VIOL_RE, route_log_path, "router violation count")[1])
    ant_net = int(last(route_log, ANT_NET_RE, route_log_path, "antenna net violations")[1])
    ant_pin = int(last(route_log, ANT_PIN_RE, route_log_path, "antenna pin violations")[1])
    # The router's DRC report lists the violations left after its last iteration (empty when
    # none); the route log's final count must agree with it.
    drc_path = args.reports / "5_route_drc.rpt"
    if drc_path.is_file():
        entries = sum(1 for line in read(drc_path) if DRC_ENTRY_RE.match(line))
        if entries != drc:
            fail(f"{drc_path}: {entries} violations, the route log says {drc}")
    elif drc:
        fail(f"missing report {drc_path} ({drc} violations in the route log)")
    read(args.logs / "6_report.log")

    n_cells, macros, area, core, die, util = cells
    print(f"make pnr UNIT={args.unit}, {args.cfg} configuration: ASAP7, after detailed "
          f"routing, propagated clocks, ps")
    print(f"cells {n_cells} (RAM macros {macros}), cell area {area:.1f} um2, core "
          f"{core:.1f} um2, die {die:.1f} um2, utilization {util:.1f}%")
    print(f"router DRC violations {drc}, antenna violations {ant_net} nets {ant_pin} pins")
    for c in corners:
        print(f"power {c} {power[c] * 1e3:.3f} mW")
    print()
    print(f"{'corner':6} {'group':13} {'check':5} {'endpoints':>9} {'worst':>9} {'tns':>11} "
          f"{'status':>6}")
    failing = 0
    for c, g, check, n, worst, tns in slacks:
        if worst is None:
            print(f"{c:6} {g:13} {check:5} {n:9d} {'-':>9} {'-':>11} {'-':>6}")
            continue
        bad = worst < 0
        failing += bad
        print(f"{c:6} {g:13} {check:5} {n:9d} {worst:9.1f} {tns:11.1f} "
              f"{'FAIL' if bad else 'met':>6}")
    print()
    print(f"{failing} corner, group and check rows with negative slack; {drc} DRC and "
          f"{ant_net + ant_pin} antenna violations")
    if failing or drc or ant_net or ant_pin:
        sys.exit(2)


if __name__ == "__main__":
    main()
