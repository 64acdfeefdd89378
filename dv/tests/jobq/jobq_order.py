"""Start order and job fields: random descriptors with random priorities submitted at random
times while jobs run (each start checked against the model's best pending entry: highest PRIO,
then oldest), then batches submitted under JQ_CTRL.HOLD and released at once (the whole start
order fixed by the model; JQ_STATUS under HOLD: HOLD set, BUSY clear, the pending count, the
reserved bits 0). Every job's fields, every handover request and every record
(engine STATUS 0, 1, 2, 5, 6, 7 and the handover's 3 and 4) are checked against the model by
the environment; at the end the counters and JQ_PENDING are compared with the model."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm

# JQ_STATUS bits the register table leaves undefined ([7:6], [15:12], [31:29]): read as 0.
STATUS_RESERVED = 0xE000_F0C0

REQUIRED = ["cp_jobq_priority_order", "cp_jobq_age_order", "cp_handover_ok",
            "cp_handover_no_free"] + [f"status_{s}" for s in range(8)]


@pyuvm.test()
class JobqOrder(JobqTestBase):
    SEED = 7101
    WATCHDOG_CYCLES = 400000

    async def scenario(self):
        rng = self.rng
        g = jm.GLB_BASE
        # random submits while jobs run
        for _ in range(60):
            free = self.free_entries()
            if free:
                await self.submit(int(rng.choice(free)))
            await self.wait_cycles(int(rng.integers(0, 40)))
        await self.wait_idle()
        # batches under HOLD: the model fixes the whole order
        for _ in range(8):
            await self.wr(g + jm.GLB_CTRL, 1)
            self.model.hold = 1
            n = int(rng.integers(2, self.D + 1))
            order_before = len(self.started)
            for e in list(self.free_entries())[:n]:
                await self.submit(e, prio=int(rng.integers(0, 3)))
            st = await self.rd(g + jm.GLB_STATUS)
            if not st >> 3 & 1 or st & 1:
                self.error(f"JQ_STATUS 0x{st:x} under HOLD with nothing running")
            if st & STATUS_RESERVED:
                self.error(f"JQ_STATUS 0x{st:x}: reserved bits set (mask 0x{STATUS_RESERVED:x})")
            npend = bin(self.model.pending_mask()).count("1")
            if st >> 24 & 0x1F != npend:
                self.error(f"JQ_STATUS 0x{st:x}: {st >> 24 & 0x1F} pending entries, "
                           f"expected {npend}")
            exp_order = self.model.order()
            await self.check_globals()
            await self.wr(g + jm.GLB_CTRL, 0)
            self.model.hold = 0
            await self.wait_idle()
            got = self.started[order_before:]
            if got != exp_order:
                self.error(f"start order {got}, expected {exp_order}")
        await self.check_globals()
        await self.check_states()
        self.require_cover(REQUIRED)
