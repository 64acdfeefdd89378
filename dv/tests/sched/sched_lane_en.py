"""Lane enables (power chapter, Clock gates, Use): a lane whose lane_en_i bit (its CG_EN bit)
is 0 is never given a new grant; a grant already in its register is still offered and taken;
the other lane serves every channel. Channels on two bands (one in the smallest
configuration) run against the scheduler model with every decision checked (state, EDF
order, slot length) as in the other scheduler tests; lane_en_i is switched at random times.
Main configuration: lane 1 off, then lane 0 off, then both on; every running channel must
be granted on the remaining lane while one is off. Smallest configuration (one lane): the
lane off means no decision at all; switched on again, the channels continue. The cycle loop
fails any grant that appears on a lane whose lane_en_i was 0 in the decision cycle. Figure
line SCHED_LANE_EN: decisions per lane in each window."""

import pyuvm

from acg_env.sched_env import SchedTestBase
from acg_model import sched as sm

WINDOW = 6000  # cycles per lane-enable setting


@pyuvm.test()
class SchedLaneEn(SchedTestBase):
    SEED = 6107
    WATCHDOG_CYCLES = 400000

    def build_env(self):
        super().build_env()
        self.win_grants = None  # per lane, per channel: grants taken in the current window

    async def window(self, en, chans):
        """Run WINDOW cycles with lane_en_i = en; returns grants per lane and the channels
        granted (decisions that appear on each lane's grant register)."""
        self.lane_en = list(en)
        per_lane = [0] * self.nl
        granted = set()
        t_first = self.cycle + 2  # grants decided before the switch may still appear

        def on_decision(slot):
            if self.cycle >= t_first:
                per_lane[slot.lane] += 1
                granted.add(slot.chan)

        self.on_decision = on_decision
        await self.run(WINDOW)
        self.on_decision = None
        for l in range(self.nl):
            if not en[l] and per_lane[l]:
                self.error(f"lane_en {en}: {per_lane[l]} decisions on lane {l}")
        if any(en):
            running = {c for c in chans if self.model.ch[c].st != sm.OFF}
            missing = sorted(running - granted)
            if missing:
                self.error(f"lane_en {en}: channels {missing} never granted in {WINDOW} "
                           f"cycles")
        return per_lane

    async def body(self):
        rng = self.rng
        nb = min(2, self.np)
        await self.set_params(slot_min=8, slot_max=32, bnd_margin=1)
        self.set_writer(0, w=8 * 3000, period=int(rng.integers(24, 40)))
        if nb > 1:
            self.set_writer(1, w=8 * 900, period=int(rng.integers(60, 90)))
        nchan = min(self.nch, 12)
        chans = [int(c) for c in rng.permutation(self.nch)[:nchan]]
        for k, c in enumerate(chans):
            band = k % nb
            self.start_chan(c, 1, band, self.w[band] - int(rng.integers(0, 300)),
                            int(rng.integers(150, 600)))
        await self.run(2000)
        if self.nl > 1:
            plan = [[1, 1], [1, 0], [0, 1], [1, 1]]
        else:
            plan = [[1], [0], [1]]
        figs = []
        for en in plan:
            d0 = self.decisions
            per_lane = await self.window(en, chans)
            figs.append((en, per_lane))
            if not any(en) and self.decisions - d0 > self.nl:
                self.error(f"{self.decisions - d0} decisions with every lane off")
        await self.drain()
        self.logger.info(f"SCHED_LANE_EN cfg={self.cfg_name}: decisions per lane in windows "
                         f"of {WINDOW} cycles (lane_en_i, per lane) {figs}, "
                         f"{self.off_decisions} on a switched-off lane")
        self.report("SCHED_LANE_EN")
        if self.decisions < 100:
            self.error(f"only {self.decisions} decisions")
