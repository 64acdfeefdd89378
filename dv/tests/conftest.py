"""pytest hooks: put the testbench packages on the path, order the cases for the parallel
run, and print the closing 'N passed, N failed' line after pytest's own summary."""

import inspect
import os
import sys
from pathlib import Path

import pytest

_DV = Path(__file__).resolve().parents[1]
for _p in (str(_DV), str(_DV / "tests")):
    if _p not in sys.path:
        sys.path.insert(0, _p)

# Order of the cases for `make test` (pytest-xdist hands them out one at a time, in this
# order): longest first, so that the long whole-block cases do not start last. A case's expected
# run time in seconds on an unloaded core comes from the first entry of _RUN_TIME whose text is
# part of its test id, else from _DEFAULT_TIME by the kind of testbench. Only the order depends
# on these figures; they were read off a full run's per-case times.
_RUN_TIME = (
    # make test's only main-configuration top-level case: its model is the largest
    ("test_top_trk[top_trk_l5_e1-main]", 1800),
    ("test_top_intf[top_intf_dump-small]", 120),
    ("test_top_trk[top_trk_axi_err-main]", 600),
    ("test_top_trk[", 900),
    ("test_top_intf[", 900),
    ("test_top_load[top_load-main]", 900),
    ("test_top_acq[main]", 850),
    ("test_top_acq_busy[main]", 600),
    ("test_top_smp[top_smp.top_smp_stream-main]", 600),
    ("test_top_ho[top_ho_multi-small]", 600),
    ("test_top_ho[", 500),
    ("test_top_pwr[", 250),
    ("test_top_load[", 300),
    ("test_regs[regs.regs_header-main]", 300),
    ("test_acq[acq.acq_meas_long-main]", 400),
    ("test_acq[acq.acq_map_full-main]", 350),
    ("-main]", 200),
)
_DEFAULT_TIME = {"top": 150, "unit": 60}
# Cases that make test (the CI's test command) leaves out so that `.ci/run` stays within 60
# minutes on two workers: the main configuration's whole-block cases (minutes each on the
# largest model), each feature keeping its smallest-configuration case in make test; the
# main model is built for top_trk_l5_e1 alone, which needs two ports and two lanes. make
# test-long runs only these (ACG_SUITE=long), make test-full every case (ACG_SUITE=full);
# ACG_SUITE=ci (the default) every case but these.
_LONG_CASES = (
    # handover: jobs that search before any channel tracks (6 to 15 minutes each)
    "test_top_ho[top_ho_l1ca-main]",
    "test_top_ho[top_ho_multi-main]",
    "test_top_ho[top_ho_race-main]",
    # interference: C/N0 under a CW tone with and without the notch (the main whole-block
    # model and 140 epochs of 32 us)
    "test_top_intf[top_intf_cn0-main]",
    # the smallest configuration's C/N0 comparison (about 11 CPU minutes; the model predicts
    # a miss there, known issues); make test keeps top_intf_dump small for the feature
    "test_top_intf[top_intf_cn0-small]",
    "test_top_intf[top_intf_dump-main]",
    # tracking (test_top_trk keeps top_trk_l5_e1, which needs the main configuration)
    "test_top_trk[top_trk_l1ca-main]",
    "test_top_trk[top_trk_shadow_same_cycle-main]",
    "test_top_trk[top_trk_axi_err-main]",
    "test_top_trk[top_trk_lock-main]",
    # load, all channels closing together, acquisition, sample path
    "test_top_load[top_load-main]",
    "test_top_load[top_load_close-main]",
    # a context load meeting an INIT at the top level (about 500 s; the unit case
    # chan_load_commit checks the same bound in make test)
    "test_top_load[top_load_init-small]",
    "test_top_acq[main]",
    "test_top_acq_busy[main]",
    "test_top_acq_list[top_acq.top_acq_multi-main]",
    "test_top_acq_list[top_acq.top_acq_mapfull-main]",
    "test_top_acq_list[top_acq.top_acq_abort-main]",
    "test_top_acq_list[top_acq.top_acq_abort_pass-main]",
    "test_top_smp[top_smp.top_smp_stream-main]",
    "test_top_smp[top_smp.top_smp_axil_reset-main]",
    # power control and snapshots
    "test_top_pwr[top_pwr_qch_idle-main]",
    "test_top_pwr[top_pwr_qch_track-main]",
    "test_top_pwr[top_pwr_qch_job-main]",
    "test_top_pwr[top_pwr_qch_err-main]",
    "test_top_pwr[top_pwr_qch_deny-main]",
    "test_top_pwr[top_pwr_duty-main]",
    "test_top_pwr[top_pwr_cg-main]",
    "test_top_pwr[top_pwr_cg_test_mode-main]",
    "test_top_pwr[top_pwr_cg_dma-main]",
    "test_top_pwr[top_pwr_reset_qch-main]",
    "test_top_pwr[top_pwr_reset_duty-main]",
    "test_top_pwr[top_snap_host-main]",
    "test_top_pwr[top_snap_trig-main]",
    "test_top_pwr[top_snap_stop-main]",
    "test_top_pwr[top_snap_drop-main]",
    "test_top_pwr[top_pwr_reset_snap-main]",
    # registers
    "test_regs[regs.regs_reset-main]",
    "test_regs[regs.regs_rw-main]",
    "test_regs[regs.regs_irq-main]",
    "test_regs[regs.regs_err-main]",
    "test_regs[regs.regs_order-main]",
    "test_regs[regs.regs_qch-main]",
    "test_regs[regs.regs_cg-main]",
    "test_regs[regs.regs_qch_job-main]",
    "test_regs[regs.regs_header-main]",
)
# Randomized cases (make test-seeds, ACG_SUITE=seeds; README, "Build and test"): cases built
# on random stimulus or random back-pressure from the environments' generators, which ACG_SEED
# re-seeds (dv/acg_seed.py), in the smallest configuration (the main-configuration unit cases
# and the top-level cases but regs_rw are left out to keep 20 seeds within about 90 minutes
# on two workers).
_SEED_CASES = (
    "test_cc.py::test_fifo_sync_skid[1]",
    "test_cc.py::test_fifo_async[4]",
    "test_cc.py::test_reg_bridge",
    "test_sbuf.py::test_sbuf[sbuf.sbuf_random-small]",
    "test_sbuf.py::test_sbuf[sbuf.sbuf_snap_random-small]",
    "test_sbuf.py::test_sbuf[sbuf.sbuf_cancel-small]",
    "test_trk.py::test_trk[trk.trk_random-small]",
    "test_lock.py::test_lock[lock.lock_random-small]",
    "test_chan.py::test_chan_traffic[small]",
    "test_chan.py::test_chan[chan_prop-small]",
    "test_sched.py::test_sched[sched_edf-small]",
    "test_lane.py::test_lane[lane.lane_rollover-small]",
    "test_codegen.py::test_codegen[codegen.codegen_short-small]",
    "test_jobq.py::test_jobq[jobq.jobq_locked-small]",
    "test_dma.py::test_dma[dma.dma_traffic-small]",
    "test_pwr.py::test_pwr[pwr_seq-small]",
    "test_pwr.py::test_pwr[pwr_g-small]",
    "test_regs.py::test_regs[regs.regs_rw-small]",
)
_SUITES = ("ci", "long", "full", "seeds")
_TOP_FILES = ("test_top_", "test_regs.py")


def _run_time(item):
    for text, seconds in _RUN_TIME:
        if text in item.nodeid:
            return seconds
    return _DEFAULT_TIME["top" if _is_top(item) else "unit"]


def _is_top(item):
    return any(f in item.nodeid for f in _TOP_FILES)


def _cfg(item):
    callspec = getattr(item, "callspec", None)
    return callspec.params.get("cfg") if callspec else None


def _calls_runner(item):
    """Whether the case builds and runs a testbench (its test function calls run_tb)."""
    try:
        return "run_tb(" in inspect.getsource(item.function)
    except (OSError, TypeError):
        return True


def _is_long(item):
    return any(item.nodeid.endswith(text) for text in _LONG_CASES)


def pytest_collection_modifyitems(session, config, items):
    suite = os.environ.get("ACG_SUITE") or "ci"
    if suite not in _SUITES:
        raise pytest.UsageError(f"ACG_SUITE={suite}: not one of {', '.join(_SUITES)}")
    if suite == "seeds":
        other = [it for it in items if not it.nodeid.endswith(_SEED_CASES)]
        config.hook.pytest_deselected(items=other)
        items[:] = [it for it in items if it.nodeid.endswith(_SEED_CASES)]
    elif suite != "full":
        want_long = suite == "long"
        other = [it for it in items if _is_long(it) != want_long]
        if other:
            config.hook.pytest_deselected(items=other)
            items[:] = [it for it in items if _is_long(it) == want_long]
    if os.environ.get("ACG_BUILD_ONLY"):
        # Build-only pass: only cases that build a model; the first case of each test file
        # and configuration first (whole-block models, the longest builds, at the head), the
        # others after them (they find their model built or being built and skip).
        runs = [it for it in items if _calls_runner(it)]
        seen = set()
        heads = []
        for it in sorted(runs, key=lambda it: (not _is_top(it), _cfg(it) != "main", it.nodeid)):
            group = (it.path.name, _cfg(it), None if _cfg(it) else it.nodeid)
            if group not in seen:
                seen.add(group)
                heads.append(it)
        config.hook.pytest_deselected(items=[it for it in items if it not in runs])
        items[:] = heads + [it for it in runs if it not in heads]
        return
    items[:] = sorted(items, key=lambda it: (-_run_time(it), it.nodeid))


_COUNTS = {}
_FIGURES = []
# Lines that tests print with a measured throughput or latency figure; they are collected from
# each test's captured output and listed at the end of the run.
_FIGURE_TAGS = (
    "SBUF READ RATE",
    "SBUF SNAP DROP",
    "SBUF B2B",
    "LANE_B2B",
    "LANE_GATE",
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
    "TOP_PWR_MEAS",
    "QCH_MEAS",
    "SW_RECORDS",
    "CHAN_PROP",
    "PWR_SEQ",
    "SCHED_PARK",
    "SCHED_LANE_EN",
    "TOP_HO_RACE",
    "TOP_LOAD_CLOSE",
    "TOP_PERF_MEAS",
    "CHAN_LOAD_COMMIT",
    "TRK_CLOSE_ALL",
)


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    """Worker side: the CPU seconds of the case's build and simulation processes
    (acg_runner.CPU_LOG) go into its call report."""
    outcome = yield
    if call.when != "call":
        return
    import acg_runner
    rep = outcome.get_result()
    for what, sec in acg_runner.CPU_LOG:
        rep.user_properties.append((f"acg_cpu_{what}", round(sec, 1)))
    acg_runner.CPU_LOG.clear()


# nodeid -> [build CPU s, run CPU s, wall s] of the cases that built or ran a model
_CPU = {}
_CPU_LIST = 25
# Each case's line is also appended to this file as the case ends (a run stopped early still
# leaves its figures): build/cases_cpu_<suite>[_build].log, emptied at the start of a run.
_CPU_LOG = []


def pytest_sessionstart(session):
    if hasattr(session.config, "workerinput"):
        return  # a pytest-xdist worker: the controller writes the file
    suite = os.environ.get("ACG_SUITE") or "ci"
    tail = "_build" if os.environ.get("ACG_BUILD_ONLY") else ""
    path = _DV.parent / "build" / f"cases_cpu_{suite}{tail}.log"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("# build CPU s, run CPU s, wall s, outcome, case\n")
    _CPU_LOG.append(path)


def _cpu_summary():
    """The CPU time of the cases' build and simulation processes: totals and the largest."""
    if not _CPU:
        return []
    build = sum(v[0] for v in _CPU.values())
    run = sum(v[1] for v in _CPU.values())
    out = [f"\nCPU time of the cases' build and simulation processes (user and system): "
           f"builds {build / 60:.1f} min, runs {run / 60:.1f} min, {len(_CPU)} cases; the "
           f"{min(_CPU_LIST, len(_CPU))} largest (build + run, CPU s; wall s):"]
    for nid, (b, r, w) in sorted(_CPU.items(), key=lambda kv: -(kv[1][0] + kv[1][1]))[
            :_CPU_LIST]:
        out.append(f"  {b + r:8.1f}  (build {b:7.1f}, run {r:7.1f}; wall {w:7.1f})  "
                   f"{nid.split('::')[-1]}")
    return out


def pytest_runtest_logreport(report):
    if report.when != "call":
        return
    cpu = {k[len("acg_cpu_"):]: v for k, v in report.user_properties
           if isinstance(k, str) and k.startswith("acg_cpu_")}
    if cpu:
        _CPU[report.nodeid] = [cpu.get("build", 0.0), cpu.get("run", 0.0), report.duration]
        if _CPU_LOG:
            with open(_CPU_LOG[0], "a") as fh:
                fh.write(f"{cpu.get('build', 0.0):.1f} {cpu.get('run', 0.0):.1f} "
                         f"{report.duration:.1f} {report.outcome} {report.nodeid}\n")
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
    for line in _cpu_summary():
        print(line)
    if _FIGURES:
        print("\nMeasured figures:")
        for line in sorted(set(_FIGURES)):
            print(f"  {line}")
    if _COUNTS and not os.environ.get("ACG_BUILD_ONLY"):
        line = f"{_COUNTS['passed']} passed, {_COUNTS['failed']} failed"
        if _COUNTS["xfailed"]:
            line += f", {_COUNTS['xfailed']} skipped"
        print(f"\n{line}")
