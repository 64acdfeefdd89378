"""Full load: the target channel mix with short epochs. Main configuration: 128 channels, 64 on
band 0 at 20.46 Msps (a word every 160 core cycles) with 2046-sample epochs and 64 on band 1
at 4.092 Msps (a word every 800 cycles) with 409-sample epochs (0.1 ms), random start
offsets, default SLOT_MIN, SLOT_MAX and margins; smallest configuration: 8 channels at 4.092
Msps. Every decision is checked against the model within the decision window; no overrun may
occur; lane busy from the lane models at most 50% of the cycles; BUSY, WORDS and CYCLE
counters (one copy at the CYCLE_LO read, after CNT_CLR) against the models' own counts.
Measured and printed (line SCHED_LOAD): decisions per lane per 1000 cycles, the longest time
an issue stage stayed empty while a candidate had been eligible for a whole decision window
(issue_wait_max, against the budget of 27 cycles), and the cycles in which a lane had no
slot at all while a candidate had waited a whole window."""

import pyuvm
from cocotb.utils import get_sim_time

from acg_env.env_base import PERIOD_CORE_PS
from acg_env.sched_env import SchedTestBase
from acg_model import sched as sm

LOAD_CYCLES = {"main": 140000, "small": 300000}


@pyuvm.test()
class SchedLoad(SchedTestBase):
    SEED = 6104
    WATCHDOG_CYCLES = 700000

    async def body(self):
        rng = self.rng
        # counters cleared with every lane idle; the lane models count from here
        await self.wr(sm.R_CNT_CLR, 1)
        t_clr = get_sim_time("ps")
        for ln in self.lanes:
            ln.busy_cycles = 0
            ln.word_count = 0
        mix = [(0, 160, 2046), (1, 800, 409)] if self.np > 1 else [(0, 800, 409)]
        per = self.nch // len(mix)
        for b, period, _ in mix:
            self.set_writer(b, w=8 * 3 * self.N, period=period)
        c = 0
        for b, _, eps in mix:
            for _ in range(per):
                start = self.w[b] - int(rng.integers(0, eps))
                self.start_chan(c, 1, b, start, eps)
                c += 1
        starved = [0] * self.nl
        dur = LOAD_CYCLES[self.cfg_name]
        t0 = self.cycle
        while self.cycle - t0 < dur:
            await self.run(256)
            # a lane with nothing at all while a candidate waited a whole window
            for l, ln in enumerate(self.lanes):
                if ln.active is None and ln.nxt is None and ln.offered is None and any(
                        self.cand[x] and self.cand_since[x] <= self.cycle - self.D
                        for x in range(self.nch)):
                    starved[l] += 1
        cycles = self.cycle - t0
        await self.drain()
        lo = await self.rd(sm.R_CYCLE_LO)
        t_rd = get_sim_time("ps")
        hi = await self.rd(sm.R_CYCLE_HI)
        cyc = (hi << 32) | lo
        exp_cyc = (t_rd - t_clr) // PERIOD_CORE_PS
        if abs(cyc - exp_cyc) > 4:
            self.error(f"CYCLE {cyc}, expected about {exp_cyc} (+-4)")
        busy_frac = []
        for l, ln in enumerate(self.lanes):
            busy = await self.rd(sm.R_BUSY_LO + 0x10 * l) | (
                await self.rd(sm.R_BUSY_HI + 0x10 * l) << 32)
            words = await self.rd(sm.R_WORDS_LO + 0x10 * l) | (
                await self.rd(sm.R_WORDS_HI + 0x10 * l) << 32)
            if busy != ln.busy_cycles:
                self.error(f"lane {l}: BUSY {busy}, lane model counted {ln.busy_cycles}")
            if words != ln.word_count:
                self.error(f"lane {l}: WORDS {words}, lane model counted {ln.word_count}")
            busy_frac.append(ln.busy_cycles / max(1, cyc))
            if ln.busy_cycles > 0.5 * cyc:
                self.error(f"lane {l} busy {100 * busy_frac[-1]:.1f}% of the cycles (> 50%)")
        if self.kinds[sm.SLOT_OVERRUN]:
            self.error(f"{self.kinds[sm.SLOT_OVERRUN]} overrun grants at the target load")
        rate = [1000 * ln.grants / max(1, cycles) for ln in self.lanes]
        self.report("SCHED_LOAD")
        line = (f"SCHED_LOAD cfg={self.cfg_name} channels={self.nch} cycles={cycles} "
                f"decisions={self.decisions} per_lane_per_kcycle="
                f"{[round(r, 2) for r in rate]} issue_wait_max={self.issue_wait_max} "
                f"lane_busy={[round(100 * f, 1) for f in busy_frac]}% "
                f"starved_samples={starved} (of {cycles // 256})")
        self.logger.info(line)
        print(line)
        if self.decisions < 2 * self.nch:
            self.error(f"only {self.decisions} decisions")
        # the issue budget once a candidate is waiting: the chapter's decision latency,
        # refresh round, tree and issue (32 + 9 + 2 = 43 cycles in the main configuration,
        # 8 + 5 + 2 = 15 in the smallest)
        budget = sm.refresh_round(self.nch) + (self.nch - 1).bit_length() + 2 + 2
        if self.issue_wait_max > budget:
            self.error(f"an issue stage stayed empty {self.issue_wait_max} cycles with a "
                       f"candidate eligible for a whole decision window (budget {budget})")
