"""Tracking-loop engine (acg_trk) unit tests: each configuration builds dv/tb/acg_trk_tb.sv once
and runs each cocotb test module of dv/tests/trk/ as its own pytest case on that one
build (fixed seeds, random
initial state, assertions on). The burst module prints the epoch-close-to-write-back latency
and the initiation interval (line TRK_BURST); the pull-in module prints the closed-loop
figures (line TRK_PULLIN)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

TRK_TESTS = [
    "trk.trk_regs",
    "trk.trk_commit",
    "trk.trk_random",
    "trk.trk_burst",
    "trk.trk_aid_ovr",
    "trk.trk_pullin",
]


def trk_sources():
    return ["rtl/lane/acg_lane_pkg.sv", "rtl/trk/trk.f", "dv/tb/acg_trk_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", TRK_TESTS)
def test_trk(module, cfg):
    run_tb(module, "acg_trk_tb", trk_sources(), module, cfg=cfg, seed=91)


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("trk", "acg_trk_tb", trk_sources(), ",".join(modules), cfg=cfg, seed=91)
