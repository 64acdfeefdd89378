"""make test-seeds: the randomized cases (dv/tests/conftest.py, _SEED_CASES) with N new seeds.

The N seeds are drawn from the fixed base BASE (the same N always gives the same list, which is
printed). First one build-only pass builds every testbench model of the set (the build does
not depend on the seed, so every seed runs the same models); then each seed runs the whole set
in a pytest run of its own with ACG_SEED=<seed> (dv/acg_seed.py: the runner's Verilator and
cocotb seeds and the environments' random generators), JOBS seeds at a time, one case at a
time each. Prints one line per failing (case, seed) with the failure's first line, one line per
seed, and a summary; fails when a build, a case or a seed's run fails, when a seed's results
file is missing or unparsed, or when a seed ran fewer cases than the set holds. Logs and JUnit
files in build/seeds.

Usage: acg_seeds.py N [--jobs J] [--timeout S]
"""

import argparse
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
OUT = ROOT / "build" / "seeds"
BASE = 20261220  # fixed base of the seed list
PYTEST = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q"]


def seed_list(n):
    """N distinct seeds in 1 .. 2^31 - 1 drawn from BASE."""
    rng = np.random.default_rng(BASE)
    out = []
    while len(out) < n:
        s = int(rng.integers(1, 2**31))
        if s not in out:
            out.append(s)
    return out


def env_for(**extra):
    env = dict(os.environ)
    env.pop("ACG_SEED", None)
    env.pop("ACG_BUILD_ONLY", None)
    env["ACG_SUITE"] = "seeds"
    env.update(extra)
    return env


def count_cases():
    """The number of cases of the set, from a collection run."""
    res = subprocess.run(PYTEST + ["--collect-only", "dv/tests"], cwd=ROOT, env=env_for(),
                         capture_output=True, text=True)
    for line in res.stdout.splitlines():
        if " tests collected" in line or " test collected" in line:
            return int(line.split("/")[0].split()[0])
    raise RuntimeError(f"test-seeds: collection failed:\n{res.stdout[-3000:]}{res.stderr[-2000:]}")


def run_seed(seed, timeout):
    """One seed's run; returns (seed, results, problem): results as [(case, failure text or
    None)], problem a text when the run itself failed (time-out, no or unparsed results)."""
    xml = OUT / f"seed_{seed}.xml"
    log = OUT / f"seed_{seed}.log"
    xml.unlink(missing_ok=True)
    t0 = time.time()
    with open(log, "w") as fh:
        try:
            proc = subprocess.run(PYTEST + [f"--junitxml={xml}", "dv/tests"], cwd=ROOT,
                                  env=env_for(ACG_SEED=str(seed)), stdout=fh,
                                  stderr=subprocess.STDOUT, timeout=timeout)
            rc = proc.returncode
        except subprocess.TimeoutExpired:
            return seed, [], f"time-out after {timeout} s (log {log.relative_to(ROOT)})", 0.0
    secs = time.time() - t0
    if not xml.exists():
        return seed, [], f"no results file, pytest exit {rc} (log {log.relative_to(ROOT)})", secs
    try:
        tree = ET.parse(xml)
    except ET.ParseError as exc:
        return seed, [], f"results file unparsed: {exc}", secs
    results = []
    for tc in tree.iter("testcase"):
        name = f"{tc.get('classname', '').replace('.', '/')}.py::{tc.get('name')}"
        name = name.replace("dv/tests/", "")
        bad = [c for c in tc if c.tag in ("failure", "error")]
        skipped = [c for c in tc if c.tag == "skipped"]
        if bad:
            text = (bad[0].get("message") or bad[0].text or bad[0].tag).strip().splitlines()
            results.append((name, text[0][:200] if text else bad[0].tag))
        elif skipped:
            results.append((name, "skipped"))
        else:
            results.append((name, None))
    problem = None
    if rc not in (0, 1):
        problem = f"pytest exit {rc} (log {log.relative_to(ROOT)})"
    return seed, results, problem, secs


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("n", help="number of seeds")
    ap.add_argument("--jobs", type=int, default=2, help="seeds at a time")
    ap.add_argument("--timeout", type=int, default=3600, help="seconds a seed's run")
    args = ap.parse_args()
    if not args.n.isdigit() or int(args.n) < 1:
        print(f"test-seeds: N={args.n!r}: give the number of seeds (make test-seeds N=20)")
        return 1
    seeds = seed_list(int(args.n))
    OUT.mkdir(parents=True, exist_ok=True)
    ncases = count_cases()
    print(f"test-seeds: {len(seeds)} seeds from base {BASE}: {' '.join(map(str, seeds))}")
    print(f"test-seeds: {ncases} randomized cases a seed (dv/tests/conftest.py, _SEED_CASES)")
    t0 = time.time()
    build_log = OUT / "build.log"
    with open(build_log, "w") as fh:
        res = subprocess.run(PYTEST + ["-n", str(args.jobs), "dv/tests"], cwd=ROOT,
                             env=env_for(ACG_BUILD_ONLY="1"), stdout=fh,
                             stderr=subprocess.STDOUT)
    if res.returncode != 0:
        print(build_log.read_text()[-4000:])
        print(f"test-seeds: a testbench build failed (log {build_log.relative_to(ROOT)})")
        return 1
    print(f"test-seeds: models built in {time.time() - t0:.0f} s")
    fails = []
    problems = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for seed, results, problem, secs in pool.map(lambda s: run_seed(s, args.timeout),
                                                     seeds):
            bad = [(c, t) for c, t in results if t is not None]
            for case, text in bad:
                print(f"test-seeds: FAIL {case} seed {seed}: {text}")
                fails.append((case, seed))
            if problem is None and len(results) != ncases:
                problem = f"{len(results)} of {ncases} cases ran"
            if problem:
                print(f"test-seeds: seed {seed}: {problem}")
                problems.append(seed)
            print(f"test-seeds: seed {seed}: {len(results) - len(bad)} passed, {len(bad)} "
                  f"failed, {secs:.0f} s", flush=True)
    failing = sorted({s for _, s in fails} | set(problems))
    print(f"test-seeds: {len(seeds)} seeds x {ncases} cases, {len(fails)} failing (case, seed) "
          f"pairs, {len(problems)} seeds whose run failed, {time.time() - t0:.0f} s in all; "
          f"failing seeds: {' '.join(map(str, failing)) or 'none'}")
    return 1 if fails or problems else 0


if __name__ == "__main__":
    sys.exit(main())
