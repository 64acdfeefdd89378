"""Top-level tracking tests: acg_top through dv/tb/acg_tb_top.sv with its protocol checkers,
RF ports driven with model signals, registers over AXI4-Lite and the epoch ring in a
cocotbext-axi memory; every epoch record is checked bit-exactly against dv/acg_model/top.py
(fixed seeds, random initial state, assertions on, cycle watchdog). Each module prints its
measurements on lines starting with TOP_TRK_MEAS. A module fails when the tracking path is not
in acg_top (a check that cannot run fails)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

# (module, configurations): the L5/E1 module needs two ports and two lanes (main only).
MODULES = [
    ("top_trk.top_trk_l1ca", ["main", "small"]),
    ("top_trk.top_trk_l5_e1", ["main"]),
    ("top_trk.top_trk_shadow_same_cycle", ["main", "small"]),
    ("top_trk.top_trk_lag_wrap", ["small"]),
    ("top_trk.top_trk_seg_restart", ["small"]),
    ("top_trk.top_trk_axi_err", ["main", "small"]),
    ("top_trk.top_trk_lock", ["main", "small"]),
    ("top_trk.top_trk_lock_restart", ["small"]),
]
CASES = [(m, c) for m, cfgs in MODULES for c in cfgs]


@pytest.mark.parametrize("module,cfg", CASES, ids=[f"{m.split('.')[-1]}-{c}" for m, c in CASES])
def test_top_trk(module, cfg):
    run_tb(module, "acg_tb_top", SOURCES, module, cfg=cfg, seed=61)
