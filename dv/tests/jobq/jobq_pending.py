"""pending_o (job queue chapter, Ports: some entry is PENDING; power chapter, Quiesce: it keeps
QACTIVE high while a job waits, also while JQ_CTRL.HOLD or a quiesce holds it). Besides the
environment's check of every cycle against the model, the case holds each state for a few
hundred cycles and reads pending_o there itself:
1. JQ_CTRL.HOLD = 1, one descriptor submitted: pending_o high while it waits (JQ_PENDING and
   the entry's word 15 show it PENDING), low again after its cancel;
2. under HOLD two entries submitted and one of them cancelled: pending_o stays high; HOLD
   released: the job starts and, while the engine holds it, pending_o is low with busy_o high
   (a running job is not a pending one);
3. with that job running two more submitted: pending_o high behind the running job, low once
   both have run;
4. quiesce_i high, one submitted: pending_o high while the quiesce holds it, low after it
   started once quiesce_i fell."""

import pyuvm

from acg_env.jobq_env import JobqTestBase
from acg_model import jobq as jm

HOLD_CYCLES = 300
PEND_SETTLE = 4  # cycles after a register answer before pending_o is read here


@pyuvm.test()
class JobqPending(JobqTestBase):
    SEED = 7707
    WATCHDOG_CYCLES = 200000

    async def expect_pending(self, want, cycles, what):
        """pending_o read in each of 'cycles' cycles."""
        bad = 0
        for _ in range(cycles):
            await self.wait_cycles(1)
            if int(self.dut.pending_o.value) != want:
                bad += 1
        if bad:
            self.error(f"{what}: pending_o differs from {want} in {bad} of {cycles} cycles")

    async def wait_started(self, n):
        for _ in range(4000):
            if len(self.started) >= n and self.run is not None:
                return True
            await self.wait_cycles(1)
        self.error(f"job {n} did not start")
        return False

    async def scenario(self):
        g = jm.GLB_BASE
        if not hasattr(self.dut, "pending_o"):
            self.error("the bench has no pending_o")
            return
        await self.expect_pending(0, 50, "empty queue")
        # 1. one job held by HOLD, then cancelled
        await self.wr(g + jm.GLB_CTRL, 1)
        self.model.hold = 1
        await self.submit(0)
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(1, HOLD_CYCLES, "one job pending under HOLD")
        pend = await self.rd(g + jm.GLB_PENDING)
        s15 = await self.rd(jm.desc_addr(0, 15))
        if pend != 1 or s15 & 3 != jm.PENDING:
            self.error(f"under HOLD: JQ_PENDING 0x{pend:x}, entry 0 word 15 0x{s15:x}")
        await self.wr(g + jm.GLB_CANCEL, 1 | 0 << 8)
        self.model.cancel(0)
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(0, HOLD_CYCLES, "after the cancel")
        # 2. two submitted, one cancelled, HOLD released with the engine holding the job
        await self.submit(1)
        await self.submit(2)
        await self.wr(g + jm.GLB_CANCEL, 1 | 1 << 8)
        self.model.cancel(1)
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(1, HOLD_CYCLES, "one of two left pending under HOLD")
        self.engine_hold = True
        await self.wr(g + jm.GLB_CTRL, 0)
        self.model.hold = 0
        if not await self.wait_started(1):
            self.engine_hold = False
            return
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(0, HOLD_CYCLES, "the only job running")
        if not int(self.dut.busy_o.value):
            self.error("busy_o low while the engine holds the job")
        # 3. two more behind the running job
        await self.submit(3)
        await self.submit(0)
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(1, HOLD_CYCLES, "two jobs pending behind a running one")
        self.engine_hold = False
        await self.wait_idle()
        await self.expect_pending(0, 50, "after all ran")
        if self.started != [2, 3, 0] and self.started != [2, 0, 3]:
            self.error(f"started {self.started}")
        # 4. held by quiesce_i
        self.dut.quiesce_i.value = 1
        await self.wait_cycles(2)
        await self.submit(1)
        await self.wait_cycles(PEND_SETTLE)
        await self.expect_pending(1, HOLD_CYCLES, "one job pending under quiesce_i")
        n = len(self.started)
        self.dut.quiesce_i.value = 0
        await self.wait_idle()
        if len(self.started) != n + 1:
            self.error("the job held by quiesce_i did not start after it fell")
        await self.expect_pending(0, 50, "after the quiesce")
        await self.check_globals()
        self.require_cover(["pending_high_idle", "pending_high_running"])
