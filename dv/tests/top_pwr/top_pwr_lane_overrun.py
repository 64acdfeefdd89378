"""Top level, smallest configuration: a lane gated by CG_EN until its waiting channel is past the
overrun distance (power chapter, Clock gates: a lane may be gated at any time, and a channel
stops on an overrun if the gap exceeds what the buffer holds; lane chapter, OVERRUN grant).

One channel tracks a short-code satellite (32-chip memory code at 10.23 Mchip/s, one code
period per epoch, 64 band samples at 20.46 Msps) and keeps up with the writer, so each of its
slots ends at an epoch boundary and the channel waits at the next epoch start. After a few
epochs CG_EN.LANE0 is written 0 (the only lane); once the slot in progress has closed its
epoch, OVR_MARGIN is raised to N - 64 words, which puts the overrun distance at 512 samples,
and the writer is let run more than that past the channel's start (the channel's LAST_TAG).
CG_EN.LANE0 = 1 again: the scheduler grants an OVERRUN slot, which takes no sample and closes
the epoch with next_sidx = the grant's start, so the OVERRUN record repeats the previous
record's TAG_SIDX (architecture, ordering: tags never decrease).

Checked: every record in ring 0 bit-exact against dv/acg_model/top.py with the overrun at the
epoch where the channel waited (the model's overrun close of the loaded state: zero sums, the
epoch's NCO words), the last record OVERRUN with TAG_SIDX equal to the one before, no
assertion (a_tag_monotonic of the loop engine), the channel's STATUS OVERRUN with EPOCH_CNT
and LAST_TAG against the records, the scheduler's OVR_MASK and OVERRUNS, IRQ_STATUS
CHAN_OVERRUN without SBUF_OVERRUN (no reader was fed overwritten samples), REC_CNT and no
ring-0 drop. Prints TOP_PWR_MEAS."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import CG_ALL, CG_EN, CGB_LANE0, TopPwrTestBase
from acg_env.top_trk_env import R_DROP, RING0
from acg_model import sched as schm
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 3
N_EPOCHS = 48
GATE_AT = 8  # epoch count at which the lane is gated
SETTLE_CYCLES = 4000  # core cycles for the slot in progress to finish (> one slot)
OVR_WORDS = 64  # overrun distance in words once OVR_MARGIN is raised: N - OVR_MARGIN
PAST = 64  # samples written past the overrun distance before the lane is enabled again


@pyuvm.test()
class TopPwrLaneOverrun(TopPwrTestBase):
    SEED = 7713

    async def body(self):
        self.require_tracking()
        if self.cfg["num_lanes"] != 1:
            self.error("this test is written for the one-lane configuration")
            return
        n_words = self.cfg["sbuf_words"]
        run = ps.ShortCodeRun(self.cfg_name, self.cfg, [CHAN], N_EPOCHS, seed=85, cn0=66.0)
        await self.start_short_run(run)
        await self.wait_epoch_cnt(CHAN, GATE_AT)
        await self.wr(CG_EN, CG_ALL & ~(1 << CGB_LANE0))
        for _ in range(SETTLE_CYCLES):
            await RisingEdge(self.dut.clk_core)
        cnt0 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        lo = await self.rd(tm.chan_addr(CHAN, tm.CH_LAST_TAG_LO))
        hi = await self.rd(tm.chan_addr(CHAN, tm.CH_LAST_TAG_HI))
        start = hi << 32 | lo
        await self.wr(tm.SCHED_BASE + schm.R_OVR_MARGIN, n_words - OVR_WORDS)
        w0 = await self.widx()
        w = w0
        for _ in range(400):
            if w > start + 8 * OVR_WORDS + PAST:
                break
            await self.cycles("clk_bus", 100)
            w = await self.widx()
        else:
            self.error(f"write index {w} did not pass {start + 8 * OVR_WORDS + PAST}")
        cnt1 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        if cnt1 != cnt0:
            self.error(f"EPOCH_CNT {cnt0} -> {cnt1} with the only lane gated")
        await self.wr(CG_EN, CG_ALL)
        exp = run.expected(self.hw, overrun_epoch=cnt0)
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        nxt = self.check_records(exp, got, {CHAN: cnt0 + 1})
        if len(exp[CHAN]) != cnt0 + 1:
            self.error(f"model: {len(exp[CHAN])} epochs, {cnt0 + 1} expected")
        recs = [trkm.unpack_record(b) for b in got]
        if len(recs) >= 2:
            last, prev = recs[-1], recs[-2]
            if not last["overrun"] or last["first"] or last["tag_sidx"] != prev["tag_sidx"] \
                    or last["tag_sidx"] != start or last["epoch_cnt"] != cnt0:
                self.error(f"last record: OVERRUN {last['overrun']} FIRST {last['first']} "
                           f"EPOCH_CNT {last['epoch_cnt']} TAG_SIDX {last['tag_sidx']}; "
                           f"previous TAG_SIDX {prev['tag_sidx']}, LAST_TAG {start}, "
                           f"OVERRUN at epoch {cnt0} with the previous tag expected")
        st = await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN], state=tm.ST_OVERRUN)
        if not st & tm.STATUS_OVERRUN:
            self.error(f"channel {CHAN}: STATUS 0x{st:08x} without the OVERRUN bit")
        mask = await self.rd(tm.SCHED_BASE + schm.R_OVR_MASK)
        if mask != 1 << CHAN:
            self.error(f"OVR_MASK0 0x{mask:08x}, expected 0x{1 << CHAN:08x}")
        ovr = await self.rd(tm.SCHED_BASE + schm.R_OVERRUNS)
        if ovr != 1:
            self.error(f"OVERRUNS {ovr}, expected 1")
        irq = await self.rd(tm.IRQ_STATUS)
        if not irq & (1 << tm.IRQB_CHAN_OVERRUN):
            self.error(f"IRQ_STATUS 0x{irq:08x} without CHAN_OVERRUN")
        if irq & (1 << tm.IRQB_SBUF_OVERRUN):
            self.error(f"IRQ_STATUS 0x{irq:08x}: SBUF_OVERRUN (a reader got overwritten data)")
        rec = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
        if rec != len(got):
            self.error(f"REC_CNT {rec}, {len(got)} records in ring 0")
        drop = await self.rd(RING0 + R_DROP)
        if drop:
            self.error(f"ring 0 DROP 0x{drop:08x}")
        self.check_sent(0, run.sig)
        tag = recs[-1]["tag_sidx"] if recs else None
        self.logger.info(f"TOP_PWR_MEAS lane_overrun {self.cfg_name}: lane gated at EPOCH_CNT "
                         f"{cnt0}, start {start}, write index {w0} at the margin write and {w} "
                         f"at the enable (overrun distance {8 * OVR_WORDS}); {len(got)} records "
                         f"bit-exact, the last OVERRUN with TAG_SIDX {tag} (WR_IDX 0x{wr:x})")
