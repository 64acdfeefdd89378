"""Channel-scheduler (acg_sched) unit tests: each configuration builds dv/tb/acg_sched_tb.sv
once and runs each cocotb test module of dv/tests/sched/ as its own pytest case on that one
build (fixed seeds,
random initial state, assertions on). Decisions are checked against acg_model.sched; the
full-load module prints the measured decision figures (line SCHED_LOAD)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package
# The modules of dv/tests/sched/ are imported by their own names: a package named "sched"
# would resolve to the standard library module of that name.
sys.path.insert(0, str(Path(__file__).resolve().parent / "sched"))

from acg_runner import run_tb  # noqa: E402

SCHED_TESTS = [
    "sched_edf",
    "sched_wrap",
    "sched_load",
    "sched_park",
    "sched_lane_en",
]


def sched_sources():
    return ["rtl/lane/acg_lane_pkg.sv", "rtl/chan/acg_chan_pkg.sv", "rtl/sched/sched.f",
            "dv/tb/acg_sched_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", SCHED_TESTS)
def test_sched(module, cfg):
    run_tb(module, "acg_sched_tb", sched_sources(), module, cfg=cfg, seed=61)


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_sched_regs(cfg):
    run_tb("sched_regs", "acg_sched_tb", sched_sources(), "sched_regs", cfg=cfg, seed=61)
