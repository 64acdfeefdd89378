"""Mutation run (make mutants): deliberate one-line RTL faults, each applied to a copy of the
tree and run against the test that must catch it.

dv/mutants/mutants.tsv holds the faults (one row each: the line's old and new text and the
catching pytest case). These are deliberate test bugs: the product never carries them, each is
written into a copy of rtl/ and dv/ under build/mutants/<id> and nowhere else.

  acg_mutants.py draw   print the candidate lines and the draw that chose the table's lines
  acg_mutants.py run    check each catching test on the unmutated tree, then run each mutant

run: a mutant is KILLED when its test fails (an assertion, a scoreboard check or the
testbench's cycle watchdog), SURVIVED when it passes, WAIVED when it survives and its row
gives a waiver reason, and ERROR when its old text does not match, its model does not build,
or the run passes the wall-clock limit (MUT_TIMEOUT seconds, default 3600). A row whose expected result reads "removed: <reason>" names a line that the product no longer
has because it was dead (the reason says why); it is not applied, and its test column names
the SymbiYosys proof of the invariant that made the line dead (sby:<file of dv/mutants>): the
row is REMOVED when that proof passes, else ERROR.
The run fails on a survivor, an error, a failing unmutated test or more than two waivers.
MUT_JOBS mutants run at a time (default 2); MUT_IDS picks rows (comma-separated ids).
"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2
COLUMNS = ["id", "draw", "file", "line", "old", "new", "kind", "cfg", "test", "expect", "waiver"]

# ---------------------------------------------------------------------------------------------
# Draw
# ---------------------------------------------------------------------------------------------
# The commit the lines were drawn at, the seed of shuf's random source, and the number of lines
# per kind. At most PER_UNIT lines of one kind come from one unit (the draw takes the shuffled
# list in order and passes over a line whose unit has its share), so the faults spread over the
# units.
DRAW_COMMIT = "9e7a388101a8b869285fccab925e381a2a06e29f"
DRAW_SEED = "acg-mutants"
DRAW_COUNT = 15
PER_UNIT = 2
# Units: the folders of rtl/ but the common cells (shared library cells, several proved by make
# formal) and the top level (instances and wiring only).
SKIP_DIRS = ("common", "top")

# A candidate is a line of a module body (after the port list, before the assertions) that
# assigns or decides: it has an assignment, an if, a case or a conditional operator, or it
# connects an instance port to an expression with an operator. Left out: comments, declarations,
# elaboration checks and generate conditions, the reset branch's test, assertions.
DECL = re.compile(r"^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|"
                  r"inout|import|genvar|function|endfunction|task|endtask|module|endmodule|"
                  r"initial|\$error|\$fatal|\$info)\b")
LOGIC = re.compile(r"\bassign\b|<=|[^=!<>]=[^=]|\bif\s*\(|\bcase\s*\(|\?")
PORT_EXPR = re.compile(r"^\.\w+\s*\((.*)\)\s*,?$")
OPERATOR = re.compile(r"[~!&|^+\-<>?{]")
NOT_LOGIC = re.compile(r"cfg_ok|\bassert\b|\bassume\b|\bcover\b|\bproperty\b|\$error|\$fatal|"
                       r"^if\s*\(!rst_ni\)\s*begin$|^(end\s+else\s+)?if\s*\(.*\)\s*begin\s*:|"
                       r"^for\s*\(genvar")
# Control logic: a line naming a handshake, state, counter, pointer, enable or flag (a part of an
# identifier between underscores, or the whole identifier); every other candidate is datapath.
CONTROL_PARTS = {
    "valid", "vld", "ready", "rdy", "state", "st", "next", "nxt", "cnt", "count", "ptr", "busy",
    "full", "empty", "req", "ack", "gnt", "grant", "take", "en", "done", "start", "stop", "pend",
    "pending", "hold", "stall", "fire", "push", "pop", "last", "first", "credit", "credits",
    "sel", "wrap", "ovr", "overrun", "idle", "run", "active", "err", "error", "irq", "go",
    "hst",
}
# A next-state assignment of a named state (an enumeration constant) is control logic too.
FSM_NEXT = re.compile(r"\b\w+_d(\[[^]]*\])?\s*=\s*[A-Z][A-Z0-9_]*\s*;")


def _git(*args):
    return subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True,
                          check=True).stdout


def kind_of(text):
    if FSM_NEXT.search(text):
        return "control"
    # Field names (after a '.') are left out: a field of a data record named like a flag
    # (start, first) is data.
    for ident in re.findall(r"(?<![.\w])[A-Za-z_][A-Za-z0-9_]*", text):
        parts = set(ident.lower().split("_")) | {ident.lower()}
        if parts & CONTROL_PARTS:
            return "control"
    return "datapath"


def candidates(path, text):
    """(line number, stripped text) of the candidate lines of one source file."""
    out = []
    in_body = False
    in_decl = False
    for num, raw in enumerate(text.splitlines(), 1):
        line = raw.split("//")[0].strip()
        if in_decl:  # a declaration over several lines (an enumeration, a parameter list)
            in_decl = not line.endswith(";")
            continue
        if not in_body:
            in_body = re.match(r"^\)\s*;", line) is not None
            continue
        if line.startswith("`ifndef SYNTHESIS") or raw.strip() == "// Assertions" or \
                line.startswith("endmodule"):
            in_body = False
            continue
        if DECL.match(line):
            in_decl = not line.endswith(";")
            continue
        if not line or NOT_LOGIC.search(line):
            continue
        port = PORT_EXPR.match(line)
        if port:
            if OPERATOR.search(port.group(1)):
                out.append((num, line))
            continue
        if LOGIC.search(line):
            out.append((num, line))
    return out


def random_source(path):
    """shuf's random source: SHA-256 of '<seed>:<n>' for n = 0, 1, ... (1 MiB)."""
    with open(path, "wb") as fh:
        for n in range(1 << 15):
            fh.write(hashlib.sha256(f"{DRAW_SEED}:{n}".encode()).digest())


def draw():
    files = [f for f in _git("ls-tree", "-r", "--name-only", DRAW_COMMIT, "rtl").split()
             if f.endswith(".sv") and not f.endswith("_pkg.sv")
             and f.split("/")[1] not in SKIP_DIRS]
    pool = {"control": [], "datapath": []}
    for f in files:
        for num, line in candidates(f, _git("show", f"{DRAW_COMMIT}:{f}")):
            pool[kind_of(line)].append(f"{f}:{num}:{line}")
    WORK.mkdir(parents=True, exist_ok=True)
    src = WORK / "random_source"
    random_source(src)
    print(f"draw: commit {DRAW_COMMIT}, shuf --random-source (seed {DRAW_SEED!r}), "
          f"{len(files)} files")
    for kind in ("control", "datapath"):
        shuffled = subprocess.run(["shuf", f"--random-source={src}"],
                                  input="\n".join(sorted(pool[kind])) + "\n",
                                  capture_output=True, text=True, check=True).stdout
        print(f"draw: {kind}: {len(pool[kind])} candidates")
        taken = {}
        order = 0
        for entry in shuffled.splitlines():
            order += 1
            unit = entry.split("/")[1]
            if taken.get(unit, 0) >= PER_UNIT:
                continue
            taken[unit] = taken.get(unit, 0) + 1
            print(f"{kind}\t{order}\t{entry}")
            if sum(taken.values()) >= DRAW_COUNT + 5:  # five spare lines a kind
                break


# ---------------------------------------------------------------------------------------------
# Run
# ---------------------------------------------------------------------------------------------
def read_table():
    rows = []
    with open(TABLE, newline="") as fh:
        lines = [ln for ln in fh if ln.strip() and not ln.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        if list(row) != COLUMNS:
            sys.exit(f"mutants: {TABLE}: columns {list(row)}, expected {COLUMNS}")
        rows.append(row)
    return rows


def pytest_args(test, cfg):
    """The catching test: a pytest node id, or a test file and a -k expression."""
    args = test.split()
    if "-k" not in args and "::" not in test:
        args += ["-k", cfg]
    return args


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for sub in ("rtl", "dv"):
        shutil.copytree(ROOT / sub, dest / sub,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build"))
    # Verilator's runtime objects do not depend on the design: share the tree's store.
    (dest / "build" / "sim").mkdir(parents=True)
    store = ROOT / "build" / "sim" / "runtime"
    store.mkdir(parents=True, exist_ok=True)
    os.symlink(store, dest / "build" / "sim" / "runtime")


def apply(dest, row):
    """Replace the row's old text by its new text in the copy; None, or the error."""
    path = dest / row["file"]
    if not path.exists():
        return f"no file {row['file']}"
    lines = path.read_text().splitlines(keepends=True)
    num = int(row["line"])
    hits = [i for i, ln in enumerate(lines) if ln.strip() == row["old"]]
    if 0 < num <= len(lines) and lines[num - 1].strip() == row["old"]:
        idx = num - 1
    elif len(hits) == 1:
        idx = hits[0]  # the line moved since the draw; its text is unique in the file
    else:
        return f"old text at line {num} does not match ({len(hits)} lines with it elsewhere)"
    indent = lines[idx][:len(lines[idx]) - len(lines[idx].lstrip())]
    lines[idx] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_pytest(tree, args, log, timeout, build_only):
    env = dict(os.environ, ACG_SUITE="full")
    env.pop("ACG_BUILD_ONLY", None)
    if build_only:
        env["ACG_BUILD_ONLY"] = "1"
    cmd = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "-n", "0"]
    cmd += ([] if build_only else ["-x"]) + args
    with open(log, "a") as fh:
        fh.write(f"$ {' '.join(cmd)}  (in {tree}, build_only={build_only})\n")
        fh.flush()
        try:
            proc = subprocess.run(cmd, cwd=tree, env=env, stdout=fh, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
    return proc.returncode


def run_case(tree, args, log, deadline):
    """'pass', 'fail' (a test failed), or an error text."""
    rc = run_pytest(tree, args, log, max(1, deadline - time.time()), True)
    if rc == "timeout":
        return "ERROR: wall-clock time-out in the build"
    if rc != 0:
        return f"ERROR: the model does not build (pytest exit {rc})"
    rc = run_pytest(tree, args, log, max(1, deadline - time.time()), False)
    if rc == "timeout":
        return "ERROR: wall-clock time-out"
    if rc == 0:
        text = Path(log).read_text()
        tail = text[text.rfind("build_only=False"):]
        if not re.search(r"\b[1-9]\d* passed\b", tail):
            return "ERROR: no test ran"
        return "pass"
    if rc == 1:
        return "fail"
    return f"ERROR: pytest exit {rc}"


def baseline(test, cfg, timeout):
    """Run the catching test on the unmutated tree (the worktree's own build folder)."""
    key = hashlib.sha1(f"{test}|{cfg}".encode()).hexdigest()[:8]
    log = WORK / "logs" / f"base_{key}.log"
    log.write_text("")
    res = run_case(ROOT, pytest_args(test, cfg), log, time.time() + timeout)
    return res, log


def prove_removed(row, log, deadline):
    """A removed row's proof (sby:<file of dv/mutants>): ('REMOVED', detail) when it passes."""
    if not row["test"].startswith("sby:"):
        return "ERROR", "a removed row names no proof (sby:<file>)"
    sby = ROOT / "dv" / "mutants" / row["test"][len("sby:"):]
    if not sby.exists():
        return "ERROR", f"no proof file {sby.relative_to(ROOT)}"
    work = WORK / f"{row['id']}_proof"
    cmd = ["sby", "-f", "-d", str(work), sby.name]
    with open(log, "a") as fh:
        fh.write(f"$ {' '.join(cmd)}  (in {sby.parent})\n")
        fh.flush()
        try:
            proc = subprocess.run(cmd, cwd=sby.parent, stdout=fh, stderr=subprocess.STDOUT,
                                  timeout=max(1, deadline - time.time()))
        except FileNotFoundError:
            return "ERROR", "sby not found"
        except subprocess.TimeoutExpired:
            return "ERROR", "wall-clock time-out in the proof"
    status = (work / "status").read_text().split()[0] if (work / "status").exists() else ""
    if proc.returncode == 0 and status == "PASS":
        return "REMOVED", f"{sby.name} PASS; {row['expect']}"
    return "ERROR", f"proof {sby.name}: {status or 'no status'} (exit {proc.returncode})"


def mutant(row, timeout):
    detail = ""
    dest = WORK / row["id"]
    log = WORK / "logs" / f"{row['id']}.log"
    log.write_text("")
    t0 = time.time()
    if row["expect"].startswith("removed"):
        status, detail = prove_removed(row, log, t0 + timeout)
        return status, detail, t0, time.time(), log
    copy_tree(dest)
    err = apply(dest, row)
    if err:
        return "ERROR", err, t0, time.time(), log
    res = run_case(dest, pytest_args(row["test"], row["cfg"]), log, t0 + timeout)
    if res == "fail":
        status = "KILLED"
        # What failed: the first assertion or check message of the run, for the line.
        text = log.read_text()
        text = text[text.rfind("build_only=False"):]
        for pat in (r"Assertion failed in (\S+)", r"\bERROR\s+\S+\s+(.*\S)", r"^E\s+(.*\S)"):
            why = re.search(pat, text, re.M)
            if why:
                detail = why.group(1)[:100]
                break
    elif res == "pass":
        status = "WAIVED" if row["waiver"].strip() else "SURVIVED"
    else:
        return "ERROR", res, t0, time.time(), log
    if not os.environ.get("MUT_KEEP"):
        shutil.rmtree(dest / "build" / "sim" / "build", ignore_errors=True)
    return status, detail if status == "KILLED" else "", t0, time.time(), log


def run():
    rows = read_table()
    ids = [i for i in os.environ.get("MUT_IDS", "").split(",") if i]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    jobs = int(os.environ.get("MUT_JOBS", "2"))
    timeout = int(os.environ.get("MUT_TIMEOUT", "3600"))
    (WORK / "logs").mkdir(parents=True, exist_ok=True)
    t_start = time.time()
    fail = False
    tests = sorted({(r["test"], r["cfg"]) for r in rows if not r["expect"].startswith("removed")})
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # The unmutated runs first (they build the worktree's own models), the mutants behind
        # them in table order; results print as each finishes in that order.
        base = [(t, pool.submit(baseline, *t, timeout)) for t in tests]
        futures = [(r, pool.submit(mutant, r, timeout)) for r in rows]
        for (test, cfg), fut in base:
            res, log = fut.result()
            ok = res == "pass"
            fail |= not ok
            print(f"mutants: unmutated {test}: {'PASS' if ok else res.upper()}"
                  f"{'' if ok else f'  (log {log.relative_to(ROOT)})'}", flush=True)
        counts = {}
        for row, fut in futures:
            status, detail, t0, t1, log = fut.result()
            counts[status] = counts.get(status, 0) + 1
            extra = f"  {detail}" if detail else ""
            if status == "WAIVED":
                extra = f"  waived: {row['waiver']}"
            print(f"mutants: {row['id']:<4} {status:<8} {row['kind']:<8} {row['cfg']:<5} "
                  f"{row['file']}:{row['line']}  {row['test']}  {t1 - t0:5.0f} s"
                  f"{extra}  (log {log.relative_to(ROOT)})", flush=True)
    waived = counts.get("WAIVED", 0)
    fail |= counts.get("SURVIVED", 0) > 0 or counts.get("ERROR", 0) > 0 or waived > MAX_WAIVED
    print(f"mutants: {len(rows)} mutants: {counts.get('KILLED', 0)} killed, "
          f"{counts.get('REMOVED', 0)} removed, "
          f"{counts.get('SURVIVED', 0)} survived, {waived} waived (at most {MAX_WAIVED}), "
          f"{counts.get('ERROR', 0)} errors; unmutated tests: {len(tests)}; "
          f"{time.time() - t_start:.0f} s; {'FAIL' if fail else 'PASS'}")
    return 1 if fail else 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("action", choices=["draw", "run"])
    args = ap.parse_args()
    if args.action == "draw":
        draw()
        return 0
    return run()


if __name__ == "__main__":
    sys.exit(main())
