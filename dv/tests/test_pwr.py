"""Core-domain power controller (acg_pwr_core) unit test: each configuration builds
dv/tb/acg_pwr_tb.sv once and runs the cocotb module of dv/tests/pwr/ as its own pytest case
(fixed seed, random initial state, assertions on). The sequencing is checked against the
power chapter with the surrounding units played by the test; pwr_g changes PWR_CTRL.G during
idles and in a run phase; pwr_pending checks work_pending and quiesce_done with a job pending. The modules print their measured figures (lines PWR_SEQ, PWR_G)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package
sys.path.insert(0, str(Path(__file__).resolve().parent / "pwr"))  # the cocotb modules

from acg_runner import run_tb  # noqa: E402

PWR_TESTS = [
    "pwr_seq",
    "pwr_g",
    "pwr_pending",
]


def pwr_sources():
    return ["rtl/regs/acg_pwr_core.sv", "dv/tb/acg_pwr_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", PWR_TESTS)
def test_pwr(module, cfg):
    run_tb(module, "acg_pwr_tb", pwr_sources(), module, cfg=cfg, seed=81)
