"""Cancel and abort: under JQ_CTRL.HOLD a pending entry is cancelled (JQ_PENDING, word 15 EMPTY,
JQ_CANCELLED; it never starts and writes no record), a cancel of an entry that is not pending
is ignored; the running job is aborted through JQ_ABORT while the engine holds it (abort_o
rises, the engine answers STATUS 5, the record carries STATUS 5 with JOB_ERR), and an abort
that names another entry leaves abort_o low. Also an abort while the job is still being read
out or offered (job queue chapter, host rules): the job ends in the queue, the offer is
withdrawn, abort_o stays low, and the STATUS 5 record (JOB_ID, START_SIDX the descriptor's
START field, every other field 0) starts five cycles after the request (cp_jobq_abort_in_queue,
cp_jobq_abort_read_out)."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm


@pyuvm.test()
class JobqCancelAbort(JobqTestBase):
    SEED = 7202
    WATCHDOG_CYCLES = 200000

    async def scenario(self):
        rng = self.rng
        g = jm.GLB_BASE
        for rnd in range(6):
            # cancel
            await self.wr(g + jm.GLB_CTRL, 1)
            self.model.hold = 1
            free = self.free_entries()
            subs = free[:max(2, len(free) // 2)]
            for e in subs:
                await self.submit(e)
            victim = int(rng.choice(subs))
            await self.wr(g + jm.GLB_CANCEL, 1 | victim << 8)
            self.model.cancel(victim)
            other = [e for e in range(self.D) if e not in subs]
            if other:
                o = int(rng.choice(other))
                await self.wr(g + jm.GLB_CANCEL, 1 | o << 8)
                self.model.cancel(o)   # not pending: the model ignores it too
            await self.check_globals()
            await self.check_states()
            n_before = len(self.started)
            await self.wr(g + jm.GLB_CTRL, 0)
            self.model.hold = 0
            await self.wait_idle()
            if victim in self.started[n_before:]:
                self.error(f"cancelled entry {victim} started")
            # abort of the running job, held by the engine
            self.engine_hold = True
            e = int(rng.choice(self.free_entries()))
            await self.submit(e)
            early = rnd % 2 == 1
            for _ in range(2000):
                await self.wait_cycles(1)
                if self.run is not None and (early or self.run["accepted"] is not None):
                    break
            if self.run is None:
                self.error("job did not start")
                self.engine_hold = False
                continue
            wrong = (e + 1) % self.D
            await self.wr(g + jm.GLB_ABORT, 1 | wrong << 8)
            await self.wait_cycles(30 if not early else 2)
            if self.run is not None and self.run["abort_seen"]:
                self.error(f"abort naming entry {wrong} raised abort_o for entry {e}")
            self.run["abort_pending"] = True
            await self.wr(g + jm.GLB_ABORT, 1 | e << 8)
            engine = self.run is not None and self.run["accepted"] is not None
            if self.run is not None:
                self.run["abort_req"] = self.cycle
            if engine:
                # the engine holds the job: ABORT reads 1 until its result
                st = await self.rd(g + jm.GLB_STATUS)
                if not st >> 4 & 1:
                    self.error(f"JQ_STATUS 0x{st:x}: ABORT not set after the abort")
            self.engine_hold = False
            n_rec = len(self.records)
            await self.wait_idle()
            if len(self.records) != n_rec + 1 or self.records[-1] != (e, jm.ST_ABORT):
                self.error(f"aborted entry {e}: records {self.records[n_rec:]}")
        await self.check_globals()
        self.require_cover(["cp_jobq_abort_in_queue", "cp_jobq_abort_read_out"])
