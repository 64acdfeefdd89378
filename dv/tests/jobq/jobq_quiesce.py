"""quiesce_i: with jobs pending, a high quiesce_i holds new starts (busy_o stays low,
JQ_STATUS.QUIESCE reads 1, the entries stay pending); a job already running finishes with its
record; when quiesce_i falls the pending jobs start in the model's order."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm


@pyuvm.test()
class JobqQuiesce(JobqTestBase):
    SEED = 7404
    WATCHDOG_CYCLES = 200000

    async def scenario(self):
        rng = self.rng
        g = jm.GLB_BASE
        for rnd in range(4):
            if rnd % 2:
                # a running job finishes under quiesce
                self.engine_hold = True
                await self.submit(int(rng.choice(self.free_entries())))
                for _ in range(2000):
                    await self.wait_cycles(1)
                    if self.run is not None:
                        break
            self.dut.quiesce_i.value = 1
            await self.wait_cycles(2)
            self.engine_hold = False
            for e in self.free_entries()[:3]:
                await self.submit(e)
            n = len(self.started)
            await self.wait_cycles(int(rng.integers(100, 400)))
            st = await self.rd(g + jm.GLB_STATUS)
            if not st >> 2 & 1:
                self.error(f"JQ_STATUS 0x{st:08x}: QUIESCE not set")
            if self.run is not None:
                self.error("a job runs after quiesce (the one before it did not finish)")
            if len(self.started) != n:
                self.error("a job started under quiesce")
            if self.model.pending():
                self.cov("cp_jobq_quiesce")
            await self.check_globals()
            exp_order = self.model.order()
            self.dut.quiesce_i.value = 0
            await self.wait_idle()
            if self.started[n:] != exp_order:
                self.error(f"start order after quiesce {self.started[n:]}, expected {exp_order}")
        self.require_cover(["cp_jobq_quiesce"])
