"""Results DMA: staging-full drops, ring-full drops (exact, with wrap) and DRAIN.

Staging full: ring 0 alone, AWREADY and WREADY held low, records of 4 beats back to back. The
staging must drop (DROP.STAGE > 0) and count every record it did not pass on; a record may be
missing only if, at its first beat, more than STAGE_BEATS - 16 beats can have been staged;
while the bus is blocked no more than STAGE_BEATS + 8 (crossing FIFO) + BUF_BEATS + 4 beats can
be taken in. Each staging drop raises rec_drop_evt within 10 core cycles, pulses are at least 8
core cycles apart, and each pulse follows a drop. After the bus is released every accepted
record is committed.

Ring full: ring 1 (4 KiB = 256 beats) with RD_IDX held, records of random length far apart.
An independent implementation of the entry rule (section 7: accept when D = (RD_IDX - RES)
mod SIZE is 0 or at least 272 bytes) predicts exactly which records are written and which
are counted in DROP.RING; WR_IDX and memory follow. Software then consumes and the ring wraps
past its end in a second round, predicted the same way.

Drain: ring 1 disabled while records flow: it goes to DRAIN and then OFF, records arriving
after the disable are dropped and counted, nothing buffered is lost.

full_drop_o (section 14): one pulse for each record dropped by the ring-full rule in RUN
(records far apart, so one pulse each), none for staging drops or drops in DRAIN or OFF.
Cover points: cp_dma_stage_full, cp_dma_ring_full.
"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, ReadOnly

from acg_env.dma_env import DmaTestBase
from acg_env.dma_regs import CTRL, ST_OFF, WR_IDX, ring_addr

MAX_REC = 16


def ring_full_prediction(lengths, res, rd, size):
    """Entry rule of section 7 for records of the given lengths; returns (accepted flags,
    the reservation offset after them)."""
    acc = []
    for n in lengths:
        d = (rd - res) % size
        ok = d == 0 or d >= 16 * (MAX_REC + 1)
        acc.append(ok)
        if ok:
            res = (res + 16 * n) % size
    return acc, res


@pyuvm.test()
class DmaFull(DmaTestBase):
    SEED = 103
    WATCHDOG_CYCLES = 200000

    async def drop_pulse_monitor(self):
        while True:
            await FallingEdge(self.dut.clk_core)
            await ReadOnly()
            if int(self.dut.rec_drop_evt.value):
                self.drop_pulses.append(self.prod.cycle)

    async def full_drop_monitor(self):
        while True:
            await FallingEdge(self.dut.clk_bus)
            await ReadOnly()
            if int(self.dut.full_drop.value):
                self.full_drops += 1

    async def staging_full(self):
        sb = self.sb[0]
        await self.start_ring(0, 0x00_5000_0000, 16, burst_len=16, burst_tmo=16)
        self.mem.block(aw=True, w=True)
        n0 = len(self.prod.all_records(0))
        self.prod.start(0, 60, len_lo=4, len_hi=4, gap_lo=0, gap_hi=1)
        await self.wait_producer()
        await self.cycles(200)
        cnt = await self.sw.counters(0)
        if cnt["drop_stage"] == 0:
            self.error("staging full: no record dropped at staging with the bus blocked")
        else:
            self.cov.hit("cp_dma_stage_full")
        self.mem.unblock()
        await self.wait_idle()
        missing = sb.staging_drop_check(self.stage_beats, margin_ps=4 * 2500)
        recs = self.prod.all_records(0)[n0:]
        taken = sum(len(r.beats) for r in recs if r not in missing)
        bound = self.stage_beats + 8 + self.buf_beats + 4
        if taken > bound:
            self.error(f"staging full: {taken} beats taken in with the bus blocked, at most "
                       f"{bound} fit")
        if len(missing) != cnt["drop_stage"]:
            self.error(f"staging full: {len(missing)} records missing, DROP.STAGE "
                       f"{cnt['drop_stage']}")
        # rec_drop_evt: each drop within 10 core cycles, pulses >= 8 apart, each after a drop
        drops = [r.first_cycle for r in missing]
        for d in drops:
            if not any(d <= p <= d + 10 for p in self.drop_pulses):
                self.error(f"staging drop at core cycle {d}: no rec_drop_evt within 10 cycles")
        for a, b in zip(self.drop_pulses, self.drop_pulses[1:]):
            if b - a < 8:
                self.error(f"rec_drop_evt pulses {a} and {b} less than 8 core cycles apart")
        for p in self.drop_pulses:
            if not any(p - 10 <= d <= p for d in drops):
                self.error(f"rec_drop_evt at core cycle {p} without a staging drop")
        self.logger.info(f"staging full: {taken} beats taken in, {len(missing)} records "
                         f"dropped at staging, {len(self.drop_pulses)} drop pulses")

    async def ring_full_round(self, r, count, rd, res):
        sb = self.sb[r]
        n0 = len(self.prod.all_records(r))
        self.prod.start(r, count, len_lo=1, len_hi=16, gap_lo=80, gap_hi=120)
        await self.wait_producer()
        await self.wait_idle()
        recs = self.prod.all_records(r)[n0:]
        acc, res = ring_full_prediction([len(x.beats) for x in recs], res, rd, sb.size)
        written = {x.seq for x in recs} & sb.written_seqs()
        exp = {x.seq for x, a in zip(recs, acc) if a}
        if written != exp:
            self.error(f"ring full: records written {sorted(written)[:10]}..., predicted "
                       f"{sorted(exp)[:10]}... (differ: {sorted(written ^ exp)[:10]})")
        wr, _ = await self.sw_master.read(ring_addr(r, WR_IDX))
        if wr != res:
            self.error(f"ring full: WR_IDX 0x{wr:x}, predicted 0x{res:x}")
        self.logger.info(f"ring full: {sum(acc)} of {len(recs)} records accepted, WR_IDX "
                         f"0x{wr:x}")
        return res, len(recs) - sum(acc)

    async def ring_full(self):
        r = 1
        await self.start_ring(r, 0x00_6000_0000, 12, burst_len=8, burst_tmo=10)
        res, drop1 = await self.ring_full_round(r, 40, rd=0, res=0)
        await self.consume_once(r)                     # RD_IDX := WR_IDX
        res, drop2 = await self.ring_full_round(r, 40, rd=res, res=res)
        cnt = await self.sw.counters(r)
        if cnt["drop_ring"] != drop1 + drop2:
            self.error(f"ring full: DROP.RING {cnt['drop_ring']}, predicted {drop1 + drop2}")
        if drop1 == 0 or drop2 == 0:
            self.error("ring full: a round without a ring-full drop")
        if cnt["drop_ring"]:
            self.cov.hit("cp_dma_ring_full")
        if self.full_drops != drop1 + drop2:
            self.error(f"ring full: {self.full_drops} full_drop_o pulses, {drop1 + drop2} "
                       f"ring-full drops predicted")
        await self.consume_once(r)

    async def drain(self):
        r = 1
        self.prod.start(r, 30, len_lo=2, len_hi=12, gap_lo=5, gap_hi=30)
        await self.cycles(400)
        await self.sw.ring_wr(r, CTRL, 0)
        await self.wait_state(r, ST_OFF, busy=0)
        await self.wait_producer()
        await self.wait_idle()
        cnt = await self.sw.counters(r)
        if self.full_drops != self.full_drops_ring:
            self.error(f"drain: full_drop_o pulsed for drops in DRAIN or OFF "
                       f"({self.full_drops - self.full_drops_ring} pulses)")
        self.logger.info(f"drain: ring {r} OFF, counters {cnt}")

    async def body(self):
        self.drop_pulses = []
        self.full_drops = 0
        cocotb.start_soon(self.drop_pulse_monitor())
        cocotb.start_soon(self.full_drop_monitor())
        await self.staging_full()
        await self.ring_full()
        self.full_drops_ring = self.full_drops
        await self.drain()
        await self.final_checks([0, 1])
        self.check_cover(["cp_dma_stage_full", "cp_dma_ring_full"])
