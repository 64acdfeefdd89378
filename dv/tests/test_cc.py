"""Common cells: each test builds one wrapper of dv/tb and runs one cocotb module of
dv/tests/cc (plain cocotb). The cells do not depend on the block configuration; each test runs
the parameter sets that the design uses."""

import pytest

from acg_runner import run_tb

COMMON = "rtl/common/common.f"


@pytest.mark.parametrize("depth", [4, 8])
def test_fifo_async(depth):
    run_tb(f"cc_fifo_async_d{depth}", "acg_cc_fifo_async_tb",
           [COMMON, "dv/tb/acg_cc_fifo_async_tb.sv"], "cc.cc_fifo_async",
           parameters={"WIDTH": 16, "DEPTH": depth}, seed=11,
           extra_env={"CC_DEPTH": str(depth)})


@pytest.mark.parametrize("depth", [1, 4])
def test_fifo_sync_skid(depth):
    """acg_fifo_sync at DEPTH and acg_skid share one wrapper and one simulation."""
    run_tb(f"cc_fifo_sync_d{depth}", "acg_cc_fifo_sync_tb",
           [COMMON, "dv/tb/acg_cc_fifo_sync_tb.sv"], "cc.cc_fifo_sync,cc.cc_skid",
           parameters={"WIDTH": 24, "DEPTH": depth}, seed=21,
           extra_env={"CC_DEPTH": str(depth)})


def test_sync_pulse():
    run_tb("cc_sync_pulse", "acg_cc_sync_pulse_tb", [COMMON, "dv/tb/acg_cc_sync_pulse_tb.sv"],
           "cc.cc_sync_pulse", seed=31)


@pytest.mark.parametrize("n", [2, 5])
def test_arb_rr(n):
    run_tb(f"cc_arb_rr_n{n}", "acg_cc_arb_rr_tb", [COMMON, "dv/tb/acg_cc_arb_rr_tb.sv"],
           "cc.cc_arb_rr", parameters={"N": n}, seed=41, extra_env={"CC_N": str(n)})


def test_reg_bridge():
    run_tb("cc_reg_bridge", "acg_cc_reg_bridge_tb", [COMMON, "dv/tb/acg_cc_reg_bridge_tb.sv"],
           "cc.cc_reg_bridge", parameters={"ALIVE_CYCLES": 4}, seed=51)


# (NUM_W, DEN_W, Q_W, FRAC): the loop engine's and the lock unit's uses (formats chapter,
# divider parameters). II: 0 the pipelined acg_div, 8 acg_div_iter at the loop engine's and the
# lock unit's start interval.
DIV_SETS = {"dll": (27, 27, 17, 15), "cn0": (33, 32, 17, 10), "mu": (17, 16, 33, 16)}


@pytest.mark.parametrize("ii", [0, 8])
@pytest.mark.parametrize("pset", list(DIV_SETS))
def test_div(pset, ii):
    num_w, den_w, q_w, frac = DIV_SETS[pset]
    run_tb(f"cc_div_{pset}_ii{ii}", "acg_cc_div_tb", [COMMON, "dv/tb/acg_cc_div_tb.sv"],
           "cc.cc_div",
           parameters={"NUM_W": num_w, "DEN_W": den_w, "Q_W": q_w, "FRAC": frac, "II": ii},
           seed=61, extra_env={"CC_FRAC": str(frac), "CC_II": str(ii)})


# (IN_W, ITER, PH_W, GUARD): the cell's default and the loop engine's (formats chapter)
CORDIC_SETS = {"w16": (16, 16, 16, 2), "trk": (24, 16, 16, 2)}


@pytest.mark.parametrize("pset", list(CORDIC_SETS))
def test_cordic(pset):
    in_w, iters, ph_w, guard = CORDIC_SETS[pset]
    run_tb(f"cc_cordic_{pset}", "acg_cc_cordic_tb", [COMMON, "dv/tb/acg_cc_cordic_tb.sv"],
           "cc.cc_cordic", parameters={"IN_W": in_w, "ITER": iters, "PH_W": ph_w,
                                       "GUARD": guard}, seed=71,
           extra_env={"CC_ITER": str(iters), "CC_GUARD": str(guard)})


# (SP_WORDS, SP_WIDTH, TP_WORDS, TP_WIDTH): the sample-buffer bank and DMA staging shapes of
# the two configurations, and odd shapes that need depth banks and padded width slices
RAM_SETS = {"main": (2048, 64, 64, 128), "small": (2048, 32, 16, 128),
            "odd": (100, 50, 512, 100)}
ASAP7 = ["rtl/common/tech/asap7/asap7.f", "rtl/common/tech/asap7/models/models.f"]


# Each shape with the ASAP7 macro mapping, and the main shapes also behavioral
RAM_RUNS = [("main", 0), ("main", 1), ("small", 1), ("odd", 1)]


@pytest.mark.parametrize("pset,asap7", RAM_RUNS)
def test_ram(pset, asap7):
    sp_words, sp_width, tp_words, tp_width = RAM_SETS[pset]
    srcs = [COMMON] + (ASAP7 if asap7 else []) + ["dv/tb/acg_cc_ram_tb.sv"]
    run_tb(f"cc_ram_{pset}_asap7{asap7}", "acg_cc_ram_tb", srcs, "cc.cc_ram",
           parameters={"SP_WORDS": sp_words, "SP_WIDTH": sp_width, "TP_WORDS": tp_words,
                       "TP_WIDTH": tp_width}, seed=81,
           defines={"ACG_ASAP7": 1} if asap7 else None,
           extra_env={"CC_SP_WORDS": str(sp_words), "CC_TP_WORDS": str(tp_words),
                      "CC_ASAP7": str(asap7)})
