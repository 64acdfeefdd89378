"""Reset under traffic: jobs pending and one running when rst_ni falls, at random points (the
phase of the running job at each reset is counted in the cover summary: read-out, offered,
engine, handover, record); after the reset and the descriptor clear every entry reads EMPTY
with all words 0, the counters and JQ_PENDING read 0, no record or request of the old traffic
appears, and new jobs run and are checked against the model."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm


@pyuvm.test()
class JobqReset(JobqTestBase):
    SEED = 7505
    WATCHDOG_CYCLES = 300000

    async def scenario(self):
        rng = self.rng
        for rnd in range(8):
            for e in self.free_entries()[:3]:
                await self.submit(e)
            await self.wait_cycles(int(rng.integers(1, 60)))
            await self.reset_dut(int(rng.integers(2, 10)))
            await self.check_globals()
            await self.check_states()
            for e in range(self.D):
                for w in range(15):
                    v = await self.rd(jm.desc_addr(e, w))
                    if v != 0:
                        self.error(f"entry {e} word {w} 0x{v:x} after reset")
                        break
            for _ in range(6):
                free = self.free_entries()
                await self.submit(int(rng.choice(free)))
                await self.wait_cycles(int(rng.integers(0, 30)))
            await self.wait_idle()
            await self.check_globals()
