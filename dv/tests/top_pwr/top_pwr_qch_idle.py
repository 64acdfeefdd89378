"""Top level, Q-Channel quiesce while idle, then work after the exit.

After reset, with no channel running, no job and no record staged, the controller drives
QREQn low (on the bus clock, Q-Channel checker on). Checked against the power chapter and the
register map:
- QACTIVE is low (no work pending) before the request;
- the device accepts: QACCEPTn falls with QDENY low all along, within the bound below;
  QCH_STATUS reads 0x0000_0782 (Q_STOPPED, QUIESCE, DMA_QUIESCE, CORE_DONE, DMA_IDLE);
  registers answer while stopped (SCRATCH written and read back);
- QREQn high: the device leaves through Q_EXIT to Q_RUN (QACCEPTn high), QCH_STATUS
  0x0000_0418;
- QCH_ACC_COUNT = 2, QCH_DENY_COUNT = 0, QCH_REQ_CYCLES of the last request within the
  bound;
- a second request and exit work the same way (the sequence re-arms);
- after the exit a channel started on a short-code satellite tracks: every record in ring 0
  bit-exact against dv/acg_model/top.py (no gap: the channel started after the exit), no
  RESUME bit.
The power chapter estimates about 30 bus cycles from QREQn low to QACCEPTn low in an idle
block; the test fails an accept later than 1,000 bus cycles (a hang) and prints the measured
figure on TOP_PWR_MEAS against that estimate."""

import pyuvm

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import (QCH_ACC_COUNT, QCH_DENY_COUNT, QCH_REQ_CYCLES, QCH_STATUS,
                                 QCH_STATUS_RUN_IDLE, QCH_STATUS_STOPPED_IDLE, TopPwrTestBase)
from acg_model import top as tm

ACCEPT_BOUND = 1000
CHAN = 2
N_EPOCHS = 16
SCRATCH = 0x0000C


@pyuvm.test()
class TopPwrQchIdle(TopPwrTestBase):
    SEED = 7201

    async def body(self):
        d = self.dut
        if int(d.qactive.value):
            self.error("QACTIVE high with no work pending after reset")
        lat = []
        for k in range(2):
            ans, n = await self.quiesce(limit=4000)
            if ans != "accept":
                self.error(f"request {k} while idle: answer {ans} after {n} bus cycles "
                           f"(accept expected)")
                await self.exit_quiesce()
                return
            lat.append(n)
            if n > ACCEPT_BOUND:
                self.error(f"request {k}: accept after {n} bus cycles, bound {ACCEPT_BOUND}")
            st = await self.rd(QCH_STATUS)
            if st != QCH_STATUS_STOPPED_IDLE:
                self.error(f"stopped: QCH_STATUS 0x{st:08x}, 0x{QCH_STATUS_STOPPED_IDLE:08x} "
                           f"expected")
            await self.wr(SCRATCH, 0x5A5A_0000 + k)
            v = await self.rd(SCRATCH)
            if v != 0x5A5A_0000 + k:
                self.error(f"SCRATCH 0x{v:08x} while stopped")
            await self.exit_quiesce()
            st = await self.rd(QCH_STATUS)
            if st != QCH_STATUS_RUN_IDLE:
                self.error(f"after the exit: QCH_STATUS 0x{st:08x}, "
                           f"0x{QCH_STATUS_RUN_IDLE:08x} expected")
        deny = await self.rd(QCH_DENY_COUNT)
        acc = await self.rd(QCH_ACC_COUNT)
        if deny or acc != 2:
            self.error(f"QCH_DENY_COUNT {deny}, QCH_ACC_COUNT {acc} after two accepted "
                       f"requests")
        req = await self.rd(QCH_REQ_CYCLES)
        if not 0 < req <= ACCEPT_BOUND:
            self.error(f"QCH_REQ_CYCLES {req} for an accept in an idle block")
        if any(v == 1 for _, v in self.qmon.events["qdeny"]):
            self.error("QDENY rose during an accepted request")
        # work after the exit
        self.require_tracking()
        run = ps.ShortCodeRun(self.cfg_name, self.cfg, [CHAN], N_EPOCHS, seed=41, cn0=66.0)
        await self.start_short_run(run)
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        exp = run.expected(self.hw)
        nxt = self.check_records(exp, got, {CHAN: max(1, len(exp[CHAN]) - 3)})
        self.check_resume_flags(got, {})
        await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN])
        await self.check_commit_counts(len(got))
        self.logger.info(f"TOP_PWR_MEAS qch_idle {self.cfg_name}: accept after {lat} bus "
                         f"cycles (chapter estimate about 30), QCH_REQ_CYCLES {req}; "
                         f"{len(got)} records bit-exact after the exit (WR_IDX 0x{wr:x})")
        self.check_sent(0, run.sig)
        if tm.status_state(await self.rd(tm.chan_addr(CHAN, tm.CH_STATUS))) != tm.ST_RUN:
            self.error(f"channel {CHAN} not in RUN at the end")
