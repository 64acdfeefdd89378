"""Finger words of the host window and the templates (channel chapter, host window and
global block): FINGER f at 0x070 + 4 f is listed for f < num_fingers only, and offsets not
listed answer err = 1. Every finger offset 0x070 .. 0x08C is written with a random value and
read back, through a claimed channel's window (shadow bank, and the active bank with
CTRL.RD_ACTIVE after START) and through every template: a listed one answers OKAY and reads
what was written, one not listed answers err with RDATA 0, writes nothing and sets no
sticky bit. What a refused write would have stored is also looked for where the banks are
used: the first context load after START carries the channel's active bank, the first load
after a handover from each template carries that template, both compared beat by beat with
the model's bank (finger words at and above num_fingers still at their reset value 0)."""

import pyuvm

from acg_env.chan_env import START_FIELDS, ChanTestBase
from acg_model import chan as cm
from acg_model import lane as lm
from chan_common import wait_init

FINGER_OFFS = [0x070 + 4 * f for f in range(lm.MAX_FINGERS)]


@pyuvm.test()
class ChanFingers(ChanTestBase):
    SEED = 7105
    WATCHDOG_CYCLES = 100000

    def tpl_addr(self, t, off):
        return cm.GLOBAL_BASE + cm.G_TEMPLATE + 0x100 * t + off

    def check_answer(self, what, op, exp_err, exp_rdata=None):
        if op.err != exp_err:
            self.error(f"{what}: err {op.err}, expected {exp_err}")
        if exp_rdata is not None and op.rdata != exp_rdata:
            self.error(f"{what}: RDATA 0x{op.rdata:08x}, expected 0x{exp_rdata:08x}")

    async def tpl_write(self, t, off, val):
        op = await self.reg(self.tpl_addr(t, off), True, val)
        self.check_answer(f"template {t} write 0x{off:03x}", op,
                          self.model.template_write(t, off, val))

    async def tpl_read(self, t, off):
        op = await self.reg(self.tpl_addr(t, off))
        rdata, err = self.model.template_read(t, off)
        self.check_answer(f"template {t} read 0x{off:03x}", op, err, rdata)

    async def win_read(self, c, off, what):
        op = await self.reg(self.win(c, off))
        rdata, err = self.model.shadow_read(c, off)
        self.check_answer(f"chan {c} {what} read 0x{off:03x}", op, err, rdata)

    async def fingers_rw(self, c):
        """Every finger offset of channel c's window: random write (err against the model,
        shadow_write checks it), then read back."""
        for off in FINGER_OFFS:
            await self.shadow_write(c, off, int(self.rng.integers(0, 1 << 32)))
            if (off - 0x070) // 4 >= self.hw["num_fingers"]:
                self.hit("cp_finger_unlisted_write")
        for off in FINGER_OFFS:
            await self.win_read(c, off, "shadow")

    async def rd_active_reads(self, c):
        await self.wwin(c, cm.R_CTRL, 1, expect_err=0)
        self.model.ch[c].ctrl = 1
        for off in FINGER_OFFS:
            await self.win_read(c, off, "active")
        await self.wwin(c, cm.R_CTRL, 0, expect_err=0)
        self.model.ch[c].ctrl = 0

    async def first_load(self, c, what):
        ld = self.load(0, c, START_FIELDS)
        await self.wait_until(lambda: ld.last_cycle >= 0, what=f"first load {what}")
        self.hit("cp_finger_load_checked")

    async def body(self):
        self.start_loop()
        rng = self.rng
        m = self.model
        await wait_init(self)
        # ----- templates: a valid configuration, then every finger word written and read
        for t in range(m.tpl):
            for off, v in self.valid_cfg(eps=int(rng.integers(100, 5000))).items():
                await self.tpl_write(t, off, v)
            for off in FINGER_OFFS:
                await self.tpl_write(t, off, int(rng.integers(0, 1 << 32)))
            for off in FINGER_OFFS:
                await self.tpl_read(t, off)
        # ----- a claimed channel's window
        c = int(rng.integers(0, self.nch))
        await self.cmd(c, cm.CMD_CLAIM)
        await self.write_cfg(c, self.valid_cfg())
        await self.fingers_rw(c)
        await self.check_status(c, "after the finger writes")
        # START copies the shadow bank: active-bank reads and the first load's configuration
        await self.start_channel(c, {}, sidx=int(rng.integers(0, 1 << 40)))
        await self.rd_active_reads(c)
        await self.first_load(c, "after START")
        # ----- a handover from each template: its first load and the new channel's window
        for t in range(m.tpl):
            _, (ok, hc, _), _ = await self.handover(self.ho_req(t + 1, tpl=t))
            if not ok:
                self.error(f"handover from template {t} refused with free channels")
                continue
            await self.wait_cycles(30)  # INIT
            await self.first_load(hc, f"after the handover from template {t}")
            for off in FINGER_OFFS:
                await self.win_read(hc, off, f"shadow (template {t})")
            await self.rd_active_reads(hc)
        await self.check_status(c, "at the end")
        print(f"CHAN_FINGERS cfg={self.cfg_name} fingers={self.hw['num_fingers']} "
              f"cover={sorted(self.cover.items())}")
