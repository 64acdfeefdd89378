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
from acg_model import codes, fe as fem, fe_intf as fi, signal as sg, smp  # noqa: E402

FE_TESTS = [
    "fe.fe_bitexact",
    "fe.fe_if",
    "fe.fe_blank",
    "fe.fe_requant",
    "fe.fe_tcap",
    "fe.fe_drop",
    "fe.fe_reset",
    "fe.fe_regs",
    "fe.fe_intf_regs",
    "fe.fe_notch_host",
    "fe.fe_notch_auto",
    "fe.fe_notch_stat",
    "fe.fe_notch_sweep",
    "fe.fe_notch_sat",
    "fe.fe_mon_spectrum",
    "fe.fe_jam",
    "fe.fe_intf_irq",
    "fe.fe_spec_dump",
    "fe.fe_bpsk_mon",
    "fe.fe_bpsk_notch",
    "fe.fe_agc",  # last: an assertion failure stops the simulation
]


CASES = [pytest.param(m, c, id=f"{m}-{c}") for m in FE_TESTS for c in ("main", "small")]


def fe_sources():
    return ["rtl/common/common.f", "rtl/fe/fe.f", "dv/tb/acg_fe_tb.sv"]


@pytest.mark.parametrize("module,cfg", CASES)
def test_fe(module, cfg):
    run_tb(module, "acg_fe_tb", fe_sources(), module, cfg=cfg, seed=11)



def test_intf_model_self_check():
    """The interference model's slow independent checks: the CORDIC against the exponential,
    the transform against numpy.fft and a float transform within the stage bound, the twiddle
    table against the mixer's, the notch's steady-state response against the analytic
    transfer function."""
    fi.self_check()


def test_bpsk_generator():
    """The narrowband (BPSK) interferer of the signal generator against its definition:
    power, constant envelope, symbol boundaries, split runs, and the periodogram's main lobe
    (centre, sinc^2 shape, first nulls at +-symbol rate, power share)."""
    sg.bpsk_self_check()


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


def test_interference_generator():
    """Tones and noise bursts of the signal generator against their definitions: a CW tone's
    power over the in-band noise power (measured in an FFT bin and in the band), two tones
    1 MHz apart at their bins, a linear sweep's instantaneous frequency from the phase
    difference, a noise burst's power and its confinement to its samples, the base noise
    unchanged by a burst, and the ideal-AGC step."""
    fs = sg.FS_PORT
    n = 1 << 16
    band = 4.092e6
    tones = [sg.Tone(1.5e6, 30.0, phase=0.3, band_hz=band),
             sg.Tone(2.5e6, 24.0, phase=1.1, band_hz=band)]
    clean = sg.composite([], n, bits=4, seed=21)
    sig = sg.composite([], n, bits=4, seed=21, interference=tones)
    jam = sig.x - clean.x
    pn = sg.inband_noise_power(1.0, band, fs)
    assert abs(pn - 2.0 * band / fs) < 1e-12
    spec = np.fft.fft(jam) / n
    for tn in tones:
        k = int(round(tn.freq_hz / fs * n))
        p_bin = np.sum(np.abs(spec[k - 2:k + 3]) ** 2)
        jn = 10 * np.log10(p_bin / pn)
        assert abs(jn - tn.jn_db) < 0.2, (tn.freq_hz, jn)
    # the measured in-band noise power of the generated noise
    spec_n = np.fft.fft(clean.x) / np.sqrt(n)
    f = np.fft.fftfreq(n, 1 / fs)
    inb = np.sum(np.abs(spec_n[np.abs(f) < band / 2]) ** 2) / n
    assert abs(10 * np.log10(inb / pn)) < 0.2, inb
    # a linear sweep: instantaneous frequency f0 + k t, 100 kHz per ms
    sw = sg.Tone(-0.8e6, 10.0, sweep_hz_s=1.0e8)
    x = sg.composite([], n, bits=4, seed=21, noise=False, interference=[sw]).x
    dphi = np.angle(x[1:] * np.conj(x[:-1]))
    t = (np.arange(n - 1) + 0.5) / fs
    assert np.max(np.abs(dphi * fs / (2 * np.pi) - sw.freq_at(t))) < 1.0
    # a noise burst: 6 dB over the whole-band noise inside its span, nothing outside; the base
    # noise is unchanged
    b = sg.NoiseBurst(start=20000, length=30000, jn_db=6.0)
    y = sg.composite([], n, bits=4, seed=21, interference=[b])
    d = y.x - clean.x
    assert np.all(d[:20000] == 0) and np.all(d[50000:] == 0)
    p = np.mean(np.abs(d[20000:50000]) ** 2) / sg.inband_noise_power(1.0, None, fs)
    assert abs(10 * np.log10(p) - 6.0) < 0.1, p
    # a run split at n0 holds the same burst samples
    y2 = sg.composite([], n - 30000, bits=4, seed=21, n0=30000, interference=[b], noise=False)
    y1 = sg.composite([], n, bits=4, seed=21, interference=[b], noise=False)
    assert np.allclose(y2.x, y1.x[30000:])
    # ideal-AGC step: per-component deviation of noise plus the two tones
    s = sg.total_sigma(1.0, tones, fs)
    assert abs(s - np.std(sig.x.real)) / s < 0.02, (s, np.std(sig.x.real))
