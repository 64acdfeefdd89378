"""Correlator-lane (acg_lane with acg_code_ram) unit tests: each configuration builds
dv/tb/acg_lane_tb.sv once and runs each cocotb test module of dv/tests/lane/ as its
own pytest case on that one build (fixed seed, random initial state, assertions on). The back-to-back module prints
the idle cycles between slots (line LANE_B2B), the idle-gating module the gated datapath clock's
edges (line LANE_GATE)."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

LANE_TESTS = [
    "lane.lane_ca",
    "lane.lane_e1",
    "lane.lane_l5e5a",
    "lane.lane_rollover",
    "lane.lane_b2b",
    "lane.lane_overrun",
    "lane.lane_idle_gate",
]


def lane_sources():
    return ["rtl/lane/acg_lane_pkg.sv", "rtl/codegen/codegen.f", "rtl/lane/lane.f",
            "dv/tb/acg_lane_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", LANE_TESTS)
def test_lane(module, cfg):
    run_tb(module, "acg_lane_tb", lane_sources(), module, cfg=cfg, seed=81)


# Slots of 16 to 20 words: the lane chapter says a context load is hidden behind a slot of
# 16 words or more; the test counts the idle cycles the lane adds between such slots.
@pytest.mark.parametrize("cfg", ["main", "small"])
def test_lane_short_slots(cfg):
    run_tb("lane_short", "acg_lane_tb", lane_sources(), "lane.lane_short_slots", cfg=cfg,
           seed=81)
