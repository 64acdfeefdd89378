"""Register map edges: descriptors i >= JQ_DEPTH and unlisted offsets of the global window
answer err = 1 for reads and writes (and change nothing: the counters and states stay the
model's); JQ_CANCEL ignores the entry bits above log2 JQ_DEPTH (smallest configuration); a
cancel with [0] = 0 does nothing."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm


@pyuvm.test()
class JobqRegErr(JobqTestBase):
    SEED = 7606
    WATCHDOG_CYCLES = 100000

    async def scenario(self):
        rng = self.rng
        g = jm.GLB_BASE
        bad = [jm.desc_addr(self.D, 0), jm.desc_addr(self.D, 15), g + 0x018, g + 0x01C,
               g + 0x040, g + 0x0FC]
        if self.D < 16:
            bad.append(jm.desc_addr(15, 3))
        for a in bad:
            await self.rd(a, exp_err=1)
            await self.wr(a, int(rng.integers(0, 1 << 32)) | 1, exp_err=1)
        await self.wr(g + jm.GLB_CTRL, 1)
        self.model.hold = 1
        await self.submit(1)
        await self.submit(2)
        await self.wr(g + jm.GLB_CANCEL, 0 | 1 << 8)   # [0] = 0: no cancel
        idx = 1 | (self.D if self.D < 16 else 0)
        await self.wr(g + jm.GLB_CANCEL, 1 | idx << 8)
        self.model.cancel(1)
        await self.check_globals()
        await self.check_states()
        await self.wr(g + jm.GLB_CTRL, 0)
        self.model.hold = 0
        await self.wait_idle()
        if self.started != [2]:
            self.error(f"started {self.started}, expected [2]")
        await self.check_globals()
