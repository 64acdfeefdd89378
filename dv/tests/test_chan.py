"""Channel-unit (acg_chan) tests: each configuration builds dv/tb/acg_chan_tb.sv once and
runs each cocotb test module of dv/tests/chan/ as its own pytest case on that one
build (fixed seeds, random
initial state, assertions on). Loads, write-backs, register answers and handovers are
checked against acg_model.chan; the traffic module prints the measured host wait and load
times (line CHAN_TRAFFIC), the commit-load module the worst load time with a commit against
the other lane's load, host reads and engine reads (line CHAN_LOAD_COMMIT)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package
sys.path.insert(0, str(Path(__file__).resolve().parent / "chan"))  # the cocotb modules

from acg_runner import run_tb  # noqa: E402

CHAN_TESTS = [
    "chan_shadow",
    "chan_own",
    "chan_prop",
    "chan_load_commit",
    "chan_fingers",
]


def chan_sources():
    return ["rtl/lane/acg_lane_pkg.sv", "rtl/chan/chan.f", "dv/tb/acg_chan_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", CHAN_TESTS)
def test_chan(module, cfg):
    run_tb(module, "acg_chan_tb", chan_sources(), module, cfg=cfg, seed=71)


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_chan_traffic(cfg):
    run_tb("chan_traffic", "acg_chan_tb", chan_sources(), "chan_traffic", cfg=cfg, seed=71)
