"""pytest hooks: put the testbench packages on the path, and print the closing
'N passed, N failed' line after pytest's own summary."""

import sys
from pathlib import Path

_DV = Path(__file__).resolve().parents[1]
for _p in (str(_DV), str(_DV / "tests")):
    if _p not in sys.path:
        sys.path.insert(0, _p)

_COUNTS = {}
_FIGURES = []
# Lines that tests print with a measured throughput or latency figure; they are collected from
# each test's captured output and listed at the end of the run.
_FIGURE_TAGS = (
    "SBUF READ RATE",
    "SBUF B2B",
    "LANE_B2B",
    "SCHED_LOAD",
    "TRK_BURST",
    "TRK_PULLIN",
    "CHAN_TRAFFIC",
    "W utilization",
    "TOP_TRK_MEAS",
    "TOP_LOAD_MEAS",
    "LOCK_RATE",
    "LOCK_CN0",
    "TOP_TRK_LOCK",
    "ACQ_MEAS",
    "TOP_HO_MEAS",
    "TOP_ACQ_MEAS",
    "TOP_HO_RACE",
    "TOP_LOAD_CLOSE",
    "TOP_PERF_MEAS",
)


def pytest_runtest_logreport(report):
    if report.when != "call":
        return
    for _, text in report.sections:
        for line in text.splitlines():
            if any(tag in line for tag in _FIGURE_TAGS):
                # drop the simulator's time and logger prefix
                figure = line.split("]: ", 1)[-1].strip()
                _FIGURES.append(f"{report.nodeid.split('::')[-1]}: {figure}")


def pytest_terminal_summary(terminalreporter):
    stats = terminalreporter.stats
    _COUNTS["passed"] = len(stats.get("passed", []))
    _COUNTS["failed"] = len(stats.get("failed", [])) + len(stats.get("error", []))
    _COUNTS["xfailed"] = len(stats.get("xfailed", []))


def pytest_unconfigure(config):
    if _FIGURES:
        print("\nMeasured figures:")
        for line in sorted(set(_FIGURES)):
            print(f"  {line}")
    if _COUNTS:
        line = f"{_COUNTS['passed']} passed, {_COUNTS['failed']} failed"
        if _COUNTS["xfailed"]:
            line += f", {_COUNTS['xfailed']} skipped"
        print(f"\n{line}")
