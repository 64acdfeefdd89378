"""Front-end conditioner model (acg_fe) and sample time base model (acg_timebase).

Bit-exact from the front-end chapter of the specification (doc/units/fe.rst): unpack,
pulse blanking, the notch cascade and the spectrum monitor (dv/acg_model/fe_intf.py), IF
translation with the 256-entry table on the cascade output, polyphase decimating FIR (computed
here as the direct-form sum that the chapter defines), requantization with gain, shift and
saturation counts, AGC histograms with windows, packing with time tags and disc flags.

The model works on accepted samples only (numbered n = 0, 1, ... from the stream start); the
caller gives, for each accepted sample, the value of time_i at the edge that accepted it.
FIFO drops depend on the core-side timing and are applied by the scoreboard with
apply_drops().
"""

from dataclasses import dataclass, field

import numpy as np

from . import fe_intf as fi
from .smp import SMP_PER_WORD, SWord

# Register offsets (from the port's BASE).
CTRL = 0x000
CMD = 0x004
STATUS = 0x008
DECIM = 0x00C
NCO_FREQ = 0x010
BLANK_THR = 0x014
BLANK_EXT = 0x018
BLANK_WIN = 0x01C
GAIN = 0x020
APPLY_IDX = 0x024
AGC_IN_WIN = 0x028
AGC_OUT_WIN = 0x02C
AGC_IN_CNT = 0x030
AGC_OUT_CNT = 0x034
CNT_BLANK = 0x040
CNT_SAT_I = 0x044
CNT_SAT_Q = 0x048
CNT_DROP = 0x04C
CNT_WORD = 0x050
HIST_IN = 0x100
HIST_OUT = 0x140
COEF = 0x800

CTRL_EN = 1 << 0
CTRL_FMT2 = 1 << 1
CTRL_MIX_EN = 1 << 2
CTRL_BLANK_EN = 1 << 3
CMD_APPLY = 1 << 0
CMD_CLR_CNT = 1 << 1
STATUS_RUN = 1 << 0
STATUS_APPLY_BUSY = 1 << 1
STATUS_FIFO_FULL = 1 << 2
STATUS_FMT4_OK = 1 << 3

FIFO_WORDS = 4
PIPE_TO_FIFO = 10  # sample cycles from the accepting edge to the FIFO write edge

# Time base registers (from 0x18000).
TB_TIME_LO = 0x000
TB_TIME_HI = 0x004
TB_CAP_LO = 0x008
TB_CAP_HI = 0x00C
TB_CAP_CNT = 0x010

# Quarter-wave table Q[0..64] as typed in the specification.
QUARTER_SPEC = [
    127, 127, 127, 127, 126, 126, 126, 125, 125, 124, 123, 122, 122, 121, 120, 118,
    117, 116, 115, 113, 112, 111, 109, 107, 106, 104, 102, 100, 98, 96, 94, 92,
    90, 88, 85, 83, 81, 78, 76, 73, 71, 68, 65, 63, 60, 57, 54, 51,
    49, 46, 43, 40, 37, 34, 31, 28, 25, 22, 19, 16, 12, 9, 6, 3,
    0,
]


def _tables():
    k = np.arange(256)
    cos = np.floor(127 * np.cos(2 * np.pi * k / 256) + 0.5).astype(np.int64)
    sin = np.floor(127 * np.sin(2 * np.pi * k / 256) + 0.5).astype(np.int64)
    return cos, sin


COS_TAB, SIN_TAB = _tables()


def quarter_table_lookup(k):
    """COS, SIN of index k through the quarter table of the specification."""
    q = QUARTER_SPEC
    quad, i = k >> 6, k & 63
    if quad == 0:
        return q[i], q[64 - i]
    if quad == 1:
        return -q[64 - i], q[i]
    if quad == 2:
        return -q[i], -q[64 - i]
    return q[64 - i], -q[i]


def check_tables():
    """The formula tables and the typed-in quarter table agree (raises AssertionError)."""
    for k in range(256):
        assert quarter_table_lookup(k) == (COS_TAB[k], SIN_TAB[k]), f"table index {k}"


@dataclass
class FeStatic:
    """Static settings (used from the stream start)."""

    decim: int = 4
    coef: list = None  # h[m], m = 0 .. P*D-1, 12-bit signed
    fmt2: bool = False
    mix_en: bool = False
    blank_en: bool = False
    blank_win: int = 4
    agc_in_win: int = 0x1000
    agc_out_win: int = 0x400
    intf: object = None  # fe_intf.IntfStatic (None: reset values)


@dataclass
class FeDynamic:
    """Dynamic settings (working copy; changed through CMD.APPLY)."""

    nco_freq: int = 0
    thr: int = 1023
    ext: int = 0
    gain: int = 1
    shift: int = 0
    intf: object = None  # fe_intf.IntfDynamic, the notch registers (None: reset values)

    def gain_reg(self):
        return (self.gain & 0xFF) | ((self.shift & 0x1F) << 8)


@dataclass
class FeResult:
    """Everything the model predicts for one stream."""

    words: list
    out_i: np.ndarray
    out_q: np.ndarray
    blank: np.ndarray
    cnt_blank: int
    cnt_sat_i: int
    cnt_sat_q: int
    hist_in: list  # completed windows, each a 16-entry array [c * 8 + m]
    hist_out: list
    word_sample: np.ndarray  # accepted-sample number that completes each word
    y: np.ndarray = field(repr=False, default=None)  # mixer output (complex int)
    big_y: np.ndarray = field(repr=False, default=None)  # filter output (complex int)
    intf: object = None  # fe_intf.CascadeResult: cascade output, blocks, groups, events
    jam: list = None  # fe_intf.jamming() per output window
    cnt_nsat: int = 0


def coef_rows(coef, decim, taps_per_phase):
    """Coefficient RAM contents: row r, tap p = h[r + D*p] (r < D)."""
    return [[coef[r + decim * p] for p in range(taps_per_phase)] for r in range(decim)]


def unpack(codes, fmt2):
    """Component codes to (level, magnitude code m)."""
    c = np.asarray(codes, dtype=np.int64)
    s = (c >> 3) & 1
    if fmt2:
        mlev = (c >> 2) & 1
        mcode = mlev << 2
    else:
        mlev = c & 7
        mcode = mlev
    lev = np.where(s == 1, -(2 * mlev + 1), 2 * mlev + 1)
    return lev, mcode


def _piecewise(n, dyn0, updates, attr):
    """Per-sample value of a dynamic field: dyn0 before the first update's n0, etc."""
    out = np.full(n, getattr(dyn0, attr), dtype=np.int64)
    for n0, dyn in updates:
        if n0 < n:
            out[n0:] = getattr(dyn, attr)
    return out


def requantize(big, gain, shift, stored_bits):
    """Codes and saturation flags of filter outputs (arrays of equal length)."""
    t = np.array([(int(v) * int(g)) >> int(s) for v, g, s in zip(big, gain, shift)],
                 dtype=object)
    maxm = 7 if stored_bits == 4 else 1
    neg = np.array([v < 0 for v in t], dtype=bool)
    mr = np.array([(-v - 1) if v < 0 else v for v in t], dtype=object)
    sat = np.array([v > maxm for v in mr], dtype=bool)
    mq = np.array([min(v, maxm) for v in mr], dtype=np.int64)
    mag = mq if stored_bits == 4 else (mq & 1) << 2
    code = (neg.astype(np.int64) << 3) | mag
    return code.astype(np.int64), sat


def histograms(mag_i, mag_q, window):
    """Completed windows of the 16-bin histogram (bin c * 8 + m)."""
    n = len(mag_i)
    out = []
    for k in range(n // window):
        lo, hi = k * window, (k + 1) * window
        h = np.zeros(16, dtype=np.int64)
        h[:8] = np.bincount(mag_i[lo:hi], minlength=8)[:8]
        h[8:] = np.bincount(mag_q[lo:hi], minlength=8)[:8]
        out.append(h)
    return out


class FeModel:
    """One stream of one conditioner port.

    taps_per_phase and stored_bits come from the configuration (P, CFG.smp_bits), notches and
    mon_points too (CFG.fe_notches, CFG.fe_mon_points). updates is a list of (n0, FeDynamic):
    the snapshot taken by accepted sample n0 (its intf field: the notch registers)."""

    def __init__(self, taps_per_phase, stored_bits, static, dyn0, updates=(), notches=0,
                 mon_points=64):
        self.P = taps_per_phase
        self.stored_bits = stored_bits
        self.nn = notches
        self.n_points = mon_points
        self.st = static
        self.dyn0 = dyn0
        self.updates = sorted(updates, key=lambda u: u[0])
        assert len(static.coef) == self.P * static.decim, "need P * D coefficients"

    def run(self, i_codes, q_codes, times):
        st = self.st
        n = len(i_codes)
        D = st.decim
        xi, mi = unpack(i_codes, st.fmt2)
        xq, mq = unpack(q_codes, st.fmt2)

        # Pulse blanking
        a = np.abs(xi) + np.abs(xq)
        win = 1 << st.blank_win
        csum = np.concatenate(([0], np.cumsum(a)))
        idx = np.arange(n)
        s = csum[idx + 1] - csum[np.maximum(idx + 1 - win, 0)]
        thr = _piecewise(n, self.dyn0, self.updates, "thr")
        ext = _piecewise(n, self.dyn0, self.updates, "ext")
        over = s > thr
        blank = np.zeros(n, dtype=bool)
        e = 0
        for k in range(n):
            blank[k] = st.blank_en and (over[k] or e > 0)
            if over[k]:
                e = int(ext[k])
            elif e > 0:
                e -= 1
        bi = np.where(blank, 0, xi)
        bq = np.where(blank, 0, xq)

        # Notch cascade (z = 256 x with every notch disengaged) and spectrum monitor
        idyn = [(n0, d.intf or fi.IntfDynamic()) for n0, d in self.updates]
        casc = fi.run_cascade(bi, bq, self.nn, self.n_points, self.dyn0.intf or fi.IntfDynamic(),
                              idyn, st.intf or fi.IntfStatic())
        zi, zq = casc.zi, casc.zq

        # IF translation
        freq = _piecewise(n, self.dyn0, self.updates, "nco_freq")
        phi = np.concatenate(([0], np.cumsum(freq)[:-1])) % (1 << 32) if n else freq
        k = (phi >> 24) & 0xFF
        if st.mix_en:
            c = COS_TAB[k]
            sn = SIN_TAB[k]
            vi = zi * c + zq * sn
            vq = zq * c - zi * sn
            yi = (vi + (1 << 11)) >> 12
            yq = (vq + (1 << 11)) >> 12
        else:
            yi = (zi + 16) >> 5
            yq = (zq + 16) >> 5

        # Polyphase decimating FIR (direct form)
        h = np.asarray(st.coef, dtype=np.int64)
        n_out = n // D
        n_o = np.arange(n_out) * D + D - 1
        big_i = np.convolve(yi, h)[n_o] if n_out else np.zeros(0, dtype=np.int64)
        big_q = np.convolve(yq, h)[n_o] if n_out else np.zeros(0, dtype=np.int64)

        # Requantization, gain of the update in effect at n_o
        gain = np.full(n_out, self.dyn0.gain, dtype=np.int64)
        shift = np.full(n_out, self.dyn0.shift, dtype=np.int64)
        for n0, dyn in self.updates:
            sel = n_o >= n0
            gain[sel] = dyn.gain
            shift[sel] = dyn.shift
        ci, sat_i = requantize(big_i, gain, shift, self.stored_bits)
        cq, sat_q = requantize(big_q, gain, shift, self.stored_bits)

        # Histograms
        hist_in = histograms(mi, mq, st.agc_in_win)
        hist_out = histograms(ci & 7, cq & 7, st.agc_out_win)

        # Packing and time tags
        words = []
        n_words = n_out // SMP_PER_WORD
        word_sample = np.arange(n_words) * SMP_PER_WORD * D + D - 1
        for w in range(n_words):
            val = 0
            for j in range(SMP_PER_WORD):
                o = SMP_PER_WORD * w + j
                val |= ((int(ci[o]) << 4) | int(cq[o])) << (8 * j)
            words.append(SWord(val, int(times[word_sample[w]]), 1 if w == 0 else 0))

        jam = fi.jamming(hist_out, self.stored_bits, st.intf or fi.IntfStatic())
        return FeResult(words, ci, cq, blank, int(blank.sum()), int(sat_i.sum()),
                        int(sat_q.sum()), hist_in, hist_out, word_sample,
                        yi + 1j * yq, big_i + 1j * big_q, casc, jam, int(casc.nsat.sum()))


def apply_drops(words, written):
    """Expected FIFO words given which model words were written (bool list): the first
    written word after the stream start or after a dropped word has disc = 1."""
    out = []
    pending = True
    for w, ok in zip(words, written):
        if not ok:
            pending = True
            continue
        out.append(replace_disc(w, 1 if pending else 0))
        pending = False
    return out


def replace_disc(word, disc):
    return SWord(word.smp, word.ttag, disc)


def lowpass_coef(taps, decim, seed=None, scale=1800):
    """Symmetric windowed-sinc low-pass of 'taps' coefficients (cut-off at the output
    Nyquist rate), 12-bit; seed adds small random perturbations for bit-exact stress while
    keeping the symmetry."""
    m = np.arange(taps) - (taps - 1) / 2
    fc = 0.5 / decim
    h = np.sinc(2 * fc * m) * np.hamming(taps)
    h = h / np.max(np.abs(h)) * scale
    if seed is not None:
        rng = np.random.default_rng(seed)
        half = rng.integers(-40, 41, size=(taps + 1) // 2)
        pert = np.concatenate((half, half[::-1][taps % 2:]))
        h = h + pert
    return [int(v) for v in np.clip(np.round(h), -2048, 2047)]


def random_coef(taps, seed, lo=-2048, hi=2047):
    """Full-range random 12-bit coefficients (bit-exactness of the adder tree)."""
    rng = np.random.default_rng(seed)
    return [int(v) for v in rng.integers(lo, hi + 1, size=taps)]


def time_capture_window(first_edge_after_rise):
    """Allowed captured values for a strobe that rises before sample edge a (the time base
    value sampled at edge c is c): the count 2 to 3 edges after the rise."""
    a = first_edge_after_rise
    return (a + 2, a + 3)

