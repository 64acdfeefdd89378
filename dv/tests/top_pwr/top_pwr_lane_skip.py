"""Top level, a lane gated by CG_EN while a channel tracks (power chapter, Clock gates, Use).

One channel tracks a short-code satellite (32-chip memory code at 10.23 Mchip/s, one code
period per epoch, 64 band samples at 20.46 Msps). After a few epochs CG_EN.LANE0 is written 0
while the channel runs (no park, no pause of the stream). The scheduler takes the lane bit
as its lane enable and gives the lane no new grant; the lane's gate stays open until the slot
in progress and its write-back and close message are done, then closes. In the smallest
configuration (one lane) no channel is served at all: EPOCH_CNT and the scheduler's GRANTS
count stop, and the lane's gate enable (probe u_top.lane_cg_en, read only) stays low for
every core cycle of the window. CG_EN.LANE0 = 1 again: the channel catches up from the
sample buffer (the gap is far shorter than the buffer) and tracking continues.

Checked: every epoch record in ring 0, across the gated window, bit-exact against
dv/acg_model/top.py (the lane only processes later: no result changes), no RESUME, no drop,
no overrun, the channel's EPOCH_CNT and LAST_TAG against the records. Prints TOP_PWR_MEAS:
core cycles observed in the gated window, cycles the lane gate was open in it, epochs closed
before and after the window."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import CG_ALL, CG_EN, CGB_LANE0, TopPwrTestBase
from acg_model import top as tm

CHAN = 3
N_EPOCHS = 70
GATE_AT = 8  # epoch count at which the lane is gated
SETTLE_CYCLES = 4000  # core cycles for the slot in progress to finish (> one slot)
WINDOW_CYCLES = 16000  # core cycles of the checked window (about 12 epochs of samples)
SCHED_GRANTS = 0x600A0


@pyuvm.test()
class TopPwrLaneSkip(TopPwrTestBase):
    SEED = 7711

    async def gate_monitor(self):
        """Core cycles and cycles with the lane-0 gate enable high while self.mon_on."""
        en_h = self.dut.u_top.lane_cg_en
        clk = self.dut.clk_core
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            if self.mon_on:
                self.mon_cycles += 1
                self.mon_open += int(en_h.value) & 1

    async def body(self):
        self.require_tracking()
        if self.cfg["num_lanes"] != 1:
            self.error("this test is written for the one-lane configuration")
            return
        run = ps.ShortCodeRun(self.cfg_name, self.cfg, [CHAN], N_EPOCHS, seed=83, cn0=66.0)
        exp = run.expected(self.hw)
        await self.start_short_run(run)
        self.mon_on = False
        self.mon_cycles = 0
        self.mon_open = 0
        cocotb.start_soon(self.gate_monitor())
        await self.wait_epoch_cnt(CHAN, GATE_AT)
        await self.wr(CG_EN, CG_ALL & ~(1 << CGB_LANE0))
        v = await self.rd(CG_EN)
        if v != CG_ALL & ~(1 << CGB_LANE0):
            self.error(f"CG_EN reads 0x{v:08x}")
        for _ in range(SETTLE_CYCLES):
            await RisingEdge(self.dut.clk_core)
        cnt0 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        grants0 = await self.rd(SCHED_GRANTS)
        self.mon_on = True
        for _ in range(WINDOW_CYCLES):
            await RisingEdge(self.dut.clk_core)
        self.mon_on = False
        cnt1 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        grants1 = await self.rd(SCHED_GRANTS)
        if cnt1 != cnt0:
            self.error(f"EPOCH_CNT {cnt0} -> {cnt1} with the only lane gated")
        if grants1 != grants0:
            self.error(f"GRANTS {grants0} -> {grants1} with the only lane gated")
        if self.mon_cycles < WINDOW_CYCLES - 2 or self.mon_open:
            self.error(f"lane gate open in {self.mon_open} of {self.mon_cycles} core cycles "
                       f"of the gated window")
        await self.wr(CG_EN, CG_ALL)
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        nxt = self.check_records(exp, got, {CHAN: max(1, len(exp[CHAN]) - 3)})
        self.check_resume_flags(got, {})
        await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN])
        await self.check_commit_counts(len(got))
        if len(got) <= cnt1 + 10:
            self.error(f"{len(got)} records: tracking did not resume after the gated window")
        self.check_sent(0, run.sig)
        self.logger.info(f"TOP_PWR_MEAS lane_skip {self.cfg_name}: lane gate open in "
                         f"{self.mon_open} of {self.mon_cycles} core cycles of the gated "
                         f"window; EPOCH_CNT {cnt0} through the window, {len(got)} records "
                         f"bit-exact (WR_IDX 0x{wr:x})")
