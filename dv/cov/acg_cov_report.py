"""Coverage report of make coverage: per-unit line, branch and toggle coverage and the test
plan's cover points, from the data file that verilator_coverage merged.

Usage: acg_cov_report.py --merged build/coverage/merged.dat --runs build/coverage
                         --plan doc/testplan.rst [--min-line 90] [--min-branch 90]

What is counted (Verilator 5.052 data, points merged over instances, runs and both
configurations by source file, line, column, type and name; a point counts as hit when any
run hit it):
- line: the points of type line: each block of statements (o=block), each elsif and each
  case arm;
- branch: the points of type branch (the then and the else arm of every if, the two arms of
  every ?: operator) and the case arms (line points o=case: each arm a branch of its case);
- toggle: the points of type toggle (each bit of each signal, 0->1 and 1->0);
- a unit is a folder rtl/<unit>; a point of a file outside rtl/ (testbench, checkers) is not
  in the table;
- cover points: the cp_* names of the test plan; a name is hit when a cover property of that
  name has a count above zero, or a coverpoint of that name has every one of its bins hit. name[a..b] and name[x, y] in the plan
  are elements: name[k] is the cover property name_k, or the covergroup bin e<k> of the
  coverpoint name.
It fails (exit 1), after printing the whole table, on a run marker (<run>.run) without its
data file, a data line it cannot parse, a unit with no points, a unit under the minimum line
or branch figure, or a cover point of the plan that is missed or not written.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_RE = re.compile(r"^C '(.*)' (\d+)$")
# A plan cover point: cp_name, optionally followed by [a..b] or [x, y, ...].
PLAN_RE = re.compile(r"\b(cp_[a-z0-9_]+)(\[[^\]]*\])?")
PLAN_RANGE_RE = re.compile(r"\b(cp_[a-z0-9_]+_)(\d+) \.\. (cp_[a-z0-9_]+_)(\d+)\b")
GEN_INDEX_RE = re.compile(r"__BRA__(\d+|\*)__KET____DOT__([A-Za-z0-9_]+)$")


def parse_args():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--merged", required=True, help="verilator_coverage --write output")
    ap.add_argument("--runs", required=True, help="folder of the runs' .run markers and .dat")
    ap.add_argument("--plan", required=True, help="test plan (reStructuredText)")
    ap.add_argument("--min-line", type=float, default=90.0)
    ap.add_argument("--min-branch", type=float, default=90.0)
    return ap.parse_args()


def fields(key):
    """The fields of a coverage point key: \\x01name\\x02value pairs."""
    out = {}
    for part in key.split("\x01")[1:]:
        name, sep, value = part.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {part!r}")
        out[name] = value
    return out


def read_points(path, errors):
    """Return {point key tuple: count}, merged over instances and configurations."""
    points = defaultdict(int)
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        errors.append(f"{path}: not a coverage data file")
        return points
    for num, line in enumerate(text[1:], start=2):
        m = LINE_RE.match(line)
        if not m:
            errors.append(f"{path}:{num}: unparsed line: {line[:80]!r}")
            continue
        try:
            f = fields(m.group(1))
        except ValueError as exc:
            errors.append(f"{path}:{num}: {exc}")
            continue
        kind = f.get("t")
        if kind is None or "f" not in f:
            errors.append(f"{path}:{num}: point without type or file")
            continue
        src = f["f"]
        try:
            src = str(Path(src).resolve().relative_to(ROOT))
        except ValueError:
            pass
        if kind == "user":
            # cover property: its label, and the generate index when it sits in a loop
            # ('*' when the instances of the loop are merged into one point).
            idx = GEN_INDEX_RE.search(f.get("h", ""))
            key = (src, kind, f.get("o", ""), idx.group(1) if idx else None)
        elif kind == "covergroup":
            # h is <covergroup>.<coverpoint>.<bin>
            parts = f.get("h", "").split(".")
            if len(parts) < 3:
                errors.append(f"{path}:{num}: covergroup point without coverpoint and bin")
                continue
            key = (src, kind, parts[-2], parts[-1])
        else:
            key = (src, kind, f.get("l", ""), f.get("n", ""), f.get("o", ""))
        points[key] += int(m.group(2))
    return points


def plan_points(plan):
    """The cover point names of the test plan, elements expanded, in order of first mention."""
    text = plan.read_text()
    names = []

    def add(n):
        if n not in names:
            names.append(n)

    for m in PLAN_RANGE_RE.finditer(text):
        if m.group(1) == m.group(3):
            for k in range(int(m.group(2)), int(m.group(4)) + 1):
                add(f"{m.group(1)}{k}")
    for m in PLAN_RE.finditer(text):
        base, elems = m.group(1), m.group(2)
        if text[m.end(1):m.end(1) + 1] == "*" or base.endswith("_"):
            continue  # a wildcard mention (cp_weight_*): its points are named one by one
        if not elems:
            add(base)
            continue
        body = elems[1:-1]
        rng = re.fullmatch(r"\s*(\d+)\s*\.\.\s*(\d+)\s*", body)
        items = (range(int(rng.group(1)), int(rng.group(2)) + 1) if rng
                 else [e.strip() for e in body.split(",") if e.strip()])
        for k in items:
            add(f"{base}[{k}]")
    return names


def cover_hits(points):
    """{name: (count, written)} of every cover property and covergroup bin in the data."""
    hits = defaultdict(int)
    for key, count in points.items():
        if key[1] == "user":
            _, _, label, idx = key
            hits[label] += count
            if idx is not None and idx != "*":
                hits[f"{label}[{idx}]"] += count
        elif key[1] == "covergroup":
            _, _, cpoint, binname = key
            hits[f"{cpoint}.{binname}"] += count
            m = re.fullmatch(r"e(\d+)", binname)
            if m:
                hits[f"{cpoint}[{m.group(1)}]"] += count
    # A coverpoint counts as its own name only when every one of its bins is hit.
    bins = defaultdict(dict)
    for key, count in points.items():
        if key[1] == "covergroup":
            bins[key[2]][key[3]] = bins[key[2]].get(key[3], 0) + count
    for cpoint, counts in bins.items():
        hits[cpoint] = min(counts.values())
    return hits


def resolve(name, hits):
    """The count of a plan cover point, or None when no point of that name is written."""
    m = re.fullmatch(r"(cp_[a-z0-9_]+)\[(\w+)\]", name)
    cands = [name] if not m else [name, f"{m.group(1)}_{m.group(2)}"]
    found = [hits[c] for c in cands if c in hits]
    return max(found) if found else None


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    args = parse_args()
    errors = []
    runs = Path(args.runs)
    markers = sorted(runs.glob("*.run"))
    if not markers:
        errors.append(f"{runs}: no run markers (no coverage run)")
    for mk in markers:
        dat = mk.with_suffix(".dat")
        if not dat.exists():
            errors.append(f"{dat.name}: missing (the run {mk.stem} left no coverage data)")
    merged = Path(args.merged)
    points = read_points(merged, errors) if merged.exists() else {}
    if not merged.exists():
        errors.append(f"{merged}: missing")

    units = sorted(p.name for p in (ROOT / "rtl").iterdir() if p.is_dir())
    table = {u: defaultdict(lambda: [0, 0]) for u in units}
    for key, count in points.items():
        src, kind = key[0], key[1]
        parts = Path(src).parts
        if len(parts) < 3 or parts[0] != "rtl" or parts[1] not in table:
            continue
        cols = []
        if kind == "line":
            cols.append("line")
            if key[4] == "case":
                cols.append("branch")
        elif kind == "branch":
            cols.append("branch")
        elif kind == "toggle":
            cols.append("toggle")
        for col in cols:
            table[parts[1]][col][1] += 1
            table[parts[1]][col][0] += count > 0

    print(f"coverage: {len(markers)} runs, data {merged}")
    print(f"{'unit':<10} {'line':>18} {'branch':>18} {'toggle':>20}")
    low = []
    for u in units:
        row = table[u]
        cells = []
        for col in ("line", "branch", "toggle"):
            hit, total = row[col]
            cells.append(f"{pct(hit, total):6.1f}% {hit:>5}/{total:<5}")
        print(f"{u:<10} {cells[0]:>18} {cells[1]:>18} {cells[2]:>20}")
        if row["line"][1] == 0:
            errors.append(f"unit {u}: no coverage points in the data")
            continue
        for col, floor in (("line", args.min_line), ("branch", args.min_branch)):
            hit, total = row[col]
            if total and pct(hit, total) < floor:
                low.append(f"unit {u}: {col} {pct(hit, total):.1f}% under {floor:.0f}%")

    hits = cover_hits(points)
    names = plan_points(Path(args.plan))
    missed, unwritten = [], []
    print(f"cover points of the test plan: {len(names)}")
    for n in names:
        c = resolve(n, hits)
        state = "NOT WRITTEN" if c is None else ("hit" if c else "MISSED")
        print(f"  {n:<40} {state:<12} {'' if c is None else c}")
        if c is None:
            unwritten.append(n)
        elif not c:
            missed.append(n)
    print(f"cover points: {len(names) - len(missed) - len(unwritten)} hit, {len(missed)} missed, "
          f"{len(unwritten)} not written as a cover property or covergroup")
    for e in errors + low:
        print(f"coverage: FAIL: {e}")
    if missed:
        print(f"coverage: FAIL: cover points missed: {' '.join(missed)}")
    if unwritten:
        print(f"coverage: FAIL: cover points not written: {' '.join(unwritten)}")
    ok = not (errors or low or missed or unwritten)
    print(f"coverage: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
