"""Spectrum monitor read through the register window and the strongest-bin report: the monitor
averaging four captures a group (AVG = 2) at the shortest repetition interval, notches off;
(1) two CW tones 1 MHz apart (1.5 and 2.5 MHz, 6 and 0 dB over the noise of the port
band); (2) two tones three bins apart. After each stream every bin of the result RAM is read through MON_IDX
and MON_BIN (answered in the third cycle) and compared with the model's P of the last group,
and the detector registers (DET_STAT, DET_FLOOR, DET0 .. DET3) with the model's entries.
Independently of the model: the strongest entry is the bin of the stronger tone
(round(f N / 81.84 MHz)), the next entry the weaker one's, both detected. Tones 1 MHz apart
are two bins apart only in the main configuration (319.7 kHz bins); in the smallest (1.279
MHz bins) the requirement of two detections for them is checked and fails there (known
issues), the second stream shows two detections at three bins."""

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
        ent = g[-1].det["entries"]
        top = [(e[0], e[2], e[3]) for e in ent[:2]]
        ok = len(ent) >= 2 and ent[0][0] == b1 and ent[1][0] == b2 and ent[0][3] and ent[1][3]
        self.logger.info(f"FE_MON {what} cfg={self.cfg_name}: N {self.npts}, tones at bins {b1} "
                         f"and {b2}; entries (bin, ratio/16, detected) {top}, floor "
                         f"{g[-1].det['floor']}, {g[-1].det['ndet']} detected")
        if not ok:
            self.error(f"{what}: strongest entries {top}, bins {b1} and {b2} both detected "
                       "expected")

    async def body(self):
        await self.one(1.5e6, 2.5e6, "two tones 1 MHz apart")
        step = 3 * FS / self.npts
        await self.one(1.5e6, 1.5e6 + step, "two tones three bins apart")
