"""Notch cascade with automatic engage on a narrowband interferer, bit-exact: a 100 kHz BPSK
carrier at -2.9 MHz (rectangular symbols, main lobe 200 kHz wide), 30 dB over the noise in its
main lobe, present over the whole stream of 34,000 samples; monitor on (one capture a group,
the shortest repetition interval R), every notch in AUTO with TRACK, K 6 (3-dB width about
400 kHz), STEP 15 (625 Hz per block), ENG_CNT = REL_CNT = 2. Words, CNT_NSAT and every
interference register against the model. Independently of the model: notch 0 engages at
block 2 R / 32 + 1 (the decision of the second detecting group) at a bin's frequency word;
saturation only as the chapter's clamp allows: a cascade of E engaged notches has a gain of
at most 2**E (the impulse response of one notch sums to 2 in magnitude), so with
2**E max|u| below the 14-bit range (8191 / 256 levels) CNT_NSAT must be 0 (2-bit input);
above it the count is the model's. A single zero cannot remove a 200 kHz lobe: the
suppression of the interferer's main-lobe power (the input's over the cascade output's, over
the last 8,192 samples, Hann-windowed) is printed, not asserted, with the engaged bin and the
final notch frequency."""

import numpy as np
import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, levels, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

FS = sg.FS_PORT
F_INT = -2.9e6
RATE = 100.0e3
N_ALL = 34000
W = 8192
K = 6
STEP = 15


@pyuvm.test()
class FeBpskNotch(FeIntfTestBase):
    SEED = 2201
    WATCHDOG_CYCLES = 700000

    async def body(self):
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        intf = sg.Bpsk(F_INT, 30.0, symbol_rate_hz=RATE, phase=0.4, band_hz=2 * RATE, seed=4)
        sig = sg.composite([], N_ALL, bits=bits, seed=73, interference=[intf])
        st = default_static(self.cfg_name, 20, seed=2)
        st.intf = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        idyn = fi.IntfDynamic(k=K, step=STEP, eng_ratio=0x200, rel_ratio=0x100, eng_cnt=2,
                              rel_cnt=2,
                              notches=[fi.NotchHost(fi.MODE_AUTO, 1, 0)] * self.nn)
        dyn = fem.FeDynamic(gain=gain, shift=shift, intf=idyn)
        what = "100 kHz BPSK at -2.9 MHz, notches in AUTO"
        res = await self.run_intf(st, dyn, sig, what=what)
        blocks = res.intf.blocks
        e0 = [b[0][0] for b in blocks]
        first = next((k for k, e in enumerate(e0) if e), None)
        k_eng = 2 * r // fi.BLOCK + 1
        if first is None:
            self.error(f"{what}: notch 0 never engaged")
            return
        if first != k_eng:
            self.error(f"{what}: notch 0 engaged at block {first}, expected {k_eng}")
        th0 = blocks[first][0][1]
        b0 = fi.notch_bin(th0, self.lg)
        if th0 != fi.bin_word(b0, self.lg):
            self.error(f"{what}: notch 0 engaged at 0x{th0:08x}, not a bin's frequency word")
        # saturation bound from the chapter's arithmetic
        x = levels(*self.accepted(res.edges[0])[1:], bits == 2)
        n_eng = max(sum(n[0] for n in b) for b in blocks)
        bound = 2 ** n_eng * float(np.max(np.abs(x)))
        limit = 8191 / 256
        if bound < limit and res.cnt_nsat:
            self.error(f"{what}: {res.cnt_nsat} notch saturations, none possible (bound "
                       f"{bound:.1f} levels, limit {limit:.2f})")
        # suppression of the main lobe, printed
        n = len(res.edges)
        lo = n - W
        win = np.hanning(W)
        z = (res.intf.zi[lo:] + 1j * res.intf.zq[lo:]) / 256.0
        spx = np.abs(np.fft.fft(x[lo:] * win)) ** 2
        spz = np.abs(np.fft.fft(z * win)) ** 2
        f = np.fft.fftfreq(W, 1 / FS)
        lobe = np.abs(f - F_INT) < RATE
        supp = 10 * np.log10(np.sum(spx[lobe]) / max(np.sum(spz[lobe]), 1e-12))
        whole = 10 * np.log10(np.sum(spx) / max(np.sum(spz), 1e-12))
        th = blocks[-1][0][1]
        f_th = (th if th < 2 ** 31 else th - 2 ** 32) * FS / 2 ** 32
        eng = [sum(b[j][0] for b in blocks) for j in range(self.nn)]
        f_b0 = (b0 if b0 < self.npts // 2 else b0 - self.npts) * FS / self.npts
        self.logger.info(f"FE_BPSK_NOTCH cfg={self.cfg_name}: K {K}, STEP {STEP}; notch 0 "
                         f"engaged at block {first} on bin {b0} ({f_b0 / 1e3:.1f} kHz), "
                         f"final TH {f_th / 1e3:.2f} kHz (interferer {F_INT / 1e3:.0f} kHz); "
                         f"engaged blocks per notch {eng} of {len(blocks)}; main-lobe "
                         f"power suppression {supp:.1f} dB over the last {W} samples (whole "
                         f"band {whole:.1f} dB); CNT_NSAT {res.cnt_nsat}, gain bound "
                         f"{bound:.1f} levels (limit {limit:.2f})")
