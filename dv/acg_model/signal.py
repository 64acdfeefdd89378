"""RF signal generator: composite multi-satellite complex baseband at the port rate, quantized
to 2- or 4-bit sign/magnitude port codes (acg_pkg encoding).

Each satellite has one or more spreading components on one carrier (GPS L1 C/A: one; Galileo
E1 OS: E1-B data and E1-C pilot; GPS L5 and Galileo E5a: I data and Q pilot), its own code
phase (delay), carrier and code Doppler, carrier phase, C/N0 and data bits. The sum of the
satellites is scaled against complex Gaussian noise of standard deviation 'sigma' per
component, an optional IF offset moves every carrier, optional pulsed interference, CW or
linearly swept tones and wideband noise bursts are added, and the result is quantized with a
programmable step. Narrowband interference is a BPSK-modulated carrier (class Bpsk).
Everything is deterministic for a given seed.

Interference power is stated relative to the in-band noise power: the power of the generated
noise in a bandwidth B centred on 0 Hz, 2 sigma^2 B / fs (B = fs, the whole port band, unless
given). A tone of J/N = j dB in B thus has amplitude sqrt(10^(j/10) 2 sigma^2 B / fs).

Time: sample n of a run is at t = n / fs with fs = 81.84 MHz by default. The code phase of a
satellite (in chips, counted from the start of its code epoch 0) is
  p(t) = code_phase + (chip_rate + code_doppler) * t,
the chip sent at t is code[floor(p) mod len(code)], the epoch is floor(p / len(code)); the
secondary-code chip is sec[epoch mod len(sec)] and the data symbol
data[(epoch // epochs_per_symbol) mod len(data)]. BOC(1,1) is the sine-phased subcarrier at
the chip rate: +1 in the first half of every chip, -1 in the second. The E1 OS signal is
modelled as BOC(1,1) (the BOC(6,1) part of CBOC is left out).
"""

from dataclasses import dataclass, field

import numpy as np

from . import codes
from .smp import code_from_level

FS_PORT = 81.84e6
F_L1 = 1575.42e6
F_L5 = 1176.45e6
CHIP_L1 = 1.023e6
CHIP_L5 = 10.23e6


@dataclass
class Component:
    """One spreading component: levels (+-1) of one primary code period, complex weight,
    optional secondary code (levels) and data symbols (levels)."""

    chips: np.ndarray
    weight: complex = 1.0
    secondary: np.ndarray = None
    data: np.ndarray = None
    epochs_per_symbol: int = 1


@dataclass
class Satellite:
    """One satellite signal. Defaults give a Doppler-free signal at code phase 0."""

    name: str
    components: list
    chip_rate: float = CHIP_L1
    carrier_hz: float = F_L1
    boc: bool = False
    code_phase: float = 0.0
    doppler_hz: float = 0.0
    code_doppler_hz: float = None
    carrier_phase: float = 0.0
    cn0_dbhz: float = 45.0

    @property
    def code_len(self):
        return len(self.components[0].chips)

    def code_rate(self):
        """Chip rate including code Doppler (from the carrier Doppler unless given)."""
        cd = self.code_doppler_hz
        if cd is None:
            cd = self.doppler_hz * self.chip_rate / self.carrier_hz
        return self.chip_rate + cd

    def code_phase_at(self, t):
        return self.code_phase + self.code_rate() * t

    def baseband(self, t):
        """Spread baseband (before the carrier) at times t, unit power: sum of components."""
        p = self.code_phase_at(t)
        chip_idx = np.floor(p).astype(np.int64)
        epoch = np.floor_divide(chip_idx, self.code_len)
        sub = np.ones_like(p)
        if self.boc:
            sub = np.where((p - chip_idx) < 0.5, 1.0, -1.0)
        out = np.zeros(len(t), dtype=np.complex128)
        for comp in self.components:
            v = comp.chips[np.mod(chip_idx, self.code_len)].astype(np.float64)
            if comp.secondary is not None:
                v = v * comp.secondary[np.mod(epoch, len(comp.secondary))]
            if comp.data is not None:
                sym = np.floor_divide(epoch, comp.epochs_per_symbol)
                v = v * comp.data[np.mod(sym, len(comp.data))]
            out += comp.weight * v * sub
        return out


def _levels(chips):
    return codes.chip_to_level(chips)


def _data(nsym, seed):
    if nsym == 0:
        return None
    return _levels(codes.memory_code(nsym, seed))


def gps_l1ca(prn, data_symbols=8, data_seed=None, **kw):
    """GPS L1 C/A satellite: 1023-chip Gold code, 50 bps data (20 epochs a bit)."""
    data = _data(data_symbols, 1000 + prn if data_seed is None else data_seed)
    comp = Component(_levels(codes.gps_ca(prn)), 1.0, None, data, 20)
    return Satellite(f"L1CA-{prn}", [comp], chip_rate=CHIP_L1, carrier_hz=F_L1, **kw)


def galileo_e1(code_seed, data_symbols=8, code_len=codes.E1_LEN, **kw):
    """Galileo E1 OS satellite: E1-B (data, one symbol per 4 ms epoch) minus E1-C (pilot with
    the CS25 secondary code), each of power 1/2, on BOC(1,1). The memory codes are
    pseudo-random test codes made from code_seed (the real codes are not available)."""
    b = _levels(codes.memory_code(code_len, code_seed))
    c = _levels(codes.memory_code(code_len, code_seed + 1))
    sec = _levels(codes.bits_from_hex(*codes.E1C_SEC_HEX))
    data = _data(data_symbols, code_seed + 2)
    comps = [Component(b, 1 / np.sqrt(2), None, data, 1),
             Component(c, -1 / np.sqrt(2), sec, None, 1)]
    return Satellite(f"E1-{code_seed}", comps, chip_rate=CHIP_L1, carrier_hz=F_L1, boc=True,
                     **kw)


def gps_l5(xb_init_i, xb_init_q, data_symbols=8, data_seed=7, **kw):
    """GPS L5 satellite: I5 (data at 100 sps, NH10) + j Q5 (pilot, NH20). The XB initial
    states are the caller's (test codes, not the per-PRN values of the specification)."""
    i5 = _levels(codes.gps_l5_primary(xb_init_i))
    q5 = _levels(codes.gps_l5_primary(xb_init_q))
    nh10 = _levels(codes.bits_from_string(codes.NH10))
    nh20 = _levels(codes.bits_from_string(codes.NH20))
    data = _data(data_symbols, data_seed)
    comps = [Component(i5, 1 / np.sqrt(2), nh10, data, 10),
             Component(q5, 1j / np.sqrt(2), nh20, None, 1)]
    return Satellite("L5", comps, chip_rate=CHIP_L5, carrier_hz=F_L5, **kw)


def galileo_e5a(r2_init_i, r2_init_q, q_sec_seed=11, data_symbols=8, data_seed=13, **kw):
    """Galileo E5a satellite: E5a-I (data at 50 sps, 20-chip secondary code) + j E5a-Q
    (pilot, 100-chip secondary memory code from q_sec_seed). Register-2 start values are the
    caller's."""
    ci = _levels(codes.galileo_e5a_primary(r2_init_i))
    cq = _levels(codes.galileo_e5a_primary(r2_init_q))
    sec_i = _levels(codes.bits_from_hex(*codes.E5A_I_SEC_HEX))
    sec_q = _levels(codes.memory_code(100, q_sec_seed))
    data = _data(data_symbols, data_seed)
    comps = [Component(ci, 1 / np.sqrt(2), sec_i, data, 20),
             Component(cq, 1j / np.sqrt(2), sec_q, None, 1)]
    return Satellite("E5a", comps, chip_rate=CHIP_L5, carrier_hz=F_L5, **kw)


def test_code_sat(code_len, seed, chip_rate=CHIP_L1, boc=False, secondary=None,
                  data_symbols=0, epochs_per_symbol=1, **kw):
    """Satellite with a short programmable pseudo-random code (fast tests)."""
    chips = _levels(codes.memory_code(code_len, seed))
    sec = None if secondary is None else _levels(np.asarray(secondary, dtype=np.int8))
    data = _data(data_symbols, seed + 1)
    comp = Component(chips, 1.0, sec, data, epochs_per_symbol)
    return Satellite(f"T{code_len}-{seed}", [comp], chip_rate=chip_rate, boc=boc, **kw)


@dataclass
class Pulse:
    """Pulsed interference: a CW burst of 'amplitude' (in noise sigmas) at freq_hz with
    starting phase 'phase' over samples [start, start + length)."""

    start: int
    length: int
    amplitude: float
    freq_hz: float = 50.0e3
    phase: float = np.pi / 4


def inband_noise_power(sigma, band_hz=None, fs=FS_PORT):
    """Power of the complex noise of 'sigma' per component within band_hz (default: fs)."""
    b = fs if band_hz is None else band_hz
    return 2.0 * sigma * sigma * b / fs


@dataclass
class Tone:
    """CW interference: complex tone exp(j (phase + 2 pi (freq_hz t + sweep_hz_s t^2 / 2)))
    of power jn_db dB above the in-band noise power in band_hz (default: the port band), t the
    run time n / fs; its instantaneous frequency freq_hz + sweep_hz_s t (a linear sweep in Hz
    per second) is relative to the band centre, the IF offset added like a carrier. Present
    over samples [start, start + length) (length None: to the end)."""

    freq_hz: float
    jn_db: float
    phase: float = 0.0
    sweep_hz_s: float = 0.0
    band_hz: float = None
    start: int = 0
    length: int = None

    def amplitude(self, sigma, fs):
        return np.sqrt(10.0 ** (self.jn_db / 10.0) * inband_noise_power(sigma, self.band_hz, fs))

    def freq_at(self, t):
        return self.freq_hz + self.sweep_hz_s * t

    def add(self, x, t, sigma, fs, if_hz, n0, seed):
        lo, hi = _span(self.start, self.length, n0, len(x))
        if hi > lo:
            tt = t[lo:hi]
            ph = self.phase + 2 * np.pi * ((self.freq_hz + if_hz) * tt
                                           + 0.5 * self.sweep_hz_s * tt * tt)
            x[lo:hi] += self.amplitude(sigma, fs) * np.exp(1j * ph)


@dataclass
class Bpsk:
    """Narrowband interference: a carrier at freq_hz (relative to the band centre, the IF
    offset added like a carrier) modulated by random +-1 symbols with rectangular pulses,
    exp(j (phase + 2 pi freq_hz t)) * d[floor(symbol_rate_hz t)], t the run time n / fs (the
    symbol clock starts at sample 0 of the run, symbol k at the first sample n with
    n symbol_rate_hz / fs >= k). Its power is jn_db dB above the in-band noise
    power in band_hz (default: the port band), like a Tone's; its spectrum is
    P sinc^2((f - freq_hz) / symbol_rate_hz) / symbol_rate_hz, a main lobe 2 symbol_rate_hz
    wide (first nulls at +-symbol_rate_hz) holding 90.3 % of the power. The symbols d[k] =
    +1 or -1 come from a stream of their own ('seed'), so a run split at n0 holds the same
    symbols and the base noise is unchanged. Present over samples [start, start + length)
    (length None: to the end)."""

    freq_hz: float
    jn_db: float
    symbol_rate_hz: float = 100.0e3
    phase: float = 0.0
    band_hz: float = None
    seed: int = 1
    start: int = 0
    length: int = None

    def amplitude(self, sigma, fs):
        return np.sqrt(10.0 ** (self.jn_db / 10.0) * inband_noise_power(sigma, self.band_hz, fs))

    def symbol_index(self, t, fs):
        """floor(symbol_rate_hz n / fs) of the sample index n = t fs: the product n
        symbol_rate_hz is exact and one division rounds, so a symbol boundary falling on a
        sample starts there (floor(symbol_rate_hz * t) of the rounded t can miss it)."""
        n = np.rint(t * fs)
        return np.floor(n * self.symbol_rate_hz / fs).astype(np.int64)

    def symbols(self, k_max):
        """d[0 .. k_max] (+-1); the stream's first values do not depend on k_max."""
        rng = np.random.default_rng([self.seed, 104729])
        return np.where(rng.random(k_max + 1) < 0.5, 1.0, -1.0)

    def add(self, x, t, sigma, fs, if_hz, n0, seed):
        lo, hi = _span(self.start, self.length, n0, len(x))
        if hi > lo:
            tt = t[lo:hi]
            k = self.symbol_index(tt, fs)
            d = self.symbols(int(k[-1]))[k]
            ph = self.phase + 2 * np.pi * (self.freq_hz + if_hz) * tt
            x[lo:hi] += self.amplitude(sigma, fs) * d * np.exp(1j * ph)


@dataclass
class NoiseBurst:
    """Wideband jamming: complex white Gaussian noise over the whole port band, of power
    jn_db dB above the in-band noise power in band_hz (default: the port band, so 0 dB doubles
    the noise), over samples [start, start + length). Its random numbers come from a stream
    of their own (the run's seed and 'key'), so adding a burst leaves the base noise as it
    was."""

    start: int
    length: int
    jn_db: float
    band_hz: float = None
    key: int = 0

    def add(self, x, t, sigma, fs, if_hz, n0, seed):
        lo, hi = _span(self.start, self.length, n0, len(x))
        if hi > lo:
            p = 10.0 ** (self.jn_db / 10.0) * inband_noise_power(sigma, self.band_hz, fs)
            s = np.sqrt(p / 2.0)
            # the whole burst is drawn, then the part inside this run taken, so a run split
            # at n0 gives the same samples
            rng = np.random.default_rng([seed, 7919, self.key, self.start])
            w = rng.standard_normal((2, self.length))
            off = max(0, n0 - self.start)
            w = w[:, off:off + hi - lo]
            x[lo:hi] += s * (w[0] + 1j * w[1])


def _span(start, length, n0, n):
    lo = max(0, start - n0)
    hi = n if length is None else min(n, start + length - n0)
    return lo, hi


def total_sigma(sigma, interference=(), fs=FS_PORT):
    """Per-component standard deviation of noise plus tones and bursts (every one on): the
    quantizer step an ideal AGC would set for a threshold at one sigma."""
    p = 2.0 * sigma * sigma
    for j in interference:
        p += 10.0 ** (j.jn_db / 10.0) * inband_noise_power(sigma, j.band_hz, fs)
    return float(np.sqrt(p / 2.0))


@dataclass
class PortSignal:
    """Quantized port samples: i_code/q_code are 4-bit component codes (uint8)."""

    i_code: np.ndarray
    q_code: np.ndarray
    bits: int
    fs: float
    x: np.ndarray = field(repr=False, default=None)  # complex value before quantization


def quantize(x, bits, step):
    """Real values to 4-bit component codes: mag = min(max_mag, floor(|x| / step)),
    max_mag = 7 (4-bit) or 1 (2-bit, threshold = step)."""
    max_mag = 7 if bits == 4 else 1
    mag = np.minimum(np.floor(np.abs(x) / step), max_mag).astype(np.int64)
    sign = np.where(x < 0, -1, 1)
    return code_from_level(sign * (2 * mag + 1), bits)


def composite(sats, n, bits=2, sigma=1.0, step=None, if_hz=0.0, pulses=(), seed=1,
              fs=FS_PORT, n0=0, noise=True, interference=()):
    """Generate n port samples (sample indices n0 .. n0 + n - 1) of the sum of 'sats'.

    Carrier power of a satellite is C/N0 * N0 with N0 = 2 sigma^2 / fs (complex noise of
    variance sigma^2 per component over the port bandwidth). step defaults to sigma (2-bit:
    threshold at one sigma) or sigma / 2 (4-bit). 'interference' holds Tone, Bpsk and
    NoiseBurst items, added after the noise and the pulses."""
    if step is None:
        step = sigma if bits == 2 else sigma / 2
    t = (n0 + np.arange(n, dtype=np.float64)) / fs
    x = np.zeros(n, dtype=np.complex128)
    n0_psd = 2.0 * sigma * sigma / fs
    for s in sats:
        amp = np.sqrt(10.0 ** (s.cn0_dbhz / 10.0) * n0_psd)
        phase = s.carrier_phase + 2 * np.pi * (if_hz + s.doppler_hz) * t
        x += amp * s.baseband(t) * np.exp(1j * phase)
    rng = np.random.default_rng(seed)
    if noise:
        x += sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    for p in pulses:
        lo = max(0, p.start - n0)
        hi = min(n, p.start + p.length - n0)
        if hi > lo:
            tt = t[lo:hi]
            x[lo:hi] += p.amplitude * sigma * np.exp(1j * (p.phase + 2 * np.pi * p.freq_hz * tt))
    for j in interference:
        j.add(x, t, sigma, fs, if_hz, n0, seed)
    return PortSignal(quantize(x.real, bits, step), quantize(x.imag, bits, step), bits, fs, x)


def tone(n, freq_hz, amplitude, bits=4, step=1.0, fs=FS_PORT, phase=0.0):
    """Noise-free complex tone, quantized (IF translation and filter tests)."""
    t = np.arange(n, dtype=np.float64) / fs
    x = amplitude * np.exp(1j * (phase + 2 * np.pi * freq_hz * t))
    return PortSignal(quantize(x.real, bits, step), quantize(x.imag, bits, step), bits, fs, x)


def random_codes(n, bits, seed):
    """Uniformly random port codes (stress tests of the unpacking and packing)."""
    rng = np.random.default_rng(seed)
    mask = 0xF if bits == 4 else 0xC
    i = (rng.integers(0, 16, size=n) & mask).astype(np.uint8)
    q = (rng.integers(0, 16, size=n) & mask).astype(np.uint8)
    return PortSignal(i, q, bits, FS_PORT, None)


def bpsk_self_check(seed=5):
    """Slow independent check of the narrowband interferer against its definition (raises
    AssertionError): constant envelope at the programmed power over the in-band noise, +-1
    symbols changing only at multiples of 1 / symbol rate, the same samples in a run split at
    n0 and in a composite with noise, and an averaged periodogram (Hann window, 16,384-sample
    segments: 5.0 kHz resolution) whose main lobe is centred at freq_hz, follows
    sinc^2((f - freq_hz) / symbol rate) within 1 dB over its inner 80 % (5-bin averages), has
    its first nulls at +-symbol rate within two bins and holds the sinc^2 share (90.3 %) of
    the power."""
    fs = FS_PORT
    n = 1 << 20
    band = 200.0e3
    for f0, rate in ((1.25e6, 100.0e3), (-2.3e6, 100.0e3), (0.6e6, 50.0e3)):
        b = Bpsk(f0, 30.0, symbol_rate_hz=rate, phase=0.7, band_hz=band, seed=seed)
        x = composite([], n, bits=4, seed=seed, noise=False, interference=[b]).x
        pn = inband_noise_power(1.0, band, fs)
        a = b.amplitude(1.0, fs)
        assert abs(a * a - 1000.0 * pn) < 1e-9 * a * a
        assert np.max(np.abs(np.abs(x) - a)) < 1e-9 * a
        tt = np.arange(n) / fs
        d = (x * np.exp(-1j * (0.7 + 2 * np.pi * f0 * tt))) / a
        assert np.max(np.abs(d.imag)) < 1e-6 and np.max(np.abs(np.abs(d.real) - 1)) < 1e-6
        dr = np.sign(d.real)
        flips = np.nonzero(dr[1:] != dr[:-1])[0] + 1
        # symbol boundaries in exact integer arithmetic (rates and fs in whole Hz)
        r_i, fs_i = int(rate), int(fs)
        first = (flips * r_i) // fs_i != ((flips - 1) * r_i) // fs_i
        assert np.all(first), ("flip inside a symbol", flips[~first][:4])
        nsym = int((n - 1) * rate / fs) + 1
        assert 0.4 * nsym < len(flips) < 0.6 * nsym, (len(flips), nsym)
        # power as programmed, and the main lobe's share, from the periodogram
        seg = 1 << 14
        w = np.hanning(seg)
        segs = x[: n - n % seg].reshape(-1, seg) * w
        psd = np.mean(np.abs(np.fft.fft(segs, axis=1)) ** 2, axis=0) / (np.sum(w * w) * fs)
        f = np.fft.fftfreq(seg, 1 / fs)
        df = fs / seg
        p_tot = np.sum(psd) * df
        assert abs(10 * np.log10(p_tot / pn) - 30.0) < 0.1, 10 * np.log10(p_tot / pn)
        rel = f - f0
        lobe = np.abs(rel) < rate
        share = np.sum(psd[lobe]) * df / p_tot
        assert abs(share - 0.9028) < 0.02, share
        # centred: the lobe's power centroid within one resolution bin of freq_hz
        cen = np.sum(psd[lobe] * rel[lobe]) / np.sum(psd[lobe])
        assert abs(cen) < df, (f0, cen)
        # shape over the inner 80 % of the lobe, both sides averaged over 5 bins (the
        # estimate's spread is then about 0.25 dB)
        ker = np.ones(5) / 5
        inner = np.fft.fftshift(np.abs(rel) < 0.8 * rate)
        ps = np.convolve(np.fft.fftshift(psd), ker, "same")[inner]
        ref = np.convolve(a * a / rate * np.sinc(np.fft.fftshift(rel) / rate) ** 2, ker,
                          "same")[inner]
        err = 10 * np.log10(ps / ref)
        assert np.max(np.abs(err)) < 1.0, (f0, np.max(np.abs(err)))
        # first nulls: the minimum between 0.5 and 1.5 symbol rates on each side
        for side in (1, -1):
            win = (side * rel > 0.5 * rate) & (side * rel < 1.5 * rate)
            f_null = rel[win][np.argmin(psd[win])]
            assert abs(f_null - side * rate) <= 2 * df, (f0, side, f_null)
        # a run split at n0 holds the same samples; noise added leaves them
        y = composite([], n - 300000, bits=4, seed=seed, n0=300000, noise=False,
                      interference=[b]).x
        assert np.allclose(y, x[300000:], atol=1e-9 * a)
        z0 = composite([], 50000, bits=4, seed=seed + 1).x
        z1 = composite([], 50000, bits=4, seed=seed + 1, interference=[b]).x
        assert np.allclose(z1 - z0, x[:50000], atol=1e-9 * a)
    # another seed gives other symbols
    b1 = Bpsk(1.0e6, 0.0, seed=seed)
    b2 = Bpsk(1.0e6, 0.0, seed=seed + 1)
    assert not np.array_equal(b1.symbols(999), b2.symbols(999))
    assert np.array_equal(b1.symbols(999), b1.symbols(4999)[:1000])
