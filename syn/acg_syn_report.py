#!/usr/bin/env python3
"""Per-unit synthesis figures from the OpenROAD flow's reports.

For each synthesized design (acg_top or one unit) reads, in its reports folder of the
flow: acg_units.rpt (written after floorplan-stage timing repair by
syn/acg_unit_report.tcl), synth_stat.txt (Yosys) and 2_floorplan_final.rpt (OpenROAD).
Prints per unit its cells, flops and RAM macros, and per unit and path group the setup
endpoints, worst slack and total negative slack, in ps. With --area-only (a run that stops
after synthesis) the per-unit cells, flops and macros come from the per-module sections of
synth_stat.txt instead, and no timing is printed. Fails on a missing report, a line of
acg_units.rpt or of a module section it cannot parse, or a figure it cannot find.
"""

import argparse
import pathlib
import re
import sys

UNIT_RE = re.compile(r"^unit (\S+) cells (\d+) flops (\d+) macros (\d+)$")
SLACK_RE = re.compile(
    r"^slack (\S+) (\S+) endpoints (\d+) worst (-?[\d.]+) tns (-?[\d.]+)$")
STAT_CELLS_RE = re.compile(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?cells$")
STAT_AREA_RE = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\S+?)':\s+([\d.]+)")
STAT_MOD_RE = re.compile(r"^=== (.+) ===$")
STAT_CELL_RE = re.compile(r"^\s*(\d+)\s+[\d.eE+-]+\s+(\S+)$")
FLOP_RE = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MACRO_RE = re.compile(r"^fake(ram|regfile)")
# Unit of a kept module of acg_top, from the instance path in its name (as in
# syn/acg_unit_report.tcl); a unit synthesized alone is one unit apart from a lane's code
# generator.
TOP_UNITS = [
    (r"g_lane\[\d+\]\.u_lane\.u_codegen$", "codegen"),
    (r"u_code_ram$", "code_ram"),
    (r"g_lane\[\d+\]\.u_lane$", "lane"),
    (r"g_fe\[\d+\]\.u_fe$", "fe"),
    (r"u_timebase$", "timebase"),
    (r"u_(sbuf|chan|sched|trk|lock|acq|jobq|dma|regs)$", None),
    # modules kept as their own hierarchy inside a unit (the post-integrator's sections)
    (r"u_acq\.\S+$", "acq"),
    (r"u_(smp|core)_demux$", "regs"),
    (r"u_rst_[a-z]+$", "common"),
    (r"u_snap$", "sbuf"),
    (r"u_spec$", "sbuf"),
    (r"u_pwr_core$", "pwr_core"),
    (r"(g_cg_[a-z]+\[\d+\]\.u_cg|u_cg_[a-z_]+)$", "common"),
]
TNS_RE = re.compile(r"^tns max (-?[\d.eE+-]+)$")
WNS_RE = re.compile(r"^wns max (-?[\d.eE+-]+)$")


def fail(msg):
    print(f"acg_syn_report: {msg}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def parse_units(path):
    units = {}
    slacks = []
    for n, line in enumerate(read(path), 1):
        if line.startswith("#") or not line.strip():
            continue
        m = UNIT_RE.match(line)
        if m:
            units[m[1]] = tuple(int(x) for x in m.groups()[1:])
            continue
        m = SLACK_RE.match(line)
        if m:
            if m[1] not in units:
                fail(f"{path}:{n}: slack line for unknown unit {m[1]}")
            slacks.append((m[1], m[2], int(m[3]), float(m[4]), float(m[5])))
            continue
        fail(f"{path}:{n}: unparsed line: {line}")
    if not units or not slacks:
        fail(f"{path}: no unit or slack lines")
    if units.get("other", (0, 0, 0))[0]:
        fail(f"{path}: {units['other'][0]} cells not attributed to a unit")
    return units, slacks


def unit_of_module(mod, run):
    if run != "top":
        return "codegen" if mod == "acg_codegen$acg_lane.u_codegen" else run
    if mod == "acg_top":
        return "top"
    m = re.match(r"^acg_\w+\$acg_top\.(\S+)$", mod)
    if m:
        for regex, unit in TOP_UNITS:
            u = re.match(regex, m[1])
            if u:
                return unit or u[1]
    fail(f"module {mod} is not a unit of acg_top")
    return None


def parse_stat_units(path, run):
    """Cells, flops and macros per unit from the per-module sections of synth_stat.txt."""
    units = {}
    unit = None
    for n, line in enumerate(read(path), 1):
        m = STAT_MOD_RE.match(line)
        if m:
            unit = None if m[1] == "design hierarchy" else unit_of_module(m[1], run)
            if unit:
                units.setdefault(unit, [0, 0, 0])
            continue
        if unit is None:
            continue
        m = STAT_CELLS_RE.match(line)
        if m:
            units[unit][0] += int(m[1])
            continue
        m = STAT_CELL_RE.match(line)
        if m and m[2] not in ("submodules", "wires", "wire", "bits", "ports", "port"):
            units[unit][1] += int(m[1]) if FLOP_RE.match(m[2]) else 0
            units[unit][2] += int(m[1]) if MACRO_RE.match(m[2]) else 0
    if not units:
        fail(f"{path}: no module sections")
    return {u: tuple(v) for u, v in units.items()}


def find(path, regex, what):
    found = [m for m in map(regex.match, read(path)) if m]
    if not found:
        fail(f"{path}: {what} not found")
    return found


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--cfg", required=True, help="configuration name, for the heading")
    ap.add_argument("--area-only", action="store_true",
                    help="runs stopped after synthesis: cells, flops and macros only")
    ap.add_argument("runs", nargs="+", metavar="NAME=REPORTS_DIR",
                    help="synthesized design and the flow's reports folder")
    args = ap.parse_args()

    if args.area_only:
        print(f"make synth, {args.cfg} configuration: ASAP7, after synthesis (Yosys), area only")
    else:
        print(f"make synth, {args.cfg} configuration: ASAP7, floorplan stage, setup at the "
              f"slow corner (WC), ps")
    rows = []
    slack_rows = []
    for run in args.runs:
        name, sep, folder = run.partition("=")
        if not sep:
            fail(f"argument {run} is not NAME=REPORTS_DIR")
        reports = pathlib.Path(folder)
        stat = reports / "synth_stat.txt"
        # Yosys prints the whole design's figures last, after the per-module statistics.
        stat_cells = int(find(stat, STAT_CELLS_RE, "cell count")[-1][1])
        area = float(find(stat, STAT_AREA_RE, "chip area")[-1][2])
        if args.area_only:
            units = parse_stat_units(stat, name)
            total = sum(v[0] for v in units.values())
            if total != stat_cells:
                fail(f"{stat}: unit cells add up to {total}, not {stat_cells}")
            print(f"{name}: synthesis {stat_cells} cells, {area:.1f} um2")
            rows += [(name, u, c, f, m) for u, (c, f, m) in units.items() if c]
            continue
        units, slacks = parse_units(reports / "acg_units.rpt")
        fp = reports / "2_floorplan_final.rpt"
        tns = float(find(fp, TNS_RE, "tns")[0][1])
        wns = float(find(fp, WNS_RE, "wns")[0][1])
        print(f"{name}: synthesis {stat_cells} cells, {area:.1f} um2; floorplan report "
              f"(all path groups, recovery included) wns {wns:.1f} tns {tns:.1f}")
        for u, (c, f, m) in units.items():
            if c:
                rows.append((name, u, c, f, m))
        slack_rows += [(name,) + s for s in slacks]

    print()
    print(f"{'run':9} {'unit':9} {'cells':>8} {'flops':>7} {'macros':>6}")
    for name, u, c, f, m in rows:
        print(f"{name:9} {u:9} {c:8d} {f:7d} {m:6d}")
    if args.area_only:
        return
    print()
    print("setup slack per unit and path group (data endpoints; cdc: bounded crossings)")
    print(f"{'run':9} {'unit':9} {'group':9} {'endpoints':>9} {'worst':>9} {'tns':>12} "
          f"{'status':>6}")
    failing = 0
    for name, u, g, e, w, t in slack_rows:
        status = "FAIL" if w < 0 else "met"
        failing += w < 0
        print(f"{name:9} {u:9} {g:9} {e:9d} {w:9.1f} {t:12.1f} {status:>6}")
    print()
    print(f"{failing} unit and path-group rows with negative setup slack")


if __name__ == "__main__":
    main()
