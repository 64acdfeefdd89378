"""Automatic engage and release with hysteresis, bit-exact: monitor on (one capture a group,
the shortest repetition interval R of the configuration), every notch in AUTO with TRACK,
ENG_CNT = REL_CNT = 2; a CW tone over the noise for the first five groups, then noise alone
for four. Words, CNT_NSAT and every interference register (monitor counts, detector entries
and floor, NOTCH_STAT with ENGC and RELC, NOTCH_THETA, INTF_STAT, INTF_CAUSE) against the
model. Independently of the model: notch 0 engages at block 2 R / 32 + 1 (the decision of the
second detecting group, one block after its boundary), at the frequency word of the tone's bin
(round(f N / 81.84 MHz)); it releases two groups after the tone ends; a second notch (main
configuration) never takes the entry the first one holds (claimed); ENGAGE, RELEASE and
DETECT are set."""

import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

FS = sg.FS_PORT
F_TONE = -3.1e6


@pyuvm.test()
class FeNotchAuto(FeIntfTestBase):
    SEED = 1501
    WATCHDOG_CYCLES = 600000

    async def body(self):
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        n_on, n_all = 5 * r, 9 * r + 64
        tone = sg.Tone(F_TONE, 3.0, phase=0.2, start=0, length=n_on)
        sig = sg.composite([], n_all, bits=bits, seed=41, interference=[tone])
        st = default_static(self.cfg_name, 20, seed=2)
        st.intf = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        idyn = fi.IntfDynamic(k=8, step=12, eng_ratio=0x200, rel_ratio=0x100, eng_cnt=2,
                              rel_cnt=2,
                              notches=[fi.NotchHost(fi.MODE_AUTO, 1, 0)] * self.nn)
        dyn = fem.FeDynamic(gain=gain, shift=shift, intf=idyn)
        res = await self.run_intf(st, dyn, sig, what="auto engage and release")
        blocks = res.intf.blocks
        e0 = [b[0][0] for b in blocks]
        first = next((k for k, e in enumerate(e0) if e), None)
        k_eng = 2 * r // fi.BLOCK + 1
        b_tone = int(round(F_TONE * self.npts / FS)) % self.npts
        if first != k_eng:
            self.error(f"notch 0 engaged at block {first}, expected {k_eng}")
        elif blocks[first][0][1] != fi.bin_word(b_tone, self.lg):
            self.error(f"notch 0 engaged at 0x{blocks[first][0][1]:08x}, the bin word of bin "
                       f"{b_tone} expected")
        last = max((k for k, e in enumerate(e0) if e), default=None)
        # the tone's last group is group 5 (capture 4); groups 6 and 7 count RELC to 2: the
        # release is the decision of capture 6, entering block 7 R / 32 + 1
        k_rel = 7 * r // fi.BLOCK + 1
        if last is None or last + 1 != k_rel:
            self.error(f"notch 0 last engaged in block {last}, release expected at block "
                       f"{k_rel}")
        if self.nn >= 2 and any(b[1][0] for b in blocks):
            self.error("notch 1 engaged on the entry notch 0 holds")
        want = fi.CAUSE_ENGAGE | fi.CAUSE_RELEASE | fi.CAUSE_DETECT
        if self.causes(res) & want != want:
            self.error(f"model causes 0x{self.causes(res):02x}, ENGAGE, RELEASE and DETECT "
                       "expected")
        th_end = blocks[last][0][1] if last is not None else 0
        self.logger.info(f"auto: R {r}, {len(res.intf.groups)} groups; notch 0 engaged in "
                         f"blocks {first} .. {last} (bin {b_tone}, tone {F_TONE / 1e6} MHz, "
                         f"TH at release {fi.freq_word(0) + th_end * FS / 2 ** 32 / 1e6:.4f} "
                         f"MHz wrapped)")
