"""Top-level acquisition test: acg_top through dv/tb/acg_tb_top.sv with its protocol checkers,
a composite signal of several satellites plus noise from the reference model on the RF ports,
jobs written into the job queue's descriptor ring over AXI4-Lite, and the result records
(8 + ceil(S / 2) beats) in ring 1 of a cocotbext-axi memory checked bit-exactly against the models
(dv/acg_model/acq.py on the band samples of the front-end model, dv/acg_model/jobq.py for the
record). Fixed seeds, random initial state, assertions on, cycle watchdog. The modules print
their measurements on a line starting with TOP_ACQ_MEAS: top_acq_peaks two short search jobs,
top_acq_multi several satellites each its own entry of the distinct peak list, top_acq_mapfull
a map dump dropped at ring 2's full staging, top_acq_abort a host abort during the descriptor
read-out, top_acq_abort_pass a host abort that reaches the engine in the cycle after it accepts
the job's first pass, top_acq_busy the throughput and busy fraction of one compute-bound job
whose samples are buffered (its own case, on the same model)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

MODULES = ["top_acq.top_acq_peaks"]
# one simulation each, on the same build
LIST_MODULES = ["top_acq.top_acq_multi", "top_acq.top_acq_mapfull", "top_acq.top_acq_abort",
                "top_acq.top_acq_abort_pass"]
BUSY_MODULES = ["top_acq.top_acq_busy"]

# The model's NumPy runs inside the simulation: one BLAS thread.
SIM_ENV = {"OPENBLAS_NUM_THREADS": "1", "OMP_NUM_THREADS": "1"}


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_top_acq(cfg):
    run_tb("top_acq", "acg_tb_top", SOURCES, ",".join(MODULES), cfg=cfg, seed=67,
           extra_env=SIM_ENV)


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", LIST_MODULES)
def test_top_acq_list(module, cfg):
    run_tb(module.split(".")[1], "acg_tb_top", SOURCES, module, cfg=cfg, seed=73,
           extra_env=SIM_ENV)


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_top_acq_busy(cfg):
    run_tb("top_acq_busy", "acg_tb_top", SOURCES, ",".join(BUSY_MODULES), cfg=cfg, seed=71,
           extra_env=SIM_ENV)
