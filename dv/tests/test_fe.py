"""Front-end conditioner (acg_fe + acg_timebase) unit tests, and self-checks of the signal
generator and the front-end model tables.

Each configuration builds dv/tb/acg_fe_tb.sv once and runs each cocotb test module of
dv/tests/fe/ as its own pytest case on that one
build (fixed seed, random initial state, assertions on)."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402
from acg_model import codes, fe as fem, signal as sg, smp  # noqa: E402

FE_TESTS = [
    "fe.fe_bitexact",
    "fe.fe_if",
    "fe.fe_blank",
    "fe.fe_requant",
    "fe.fe_tcap",
    "fe.fe_drop",
    "fe.fe_reset",
    "fe.fe_regs",
    "fe.fe_agc",  # last: an assertion failure stops the simulation
]


def fe_sources():
    return ["rtl/common/common.f", "rtl/fe/fe.f", "dv/tb/acg_fe_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", FE_TESTS)
def test_fe(module, cfg):
    run_tb(module, "acg_fe_tb", fe_sources(), module, cfg=cfg, seed=11)



def test_codes_and_tables():
    """C/A codes against the first-chip table, Gold cross-correlation values, LFSR periods,
    the mixer table against the quarter table, sample-code round trip."""
    codes.self_check()
    a = codes.chip_to_level(codes.gps_ca(1)).astype(np.int64)
    b = codes.chip_to_level(codes.gps_ca(2)).astype(np.int64)
    cc = {int(np.dot(a, np.roll(b, k))) for k in range(1023)}
    assert cc <= {-65, -1, 63}, cc
    fem.check_tables()
    for bits, levels in ((4, range(-15, 16, 2)), (2, (-3, -1, 1, 3))):
        lv = np.array(list(levels))
        assert np.array_equal(smp.level_from_code(smp.code_from_level(lv, bits), bits), lv)


def test_signal_generator():
    """A composite of four signal types: each satellite's correlation peak is found at its
    code phase and Doppler from the quantized samples, and the 2-bit magnitude fraction
    matches the threshold at one sigma."""
    fs = sg.FS_PORT
    n = 81840  # 1 ms
    sats = [sg.gps_l1ca(7, code_phase=200.0, doppler_hz=1000.0, cn0_dbhz=52),
            sg.galileo_e1(5, code_phase=800.0, doppler_hz=-500.0, cn0_dbhz=52),
            sg.test_code_sat(1023, 3, code_phase=50.0, doppler_hz=2500.0, cn0_dbhz=52)]
    sig = sg.composite(sats, n, bits=2, seed=3)
    x = smp.level_from_code(sig.i_code, 2) + 1j * smp.level_from_code(sig.q_code, 2)
    frac = np.mean(np.abs(smp.level_from_code(sig.i_code, 2)) == 3)
    assert 0.28 < frac < 0.36, frac
    t = np.arange(n) / fs
    for s in sats:
        def corr(phase0, s=s):
            p = phase0 + s.code_rate() * t
            ci = np.floor(p).astype(np.int64)
            rep = s.components[0].chips[ci % s.code_len].astype(np.float64)
            if s.boc:
                rep = rep * np.where(p - ci < 0.5, 1.0, -1.0)
            return abs(np.sum(x * rep * np.exp(-2j * np.pi * s.doppler_hz * t)))
        peak = corr(s.code_phase)
        off = max(corr(s.code_phase + d) for d in (-37.0, 91.0, 333.0))
        assert peak > 4 * off, (s.name, peak, off)
    l5 = sg.gps_l5([1] * 13, [0] * 12 + [1], cn0_dbhz=55, doppler_hz=300.0)
    e5 = sg.galileo_e5a([1] * 14, [0] * 13 + [1], cn0_dbhz=55)
    sig5 = sg.composite([l5, e5], 20460, bits=4, seed=4)
    assert sig5.i_code.max() <= 15 and len(sig5.q_code) == 20460
