"""EDF decisions against the scheduler model, decision by decision: channels on two bands
(one in the smallest configuration) with random epoch lengths, writer rates, start offsets,
per-band DECIM and T0, boundary estimates off by up to 12 samples either way, pairs of
channels with equal deadline keys, stops and restarts with a new generation, and write-backs
of a stale generation that must be ignored. Every grant's continuation bit is checked: 0
for a channel's first slot after its start event, 1 for the later ones.

Phase 1 takes a grant only when the model's candidate set has been unchanged for the whole
decision window, so every decision is the exact EDF choice (counted as exact when the band's
write index was also unchanged in the window; band 0's writer steps at most once in two
windows in phase 1, at its drawn rate in phase 2). Phase 2 adds
lanes that take grants late (random ready), so candidates pile up and decisions run
back to back; each is checked within the decision window."""

import pyuvm

from acg_env.sched_env import SchedTestBase
from acg_model import sched as sm


@pyuvm.test()
class SchedEdf(SchedTestBase):
    SEED = 6102
    WATCHDOG_CYCLES = 400000

    async def body(self):
        rng = self.rng
        nb = min(2, self.np)
        await self.set_params(slot_min=8, slot_max=48, bnd_margin=1,
                              decim=[2, 10, 1, 1][:self.np],
                              t0=[int(rng.integers(0, 1 << 20)), int(rng.integers(0, 1 << 20)),
                                  0, 0][:self.np])
        # Writer periods scale with the decision window D beyond 34 cycles (the window of a
        # 16-cycle refresh round), so that phase 1 finds windows in which the candidate set
        # and the writer index stay unchanged as often as with that window.
        def period(lo, hi):
            return int(rng.integers(lo, hi)) * max(34, self.D) // 34

        # Phase 1 counts a decision as exact only if the band's write index stayed unchanged
        # for the whole decision window, which a writer that steps more often than once a
        # window never allows: band 0's drawn period (from 0.7 D) is used in phase 2, and
        # phase 1 runs band 0 at no less than 2 D cycles a word.
        p0 = period(24, 40)
        self.set_writer(0, w=8 * 4000, period=max(p0, 2 * self.D))
        if nb > 1:
            self.set_writer(1, w=8 * 900, period=period(90, 140))
        nchan = min(self.nch, 24)
        gens = [0] * self.nch
        chans = list(rng.permutation(self.nch)[:nchan])

        def start(c, band=None):
            band = int(rng.integers(0, nb)) if band is None else band
            gens[c] = (gens[c] + 1) % 16
            eps = int(rng.integers(150, 900))
            st = self.w[band] - int(rng.integers(0, 600))
            self.start_chan(c, gens[c], band, st, eps)

        # an equal-key pair: same band, start and epoch length
        a, b = int(chans[0]), int(chans[1])
        gens[a] = gens[b] = 1
        st = self.w[0] - 100
        self.start_chan(a, 1, 0, st, 500, bnd_err=0)
        self.start_chan(b, 1, 0, st, 500, bnd_err=0)
        for c in chans[2:]:
            start(int(c))
        # ----- phase 1: exact decisions
        self.take_when_settled = True
        await self.run(60000)
        exact1 = self.exact_decisions
        # ----- phase 2: late takes, stops, restarts, stale write-backs
        self.take_when_settled = False
        self.set_writer(0, period=p0)
        self.READY_PROB = 0.05
        stopped = []
        for _ in range(40):
            await self.run(1500)
            m = self.model
            c = int(rng.choice(chans))
            if m.ch[c].st in (sm.READY, sm.ACTIVE, sm.WB_WAIT) and c not in stopped:
                if m.ch[c].st != sm.READY:
                    self.hit("cp_stop_with_slot_open")
                self.stop_chan(c)
                stopped.append(c)
            for c in list(stopped):
                if m.ch[c].st == sm.OFF:
                    stopped.remove(c)
                    start(c)
            for c in chans:
                c = int(c)
                if m.ch[c].st == sm.WB_WAIT and rng.random() < 0.3:
                    self.wb_q.append((self.cycle, c, (m.ch[c].gen - 1) % 16, 0))
                    self.ignored_sent += 1
        await self.drain()
        self.report("SCHED_EDF")
        if exact1 < 100:
            self.error(f"only {exact1} exact decisions in phase 1")
        if self.decisions < 600:
            self.error(f"only {self.decisions} decisions")
        # every start (24 channels and the restarts) is followed by one grant with cont = 0
        if self.conts[0] < nchan or self.conts[1] < 500:
            self.error(f"grants by cont: {self.conts}")
        for cp in ("cp_equal_keys", "cp_boundary_in_buffer_grant", "cp_estimate_low",
                   "cp_estimate_high", "cp_stop_with_slot_open"):
            if cp not in self.cover:
                self.error(f"cover point {cp} not hit")
