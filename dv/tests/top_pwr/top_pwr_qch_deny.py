"""Top level, Q-Channel quiesce denied: by the time-out and by a full ring, with tracking going
on as before each denial.

One channel tracks a short-code satellite (one code period of 64 band samples per epoch,
about 1,300 bus cycles). Checked against the power chapter (deny cases) and the register map:
1. Time-out: QCH_TMO = 8 bus cycles, shorter than the shortest accept (about 30 bus cycles in
   an idle block); QREQn low: the device denies (QDENY high, QACCEPTn never low),
   QCH_DENY_COUNT = 1; QREQn high returns to Q_RUN; QCH_STATUS.DENY_CAUSE = 3 (TIMEOUT);
2. Full ring: ring 0 of 4 KiB (30 records fit), RD_IDX left at 0 so that the ring fills and the
   DMA drops the channel's later records (DROP.RING); QCH_TMO back to 0xFFFF. The channel
   closes each epoch in one short slot and sits at its boundary between slots (it waits
   until the whole next epoch is buffered), where a request parks at once with no record
   staged and is accepted. So QREQn falls in the cycle after the scheduler opens a slot of
   the channel (read-only probe of its slot flag): the park waits for that slot's end, its
   record is presented during the request and dropped at the full ring (DMA full_drop_o seen
   in Q_REQUEST), and the device denies with DENY_CAUSE = 2 (RING_FULL), QCH_DENY_COUNT = 2;
   QREQn high returns to Q_RUN;
- a denied request leaves every unit running as before: the channel's EPOCH_CNT keeps
  growing through both requests, no record carries RESUME, and every record in ring 0 (the
  first 30, up to the ring-full drop) is bit-exact against dv/acg_model/top.py with no gap;
  after RD_IDX is moved up the ring accepts records again.
Prints TOP_PWR_MEAS: deny latencies in bus cycles, and for the ring-full case the core cycles
from the slot's opening to the drop pulse."""

import pyuvm
from cocotb.utils import get_sim_time
from cocotb.triggers import RisingEdge

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import (DENY_RING_FULL, DENY_TIMEOUT, Q_REQUEST, QCH_DENY_COUNT,
                                 QCH_STATUS, QCH_TMO, QuiesceProbe, TopPwrTestBase, deny_cause)
from acg_env.top_trk_env import R_DROP, RING0
from acg_model import top as tm

CHAN = 6
TMO_SHORT = 8
TMO_LONG = 0xFFFF
R_RD_IDX = 0x18
N_EPOCHS = 60
MID_EPOCH_WAIT = 400  # bus cycles after the EPOCH_CNT read (time-out case)
SLOT_WAIT_LIMIT = 20000  # core cycles: a slot opens once an epoch (about 1,300 cycles)


@pyuvm.test()
class TopPwrQchDeny(TopPwrTestBase):
    SEED = 7601
    RING = tm.RingSetup(base=0x0_7000_0000, size_log2=12, burst_len=8, burst_tmo=0,
                        irq_count=1, irq_tmo=0)

    async def deny_once(self, what, n_expected, cause, at_slot=False):
        cnt0 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        if at_slot:
            # The request must find a record still to come: QREQn falls in the cycle after a
            # slot of the channel opens (the record of its close follows the slot end).
            if await self.qprobe.wait_rise("slot_open", SLOT_WAIT_LIMIT) is None:
                self.error(f"{what}: no slot of channel {CHAN} opened in {SLOT_WAIT_LIMIT} "
                           f"core cycles")
                return None
            t_slot = get_sim_time("ps")
        else:
            for _ in range(MID_EPOCH_WAIT):
                await RisingEdge(self.dut.clk_bus)
        t0 = get_sim_time("ps")
        at_req = dict(self.qprobe.now)
        ans, n = await self.quiesce(limit=200000)
        if ans != "deny":
            self.error(f"{what}: answer {ans} after {n} bus cycles, deny expected")
        # What the request found (scheduler slot and open-epoch flags of the channel, park,
        # loop engine busy, DMA idle) and what changed until the answer, for the log.
        seen = [(round((t - t0) / 1000, 1), k, v) for t, k, v in self.qprobe.since(t0)]
        self.logger.info(f"{what}: probes at QREQn low {at_req}; changes until the answer "
                         f"(ns from QREQn low, name, value): {seen}")
        if at_slot:
            drops = self.qprobe.drops_in_state(t0, Q_REQUEST)
            if not drops:
                self.error(f"{what}: no DMA full_drop_o pulse seen in Q_REQUEST (probe at "
                           f"QREQn low: {at_req})")
            else:
                self.drop_after_slot = int(round((drops[0] - t_slot) / self.core_period_ps))
        await self.exit_quiesce()
        st = await self.rd(QCH_STATUS)
        if st & 0x3F != 0x18 or deny_cause(st) != cause:
            self.error(f"{what}: QCH_STATUS 0x{st:08x} after the exit, Q_RUN with DENY_CAUSE "
                       f"{cause} expected")
        cnt = await self.rd(QCH_DENY_COUNT)
        if cnt != n_expected:
            self.error(f"{what}: QCH_DENY_COUNT {cnt}, {n_expected} expected")
        if any(v == 0 for _, v in self.qmon.events["qacceptn"]):
            self.error(f"{what}: QACCEPTn fell")
        await self.wait_epoch_cnt(CHAN, cnt0 + 2)
        return n

    async def body(self):
        self.require_tracking()
        self.qprobe = QuiesceProbe(self.dut, CHAN)
        self.core_period_ps = self.CLOCKS["clk_core"]
        self.drop_after_slot = None
        run = ps.ShortCodeRun(self.cfg_name, self.cfg, [CHAN], N_EPOCHS, seed=71, cn0=66.0)
        await self.start_short_run(run)
        await self.wait_epoch_cnt(CHAN, 6)
        await self.wr(QCH_TMO, TMO_SHORT)
        n_tmo = await self.deny_once("time-out", 1, DENY_TIMEOUT)
        await self.wr(QCH_TMO, TMO_LONG)
        # fill the ring: with RD_IDX at 0 a record is accepted while the room left is 0 (empty)
        # or at least 16 (MAX_REC + 1) = 272 bytes (results DMA chapter): 30 records of 4 KiB
        size = 1 << self.RING.size_log2
        cap = sum(1 for k in range(size // 128) if k == 0 or size - 128 * k >= 272)
        await self.wait_epoch_cnt(CHAN, cap + 3, limit=400000)
        drop = await self.rd(RING0 + R_DROP)
        if not drop >> 16:
            self.error(f"ring 0 DROP 0x{drop:08x}: the ring did not fill")
        n_full = await self.deny_once("ring full", 2, DENY_RING_FULL, at_slot=True)
        got, wr = await self.read_ring0()
        exp = run.expected(self.hw)
        self.check_records(exp, got[:cap], {CHAN: cap})
        self.check_resume_flags(got, {})
        # free the ring: later records are accepted again
        await self.wr(RING0 + R_RD_IDX, wr)
        for _ in range(4 * 1300):
            await RisingEdge(self.dut.clk_bus)
        await self.drain_driver(40)
        await self.settle()
        wr2 = await self.ring0_wr_idx()
        if wr2 == wr:
            self.error("no record accepted after RD_IDX was moved up")
        self.logger.info(f"TOP_PWR_MEAS qch_deny {self.cfg_name}: time-out deny {n_tmo}, ring "
                         f"full deny {n_full} bus cycles after QREQn low (drop pulse "
                         f"{self.drop_after_slot} core cycles after the slot opened); {cap} "
                         f"records bit-exact, DROP 0x{drop:08x}")

