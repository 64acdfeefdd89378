"""Acquisition job queue (acg_jobq) unit tests: each configuration builds dv/tb/acg_jobq_tb.sv
once and runs each cocotb test module of dv/tests/jobq/ as its own pytest case on that one
build (fixed seeds, random
initial state, assertions on). The testbench plays the acquisition engine and the channel
unit's handover port; every start, job, handover request and record is checked against the
model (dv/acg_model/jobq.py)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

JOBQ_TESTS = [
    "jobq.jobq_order",
    "jobq.jobq_cancel_abort",
    "jobq.jobq_locked",
    "jobq.jobq_quiesce",
    "jobq.jobq_reset",
    "jobq.jobq_regerr",
    "jobq.jobq_pending",
]


def jobq_sources():
    return ["rtl/jobq/jobq.f", "dv/tb/acg_jobq_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", JOBQ_TESTS)
def test_jobq(module, cfg):
    run_tb(module, "acg_jobq_tb", jobq_sources(), module, cfg=cfg, seed=73)


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("jobq", "acg_jobq_tb", jobq_sources(), ",".join(modules), cfg=cfg, seed=73)
