"""Top-level closed-loop handover tests: acg_top through dv/tb/acg_tb_top.sv with its protocol
checkers; a composite RF signal from the reference model, an acquisition job with HO_EN and
VERIFY_EN submitted through the job queue's register window, the confirmed peak handed over in
hardware to a free channel from a template, the result record on ring 1 and the new channel's
epoch records on ring 0 checked bit-exactly against dv/acg_model (acquisition, job queue and
top-level tracking models) from its first record on. Each module prints its measurements on
lines starting with TOP_HO_MEAS."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

SOURCES = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
           "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]

# (module, configurations)
MODULES = [
    ("top_ho.top_ho_l1ca", ["main", "small"]),
    ("top_ho.top_ho_realtime", ["small"]),
    ("top_ho.top_ho_multi", ["main", "small"]),
    ("top_ho.top_ho_race", ["main", "small"]),
]
CASES = [(m, c) for m, cfgs in MODULES for c in cfgs]


@pytest.mark.parametrize("module,cfg", CASES, ids=[f"{m.split('.')[-1]}-{c}" for m, c in CASES])
def test_top_ho(module, cfg):
    run_tb(module, "acg_tb_top", SOURCES, module, cfg=cfg, seed=71)
