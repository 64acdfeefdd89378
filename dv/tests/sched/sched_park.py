"""Park at each channel's epoch boundary (power chapter, duty-cycled tracking idle, step 2):
channels on band 0 with epochs of several short slots (SLOT_MAX 6 words) and a writer slow
enough that they wait for samples in the middle of epochs run against the scheduler model; park_i is raised at random times while most channels are in the middle of
an epoch. While parked only channels whose last slot end of their generation neither closed
an epoch nor overran may be granted (every other decision fails the cycle loop, and the EDF
and eligibility checks run among those channels only); parked_o must rise once every channel
has reached its boundary, no slot is open and no write-back is outstanding, and then no
decision may follow until the release. Before two of the four releases every running
channel receives a CHEV_PROP event (power chapter, propagation across an idle gap) that
moves its START one to three epochs ahead: its next grant must start there with cont = 0
(no continuation of the previous slot's read), the later grants with cont = 1. After the
release the scheduling continues against the model and the test ends with the drain.
Figure line SCHED_PARK: parks, grants of channels in the middle of an epoch while parked,
cycles from park_i to parked_o, first grants after a propagation."""

import pyuvm

from acg_env.sched_env import SchedTestBase
from acg_model import sched as sm


@pyuvm.test()
class SchedPark(SchedTestBase):
    SEED = 6105
    WATCHDOG_CYCLES = 400000

    def build_env(self):
        super().build_env()
        self.open = [False] * self.nch  # last slot end neither closed nor overran
        self.open_grants = 0

    def park_allows(self, c):
        if self.open[c]:
            self.open_grants += 1
        return self.open[c]

    def refresh_chan(self, c, state=True):
        super().refresh_chan(c, state)
        if self.park and self.cand[c] and not self.open[c]:
            # a channel at its boundary is held: not a candidate while parked
            self.cand[c] = False
            self.cand_ovr[c] = False
            self.cand_set.discard(c)
            self.cand_since[c] = self.cycle
            self.last_change = self.cycle

    def start_chan(self, c, gen, band, start, eps, bnd_err=None):
        self.open[c] = False
        super().start_chan(c, gen, band, start, eps, bnd_err)

    def apply_done(self, s):
        if s.gen == self.model.ch[s.chan].gen:
            self.open[s.chan] = not s.closed and not s.overrun
        super().apply_done(s)

    def parked_now(self):
        """The model's view: nothing open, no slot, no write-back outstanding."""
        m = self.model
        for c in range(self.nch):
            st = m.ch[c].st
            if st in (sm.WB_WAIT, sm.STOPPING, sm.ACTIVE):
                return False
            if st == sm.READY and self.open[c]:
                return False
        return all(ln.active is None and ln.nxt is None and ln.offered is None and
                   not ln.done_q for ln in self.lanes)

    async def body(self):
        rng = self.rng
        d = self.dut
        await self.set_params(slot_min=2, slot_max=6, bnd_margin=1)
        # a slow writer: the channels catch up and wait for samples in the middle of epochs
        self.set_writer(0, w=8 * 2000, period=int(rng.integers(30, 50)))
        nchan = min(self.nch, 10)
        chans = [int(c) for c in rng.permutation(self.nch)[:nchan]]
        for k, c in enumerate(chans):
            self.start_chan(c, 1, 0, self.w[0] - int(rng.integers(0, 400)),
                            int(rng.integers(100, 300)))
        await self.run(3000)
        waits = []
        for k in range(4):
            await self.run(int(rng.integers(500, 1500)))
            n_open = sum(1 for c in chans if self.open[c])
            self.park = 1
            self.refresh_all()
            t0 = self.cycle
            await self.run(until=lambda: int(d.parked_o.value) or self.cycle - t0 > 20000)
            if not int(d.parked_o.value):
                m = self.model
                left = [(c, sm.ST_NAMES[m.ch[c].st], int(self.open[c]), m.ch[c].start,
                         m.ch[c].best, self.true_bnd[c], int(self.cand[c])) for c in chans
                        if self.open[c] or m.ch[c].st != sm.READY]
                self.error(f"parked_o not high within 20000 cycles of park_i ({n_open} open "
                           f"at the park; W {self.w[0]}; not parked: {left})")
                break
            waits.append(self.cycle - t0)
            if not self.parked_now():
                opn = [c for c in chans if self.open[c]]
                self.error(f"parked_o high while the model has work open (open {opn}, lanes "
                           f"{[(ln.active, ln.nxt, ln.offered) for ln in self.lanes]})")
            dec0 = self.decisions
            await self.run(300)
            if self.decisions != dec0:
                self.error(f"{self.decisions - dec0} decisions after parked_o")
            if not int(d.parked_o.value):
                self.error("parked_o fell while park_i stayed high")
            if n_open:
                self.hit("cp_park_open_epochs")
            if k % 2 == 1:
                # propagation while parked: every running channel skips one to three epochs
                m = self.model
                for c in chans:
                    if m.ch[c].st not in (sm.OFF, sm.STOPPED):
                        self.prop_chan(c, m.ch[c].start + int(rng.integers(1, 4)) * m.ch[c].eps)
                await self.run(until=lambda: not self.ev_q)
                await self.run(20)
                if self.decisions != dec0:
                    self.error(f"{self.decisions - dec0} decisions while propagating")
            self.park = 0
            self.refresh_all()
        if self.open_grants == 0:
            self.error("no channel in the middle of an epoch was granted while parked")
        if self.prop_firsts < 2 or self.conts[1] == 0:
            self.error(f"{self.prop_firsts} first grants after a propagation, "
                       f"{self.conts[1]} continuation grants checked")
        await self.drain()
        self.logger.info(f"SCHED_PARK cfg={self.cfg_name}: {len(waits)} parks, "
                         f"{self.open_grants} grants of channels in the middle of an epoch "
                         f"while parked, park_i to parked_o {waits} cycles, "
                         f"{self.prop_firsts} first grants after a propagation")
        self.report("SCHED_PARK")
