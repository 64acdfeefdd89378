"""Tracking capacity with 1 ms epochs at the top level (dv/tests/top_load/top_load_perf.py):
main configuration 64 channels at 20.46 Msps and 64 at 4.092 Msps, smallest configuration its
8 channels, over at least three epochs of every channel. Long (the main case simulates about
4.5 ms of the block and its model takes tens of minutes of Python): run by make perf, which
names this file; make test does not collect it (the file name does not start with test_).

Before the simulation the model epochs of every channel are computed in PERF_WORKERS worker
processes (default 3) into the run folder and handed to the cocotb test (ACG_PERF_MODEL)."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_env import top_load_stim as ls  # noqa: E402
from acg_model.cfg import CONFIGS  # noqa: E402
from acg_runner import ROOT, run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_perf(cfg):
    path = ROOT / "build" / "sim" / "perf" / f"model_{cfg}.pkl"
    path.parent.mkdir(parents=True, exist_ok=True)
    ls.precompute_models(path, cfg, CONFIGS[cfg], ls.PERF_CHAN_PER_BAND[cfg],
                         ls.PERF_N_EPOCHS[cfg], ls.PERF_SEED,
                         workers=int(os.environ.get("PERF_WORKERS", "3")),
                         l5_chips=ls.PERF_L5_CHIPS, ca_chips=ls.PERF_CA_CHIPS)
    run_tb("top_load_perf", "acg_tb_top", SOURCES, "top_load.top_load_perf", cfg=cfg, seed=71,
           extra_env={"ACG_PERF_MODEL": str(path)})
