"""PWR_CTRL.G changed while the duty cycle runs (power chapter, Duty-cycled tracking idle: a
change of G takes effect at the next run phase), on the test bench and the played units of
pwr_seq. Four periods with R = 2: the first starts with G = 6 and G is written to 2 during its
idle (at k = 2, PHASE read as IDLE before and after the write): that idle still ends at k = 6
(no propagate request before the write index reaches B + 6 * REF_EPS, every request and
PWR_GAP with 6); the second period uses G = 2 and G is raised to 4 during its idle, which
still ends at k = 2; the third uses G = 4; G = 3 is then written during the run phase (PHASE
read as RUN after the write), and the fourth period's idle uses 3."""

import cocotb
import pyuvm

from pwr_seq import BASE, R_CTRL, R_PERIODS, R_STATUS, PwrSeq

PH_RUN, PH_IDLE = 0, 2


@pyuvm.test()
class PwrG(PwrSeq):
    SEED = 8102

    def ctrl(self, r, g):
        return 1 | (r << 8) | (g << 16)

    async def phase(self):
        rdata, err = await self.reg.read(BASE + R_STATUS)
        if err:
            self.error("PWR_STATUS read answered err")
        return rdata & 0x7

    async def write_g_in_idle(self, r, n_close0, k_at, g_new):
        """Once the park of the period whose R-th close is close n_close0 + r - 1 has begun and
        the write index has passed B + (k_at + 1/2) * REF_EPS, write G = g_new, checking that
        PHASE reads IDLE before and after the write."""
        n_edges = len(self.park_edges)
        ok = await self.wait_until(lambda: len(self.park_edges) > n_edges, 20 * r * 100 + 4000,
                                   "park before the G write")
        if not ok or len(self.closes) < n_close0 + r:
            return
        bnd = self.closes[n_close0 + r - 1][1]
        at = bnd + k_at * self.ref_eps + self.ref_eps // 2
        if not await self.wait_until(lambda: self.wr >= at, 100 * (k_at + 1) + 4000,
                                     "write index for the G write"):
            return
        before = await self.phase()
        await self.reg.write(BASE + R_CTRL, self.ctrl(r, g_new))
        after = await self.phase()
        if (before, after) != (PH_IDLE, PH_IDLE):
            self.error(f"G write at k = {k_at}: PHASE {before} before and {after} after the "
                       f"write, expected IDLE ({PH_IDLE}) both times")
        self.g_writes.append((self.cycle, g_new, self.wr))

    async def body(self):
        rng = self.rng
        cocotb.start_soon(self.loop())
        await self.wait_cycles(5)
        nch = self.nch
        self.g_writes = []
        self.ref_chan = int(rng.integers(0, nch))
        self.ref_band = self.np - 1
        self.run_mask = int(rng.integers(1, 1 << min(nch, 62))) | (1 << self.ref_chan)
        await self.reg.write(BASE + 0x004, self.ref_chan | (self.ref_band << 8))
        await self.reg.write(BASE + 0x008, self.ref_eps)
        r = 2
        figs = {}
        # no reference close while EN is written, so that the count starts unambiguously
        self.gen_closes = False
        await self.reg.write(BASE + R_CTRL, self.ctrl(r, 6))
        n0 = len(self.closes)
        self.gen_closes = True
        # period 1: G = 6, lowered to 2 at k = 2 of its idle
        w = cocotb.start_soon(self.write_g_in_idle(r, n0, 2, 2))
        await self.period(r, 6, n0, figs)
        await w
        # period 2: G = 2, raised to 4 at k = 1 of its idle
        w = cocotb.start_soon(self.write_g_in_idle(r, self.rel_closes, 1, 4))
        await self.period(r, 2, self.rel_closes, figs)
        await w
        # period 3: G = 4; then G = 3 written in the run phase before the fourth park
        await self.period(r, 4, self.rel_closes, figs)
        n_close = self.rel_closes
        await self.reg.write(BASE + R_CTRL, self.ctrl(r, 3))
        ph = await self.phase()
        if ph != PH_RUN or len(self.closes) >= n_close + r:
            self.error(f"G write of the run phase: PHASE {ph}, {len(self.closes) - n_close} "
                       f"closes since the release, expected RUN and fewer than {r}")
        await self.period(r, 3, n_close, figs)
        await self.expect(R_PERIODS, 4, what="PWR_PERIODS after four periods")
        if len(self.g_writes) != 2:
            self.error(f"G writes in an idle: {self.g_writes}, expected two")
        self.logger.info(f"PWR_G cfg={self.cfg_name}: G writes in an idle (cycle, G, write "
                         f"index) {[(t, g, hex(x)) for t, g, x in self.g_writes]}, idle end to "
                         f"the first request {figs.get('idle_end_to_req')} cycles")
