"""Spectrum monitor and detector on a narrowband interferer: a 100 kHz BPSK carrier at 1.7 MHz
(rectangular symbols, main lobe 200 kHz wide), 30 dB over the noise in its main lobe; the
monitor averaging four captures a group (AVG = 2) at the shortest repetition interval, notches
off, DET_RATIO 16 (0x100). After the stream every bin of the result RAM is read through
MON_IDX and MON_BIN and compared with the model's P of the group, and the detector registers
(DET_STAT, DET_FLOOR, DET0 .. DET3) with the model's entries. Independently of the model: the
strongest entry is a bin whose span (81.84 MHz / N wide, centred at k 81.84 MHz / N) overlaps
the main lobe (1.7 MHz +- 100 kHz), and it is detected (RATIO >= DET_RATIO)."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

FS = sg.FS_PORT
F_INT = 1.7e6
RATE = 100.0e3
DET_RATIO = 0x100


def lobe_bins(f_hz, rate, npts):
    """Bins k (0 .. N-1) whose span [(k - 1/2) FS / N, (k + 1/2) FS / N] overlaps the main
    lobe [f - rate, f + rate]."""
    w = FS / npts
    out = set()
    for k in range(-npts, npts):
        if (k + 0.5) * w >= f_hz - rate and (k - 0.5) * w <= f_hz + rate:
            out.add(k % npts)
    return out


@pyuvm.test()
class FeBpskMon(FeIntfTestBase):
    SEED = 2101
    WATCHDOG_CYCLES = 600000

    async def body(self):
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        n = 4 * r + self.npts + 64
        intf = sg.Bpsk(F_INT, 30.0, symbol_rate_hz=RATE, phase=0.4, band_hz=2 * RATE, seed=3)
        sig = sg.composite([], n, bits=bits, seed=71, interference=[intf])
        st = default_static(self.cfg_name, 20, seed=8)
        st.intf = fi.IntfStatic(mon_en=1, avg=2, mon_int=r, det_ratio=DET_RATIO)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        dyn = fem.FeDynamic(gain=gain, shift=shift)
        spec = {}

        async def before_stop(res):
            spec["got"] = await self.read_spectrum()

        what = "100 kHz BPSK at 1.7 MHz"
        res = await self.run_intf(st, dyn, sig, what=what, before_stop=before_stop)
        g = res.intf.groups
        if len(g) != 1:
            self.error(f"{what}: model has {len(g)} groups, 1 expected")
            return
        exp = [int(v) for v in g[-1].power]
        bad = [k for k in range(self.npts) if spec["got"][k] != exp[k]]
        if bad:
            k = bad[0]
            self.error(f"{what}: MON_BIN differs at {len(bad)} bins, first bin {k}: read "
                       f"{spec['got'][k]}, model {exp[k]}")
        lobe = lobe_bins(F_INT, RATE, self.npts)
        ent = g[-1].det["entries"]
        top = [(e[0], e[2], e[3]) for e in ent]
        self.logger.info(f"FE_BPSK_MON cfg={self.cfg_name}: N {self.npts}, main-lobe bins "
                         f"{sorted(lobe)}; entries (bin, ratio/16, detected) {top}, floor "
                         f"{g[-1].det['floor']}, {g[-1].det['ndet']} detected, strongest ratio "
                         f"{ent[0][2] / 16 if ent else 0:.1f} (threshold {DET_RATIO / 16:.0f})")
        if not ent:
            self.error(f"{what}: no detector entry")
            return
        if ent[0][0] not in lobe:
            self.error(f"{what}: strongest entry at bin {ent[0][0]}, main lobe in bins "
                       f"{sorted(lobe)}")
        if ent[0][2] < DET_RATIO or not ent[0][3]:
            self.error(f"{what}: strongest entry ratio {ent[0][2]} (detected {ent[0][3]}), "
                       f"threshold {DET_RATIO}")
