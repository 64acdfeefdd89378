"""Interference cause register and event output: four streams of the same stimulus (monitor
at the shortest interval with one capture a group, notch 0 in AUTO with ENG_CNT = 2, a CW tone
over the noise for three groups: three DETECT events and one ENGAGE) with INTF_MASK = 0, DETECT
only, ENGAGE only and all causes. INTF_CAUSE holds DETECT and ENGAGE in every stream (set
whatever the mask); intf_evt pulses once in each cycle with an unmasked event: 0, 3, 1 and 4
pulses (the model's event count, the events of a group and of a decision falling in different
cycles). Write-one-to-clear: writing one cause bit clears that bit alone; writing 0 changes
nothing."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg


@pyuvm.test()
class FeIntfIrq(FeIntfTestBase):
    SEED = 2001
    WATCHDOG_CYCLES = 400000

    async def body(self):
        self.require_evt()
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        n = 3 * r + self.npts // 2
        sig = sg.composite([], n, bits=bits, seed=61,
                           interference=[sg.Tone(-2.0e6, 6.0, phase=1.0)])
        st = default_static(self.cfg_name, 20, seed=2)
        st.intf = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        notches = [fi.NotchHost(fi.MODE_AUTO, 1, 0)] + [fi.NotchHost()] * (self.nn - 1)
        dyn = fem.FeDynamic(gain=gain, shift=shift,
                            intf=fi.IntfDynamic(eng_cnt=2, notches=notches))
        for mask in (0x00, fi.CAUSE_DETECT, fi.CAUSE_ENGAGE, 0x1F):
            await self.wr(fi.INTF_MASK, mask)
            p0 = len(self.imon.pulses)
            res = await self.run_intf(st, dyn, sig, what=f"mask 0x{mask:02x}")
            pulses = len(self.imon.pulses) - p0
            ev = {}
            for m, bit in res.intf.events:
                ev.setdefault(bit, set()).add(m)
            n_det = len(ev.get(fi.CAUSE_DETECT, ()))
            n_eng = len(ev.get(fi.CAUSE_ENGAGE, ()))
            if (n_det, n_eng) != (3, 1):
                self.error(f"model: {n_det} DETECT and {n_eng} ENGAGE events, 3 and 1 expected")
            want = (n_det if mask & fi.CAUSE_DETECT else 0) + (n_eng if mask & fi.CAUSE_ENGAGE
                                                             else 0)
            self.logger.info(f"mask 0x{mask:02x}: {pulses} intf_evt pulses, {want} expected")
            if pulses != want:
                self.error(f"mask 0x{mask:02x}: {pulses} intf_evt pulses, {want} expected")
        # write-one-to-clear, one bit at a time
        cause = await self.rd(fi.INTF_CAUSE)
        want = fi.CAUSE_DETECT | fi.CAUSE_ENGAGE
        if cause != want:
            self.error(f"INTF_CAUSE 0x{cause:02x}, 0x{want:02x} expected")
        await self.wr(fi.INTF_CAUSE, 0)
        await self.check_reg(fi.INTF_CAUSE, want, "INTF_CAUSE after writing 0")
        await self.wr(fi.INTF_CAUSE, fi.CAUSE_DETECT)
        await self.check_reg(fi.INTF_CAUSE, fi.CAUSE_ENGAGE, "INTF_CAUSE after clearing DETECT")
        await self.wr(fi.INTF_CAUSE, fi.CAUSE_ENGAGE | fi.CAUSE_JAM)
        await self.check_reg(fi.INTF_CAUSE, 0, "INTF_CAUSE after clearing ENGAGE")
