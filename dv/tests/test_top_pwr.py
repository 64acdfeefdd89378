"""Top-level power-control and snapshot tests: acg_top through dv/tb/acg_tb_top.sv with its
protocol checkers (the Q-Channel checker on in every case), RF ports driven with model
signals, registers over AXI4-Lite and the rings in a cocotbext-axi memory; epoch records are
checked bit-exactly against dv/acg_model/top.py with the idle gaps of dv/acg_model/pwr.py and
snapshot records against the front-end and sample-buffer models (fixed seeds, random initial
state, assertions on, cycle watchdog). Each module prints its measurements on lines starting
with TOP_PWR_MEAS. A module fails when the function it tests is not in acg_top (a check that
cannot run fails)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

BOTH = ["main", "small"]
MODULES = [
    ("top_pwr.top_pwr_qch_idle", BOTH),
    ("top_pwr.top_pwr_qch_track", BOTH),
    ("top_pwr.top_pwr_qch_job", BOTH),
    ("top_pwr.top_pwr_qch_err", BOTH),
    ("top_pwr.top_pwr_qch_deny", BOTH),
    ("top_pwr.top_pwr_qch_pending", BOTH),
    ("top_pwr.top_pwr_duty", BOTH),
    ("top_pwr.top_pwr_cg", BOTH),
    ("top_pwr.top_pwr_cg_test_mode", BOTH),
    ("top_pwr.top_pwr_cg_dma", BOTH),
    ("top_pwr.top_pwr_lane_skip", ["small"]),
    ("top_pwr.top_pwr_lane_overrun", ["small"]),
    ("top_pwr.top_pwr_reset_qch", BOTH),
    ("top_pwr.top_pwr_reset_duty", BOTH),
    ("top_pwr.top_snap_host", BOTH),
    ("top_pwr.top_snap_trig", BOTH),
    ("top_pwr.top_snap_stop", BOTH),
    ("top_pwr.top_snap_drop", BOTH),
    ("top_pwr.top_snap_cont", BOTH),
    ("top_pwr.top_pwr_reset_snap", BOTH),
]
# Failing cases kept in the suite, each with its line in doc/known_issues.rst (Failing tests).
KNOWN_FAILING = {}
CASES = [pytest.param(m, c, id=f"{m.split('.')[-1]}-{c}",
                      marks=[pytest.mark.xfail(reason=KNOWN_FAILING[m], strict=False)]
                      if m in KNOWN_FAILING else [])
         for m, cfgs in MODULES for c in cfgs]


@pytest.mark.parametrize("module,cfg", CASES)
def test_top_pwr(module, cfg):
    run_tb(module, "acg_tb_top", SOURCES, module, cfg=cfg, seed=71)
