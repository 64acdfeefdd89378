"""Spectrum monitor read through the register window and the strongest-bin report: the monitor
averaging four captures a group (AVG = 2) at the shortest repetition interval, notches off;
(1) two CW tones 1 MHz apart (1.5 and 2.5 MHz, 6 and 0 dB over the noise of the port band);
(2) two tones three bins apart. After each stream every bin of the result RAM is read through
MON_IDX and MON_BIN (answered in the third cycle) and compared with the model's P of the last
group, and the detector registers (DET_STAT, DET_FLOOR, DET0 .. DET3) with the model's entries.
Independently of the model, from the tones' bins b = round(f N / 81.84 MHz) (front-end
chapter, sections 17.2 and 17.4): the strongest entry is the stronger tone's bin, detected;
tones at least two bins apart give the weaker one's bin as the next entry, detected; tones in
adjacent bins (or one bin) give one local maximum, so the weaker tone's bin is no entry. Tones
1 MHz apart are three bins apart in the main configuration (319.7 kHz bins) and adjacent bins
1 and 2 in the smallest (1.279 MHz bins); three bins apart are resolved in both."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

FS = sg.FS_PORT


@pyuvm.test()
class FeMonSpectrum(FeIntfTestBase):
    SEED = 1801
    WATCHDOG_CYCLES = 600000

    async def one(self, f1, f2, what):
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        n = 4 * r + self.npts + 64
        tones = [sg.Tone(f1, 6.0, phase=0.1), sg.Tone(f2, 0.0, phase=2.0)]
        sig = sg.composite([], n, bits=bits, seed=51, interference=tones)
        st = default_static(self.cfg_name, 20, seed=8)
        st.intf = fi.IntfStatic(mon_en=1, avg=2, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        dyn = fem.FeDynamic(gain=gain, shift=shift)
        spec = {}

        async def before_stop(res):
            spec["got"] = await self.read_spectrum()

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
        b1 = int(round(f1 * self.npts / FS)) % self.npts
        b2 = int(round(f2 * self.npts / FS)) % self.npts
        sep = min((b2 - b1) % self.npts, (b1 - b2) % self.npts)
        ent = g[-1].det["entries"]
        top = [(e[0], e[2], e[3]) for e in ent[:2]]
        first = len(ent) >= 1 and ent[0][0] == b1 and ent[0][3]
        if sep >= 2:
            # separate local maxima: the weaker tone's bin is the next entry
            ok = first and len(ent) >= 2 and ent[1][0] == b2 and ent[1][3]
            want = f"bins {b1} and {b2} both detected"
        elif sep == 1:
            # of two adjacent bins at most one is a local maximum (section 17.4)
            ok = first and all(e[0] != b2 for e in ent)
            want = f"bin {b1} detected and bin {b2} next to it no entry"
        else:
            ok = first
            want = f"bin {b1} of both tones detected"
        self.logger.info(f"FE_MON {what} cfg={self.cfg_name}: N {self.npts}, tones at bins {b1} "
                         f"and {b2} ({sep} apart); entries (bin, ratio/16, detected) {top}, "
                         f"floor {g[-1].det['floor']}, {g[-1].det['ndet']} detected")
        if not ok:
            self.error(f"{what}: strongest entries {top}, {want} expected")

    async def body(self):
        await self.one(1.5e6, 2.5e6, "two tones 1 MHz apart")
        step = 3 * FS / self.npts
        await self.one(1.5e6, 1.5e6 + step, "two tones three bins apart")
