"""Top-level acquisition test: acg_top through dv/tb/acg_tb_top.sv with its protocol checkers,
a composite signal of several satellites plus noise from the reference model on the RF ports,
one job written into the job queue's descriptor ring over AXI4-Lite, and the 8-beat result
record in ring 1 of a cocotbext-axi memory checked bit-exactly against the models
(dv/acg_model/acq.py on the band samples of the front-end model, dv/acg_model/jobq.py for the
record). Fixed seeds, random initial state, assertions on, cycle watchdog. The modules print
their measurements on a line starting with TOP_ACQ_MEAS: top_acq_peaks two short search jobs,
top_acq_busy the throughput and busy fraction of one compute-bound job whose samples are
buffered (its own case, on the same model)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

MODULES = ["top_acq.top_acq_peaks"]
BUSY_MODULES = ["top_acq.top_acq_busy"]

# The model's NumPy runs inside the simulation: one BLAS thread.
SIM_ENV = {"OPENBLAS_NUM_THREADS": "1", "OMP_NUM_THREADS": "1"}


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_top_acq(cfg):
    run_tb("top_acq", "acg_tb_top", SOURCES, ",".join(MODULES), cfg=cfg, seed=67,
           extra_env=SIM_ENV)


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_top_acq_busy(cfg):
    run_tb("top_acq_busy", "acg_tb_top", SOURCES, ",".join(BUSY_MODULES), cfg=cfg, seed=71,
           extra_env=SIM_ENV)
