"""Stimulus of the lock-unit tests: prompt sums of a signal of known C/N0 (NumPy), data-bit
and secondary-code sequences, random profiles and requests."""

import math

import numpy as np

from acg_model import codes
from acg_model import lock as lm
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
SEC_LENS = [10, 20, 25, 100, 0]

# Reset values of the profile's lock fields (loop-engine chapter, profile registers).
RESET_PROF = tm.Profile().lock_fields()


def prof(**kw):
    """Profile lock fields: the reset values with the given changes."""
    p = dict(RESET_PROF)
    p.update(kw)
    return p


def sigma_of(amp, cn0_dbhz, t_epoch):
    """Noise standard deviation per component of a prompt sum of amplitude amp, for a signal
    of C/N0 cn0_dbhz (dB-Hz) over an epoch of t_epoch seconds: amp^2 / (2 sigma^2) = C/N0 T."""
    return amp / math.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) * t_epoch)


def prompt_sums(rng, n, amp, cn0_dbhz, t_epoch=1e-3, signs=None, phase=0.0, freq=0.0):
    """n prompt sums (I_P, Q_P) as Python ints: amplitude amp times the sign of each epoch
    (array of +-1, default +1) at carrier phase error phase + freq * epoch (turns), plus white
    Gaussian noise of the given C/N0 (cn0_dbhz None: no noise)."""
    s = np.ones(n) if signs is None else np.asarray(signs[:n], dtype=float)
    ph = 2 * np.pi * (phase + freq * np.arange(n))
    i = amp * s * np.cos(ph)
    q = amp * s * np.sin(ph)
    if cn0_dbhz is not None:
        sg = sigma_of(amp, cn0_dbhz, t_epoch)
        i = i + rng.normal(0.0, sg, n)
        q = q + rng.normal(0.0, sg, n)
    lim = (1 << 31) - 1
    return ([int(x) for x in np.clip(np.round(i), -lim, lim)],
            [int(x) for x in np.clip(np.round(q), -lim, lim)])


def data_signs(rng, n_epochs, nb, offset, bits=None, busy=False):
    """Epoch signs of data bits of nb epochs each; the first bit boundary (start of a bit) is
    at epoch 'offset' (0 <= offset < nb); bits (+-1 per bit) random if None ('busy': every
    second bit is the opposite of the one before it, so that any two bits hold a
    transition). Returns (signs, bits)."""
    n_bits = (n_epochs + 2 * nb) // nb + 1
    if bits is None:
        bits = [1 if rng.random() < 0.5 else -1 for _ in range(n_bits)]
        if busy:
            bits = [b if k % 2 == 0 else -bits[k - 1] for k, b in enumerate(bits)]
    out = []
    for e in range(n_epochs):
        out.append(bits[(e - offset + nb) // nb])
    return out, bits


def sec_signs(code, n_len, n_epochs, first_chip, polarity=1):
    """Epoch signs of a secondary code of n_len chips (chip k = bit k of 'code', 1 = -1) from
    chip first_chip on, times polarity."""
    return [polarity * (-1 if (code >> ((first_chip + e) % n_len)) & 1 else 1)
            for e in range(n_epochs)]


def rand_prof(rng, allow_sync=True):
    """Random profile lock fields inside the ranges the formats chapter gives (M 2 .. 31,
    BS_EPOCHS >= 2, BS_WIN >= 1, BS_MAX >= 1, SC_CONFIRM >= 1)."""
    r = lambda lo, hi: int(rng.integers(lo, hi + 1))  # noqa: E731
    return dict(k1=r(0, 0xFFFF), k2=r(0, 0xFFFF), lo=r(0, 255), lp=r(0, 255),
                cn0_m=r(2, 31), cn0_log2k=r(0, 7), cn0_ofs=r(0, 0xFFFF),
                bs_epochs=r(2, 31), bs_win=r(1, 6), bs_confirm=r(0, 7), bs_max=r(1, 15),
                sc_err=r(0, 15), sc_confirm=r(1, 7), sym_epochs=r(0, 31), sym_shift=r(0, 31),
                fl_log2n=r(0, 10), fl_ratio=r(0, 2047),
                fl_thr=min((1 << 31) - 1, int(2 ** rng.uniform(0, 31))))


class RandGen:
    """One random generation of a channel for a test t (t.rng, t.cov): a random profile
    (rand_prof), enables, prompt style, CODE_CORR, secondary code and SEC_IDX; make(k, prev)
    gives request k (an OVERRUN with random fields in about one of 25 after the first, and
    the first one a FIRST with OVERRUN in about one generation of 12)."""

    def __init__(self, t, ch, gen, n, allow_bs):
        rng = t.rng
        self.t, self.ch, self.gen, self.n = t, ch, gen, n
        b = lambda p=0.5: int(rng.random() < p)  # noqa: E731
        self.p = rand_prof(rng)
        self.en = dict(bs_en=b() if allow_bs else 0, sc_en=b(0.4), fl_en=b(), cn0_en=b(0.6),
                       sym_en=b(0.6))
        self.style = ["signal", "signal", "any", "small"][int(rng.integers(0, 4))]
        self.amp = float(10 ** rng.uniform(2, 9))
        self.cn0 = float(rng.uniform(25, 55))
        self.phase = float(rng.random())
        self.freq = float(rng.normal(0, 0.01))
        self.nb = self.p["bs_epochs"]
        self.off = int(rng.integers(0, self.nb))
        self.bits = {}
        sl = SEC_LENS[int(rng.integers(0, len(SEC_LENS)))] if b(0.8) else int(
            rng.integers(2, 128))
        self.sec_len = sl
        self.n_len = sl or 128
        if sl == 25:
            chips = codes.bits_from_hex(*codes.E1C_SEC_HEX)
        elif sl == 20:
            chips = codes.bits_from_string(codes.NH20)
        elif sl == 10:
            chips = codes.bits_from_string(codes.NH10)
        else:
            chips = codes.memory_code(self.n_len, int(rng.integers(0, 1000)))
        self.sec_code = sum(int(x) << k for k, x in enumerate(chips))
        self.first_chip = int(rng.integers(0, self.n_len))
        self.idx_count = b(0.7)
        self.sec_pol = 1 if b() else -1
        lim_cc = (1 << (40 - self.p["fl_log2n"])) - 1
        scale = int(2 ** rng.uniform(0, 31))
        self.cc_mean = int(rng.integers(-scale, scale + 1))
        self.cc_noise = int(2 ** rng.uniform(0, 12))
        self.cc_lim = min(lim_cc, (1 << 31) - 1)

    def sign(self, e):
        if self.en["sc_en"] and self.style == "signal":
            c = (self.first_chip + e) % self.n_len
            return self.sec_pol * (-1 if (self.sec_code >> c) & 1 else 1)
        k = (e - self.off) // self.nb
        if k not in self.bits:
            self.bits[k] = 1 if self.t.rng.random() < 0.5 else -1
        return self.bits[k]

    def make(self, k, prev):
        if k >= self.n:
            return None
        rng = self.t.rng
        lim = (1 << 31) - 1
        if self.style == "signal":
            i_p, q_p = prompt_sums(rng, 1, self.amp, self.cn0, signs=[self.sign(k)],
                                      phase=self.phase + self.freq * k)
            i_p, q_p = i_p[0], q_p[0]
        elif self.style == "any":
            i_p, q_p = (int(x) for x in rng.integers(-(1 << 31), lim + 1, 2))
            if rng.random() < 0.1:
                i_p = [-(1 << 31), lim][int(rng.integers(0, 2))]
        else:
            i_p, q_p = (int(x) for x in rng.integers(-8, 9, 2))
        cc = self.cc_mean + int(rng.integers(-self.cc_noise, self.cc_noise + 1))
        cc = max(-self.cc_lim, min(self.cc_lim, cc))
        idx = (self.first_chip + k) % self.n_len if self.idx_count else int(
            rng.integers(0, 128))
        r = lm.make_req(self.ch, i_p, q_p, self.p, gen=self.gen, first=int(k == 0),
                        code_corr=cc, sec_len=self.sec_len, sec_code=self.sec_code,
                        sec_idx=idx, **self.en)
        if k == 0 and rng.random() < 0.08:
            r = dict(r, overrun=1)  # FIRST with OVERRUN: the reset state, no update
            self.t.cov("random_first_overrun")
        elif k > 0 and rng.random() < 0.04:
            r = dict(r, overrun=1, i_p=int(rng.integers(0, 1 << 32)),
                     q_p=int(rng.integers(0, 1 << 32)),
                     code_corr=int(rng.integers(0, 1 << 32)))
            self.t.cov("random_overrun")
        return r
