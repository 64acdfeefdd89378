"""Reset in the middle of an update, three times, each under random traffic on every channel
(closes back to back, random lock responses, random configuration-read timing): rst_ni
asserted asynchronously a quarter cycle after an edge and held 5 cycles, once while a message
is between its lock request and its write-back, once while a record's beats are being sent,
once while a message is between its configuration read and its lock request (the
discriminators and filters of its update in progress). Checked after each reset: no lock
request, write-back or record of a message from before the reset in the 3,000 cycles that
follow (the environment fails on any it does not expect), every global register and every
profile register (staging) at its reset value, TRK_STATUS 0; then every channel starts again
with a FIRST epoch and runs bit-exact against a model started from its reset values, its
loop state read back at the end."""

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
IDLE_AFTER = 3000


@pyuvm.test()
class TrkReset(TrkTestBase):
    SEED = 5021
    WATCHDOG_CYCLES = 400000
    CFG_RDY_PROB = 0.8
    CFG_GAP_PROB = 0.2

    def start(self, per_chan):
        rng = self.rng
        self.seq = {ch: dict(left=per_chan, epoch=0, gen=int(rng.integers(0, 16)), fw=0,
                             sidx=rint(rng, 0, 1 << 40)) for ch in range(self.NCH)}
        for ch in range(self.NCH):
            self.next_epoch(ch, delay=int(rng.integers(0, 30)))

    def next_epoch(self, ch, delay=0):
        rng = self.rng
        sq = self.seq[ch]
        if sq["left"] == 0:
            return
        sq["left"] -= 1
        first = int(sq["epoch"] == 0)
        c = rand_cfg(rng, self.F, self.NPROF)
        self.chan_cfg[ch] = c
        fw = rint(rng, -(1 << 28), 1 << 28) & MASK32 if first else sq["fw"]
        sq["sidx"] += int(rng.integers(1000, 30000))
        msg = dict(acc=rand_sums(rng, c, self.F), sat=0, tag_sidx=sq["sidx"] & ((1 << 48) - 1),
                   tag_cp_frac=rint(rng, 0, MASK32), tag_cp_idx=0, tag_sec_idx=0,
                   tag_car_phase=rint(rng, 0, MASK32), car_fw=fw,
                   code_step=rint(rng, 1, MASK32), epoch_cnt=sq["epoch"], chan=ch,
                   gen=sq["gen"], band=0, first=first, resume=0, overrun=0, cfg_err=0)
        sq["epoch"] += 1
        cl = Close(msg=msg, pess=0 if first else int(rng.integers(0, 2)), on_wb=self.on_wb)
        self.offer(cl, delay=delay)

    def on_wb(self, _test, cl):
        ch = cl.msg["chan"]
        self.seq[ch]["fw"] = cl.post.wb["car_fw"]
        self.next_epoch(ch, delay=0 if self.rng.random() < 0.5 else
                        int(self.rng.integers(1, 40)))

    def reset_point(self, kind):
        """Whether the environment is at the reset point of the given kind."""
        rng = self.rng
        if len(self.done) < self.done0 + 2 * self.NCH or rng.random() > 0.1:
            return False
        return self.reset_point_reached(kind)

    async def check_reset_values(self, kind):
        g = tm.GLB_BASE
        for off, e in ((tm.GLB_TRK_STATUS, 0), (tm.GLB_CLOSE_CNT, 0), (tm.GLB_REC_CNT, 0),
                       (tm.GLB_LAT_LAST, 0), (tm.GLB_LAT_MAX, 0), (tm.GLB_GAP_MIN, MASK32),
                       (tm.GLB_STALL_CNT, 0)):
            v = await self.rd(g + off)
            if v != e:
                self.error(f"reset {kind}: global register 0x{off:03x} reads 0x{v:x}, "
                           f"expected 0x{e:x}")
        for p in range(self.NPROF):
            for off, e in tm.Profile().reg_readback():
                v = await self.rd(tm.TRK_BASE + tm.PROF_STRIDE * p + off)
                if v != e:
                    self.error(f"reset {kind}: profile {p} offset 0x{off:03x} reads 0x{v:x}, "
                               f"expected 0x{e:x}")

    async def body(self):
        rng = self.rng
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        per_chan = 12 if self.NCH > 16 else 40
        for kind in ("after_lreq", "record", "before_lreq"):
            for p in range(self.NPROF):
                await self.load_profile(p, rand_profile(rng))
            self.done0 = len(self.done)
            self.start(per_chan)
            await self.run(until=lambda: self.reset_point(kind), limit=300000)
            if not self.reset_point_reached(kind):
                self.error(f"reset {kind}: the reset point was not reached")
                return
            lost = len(self.inflight) + sum(len(q) for q in self.lane_q)
            await self.reset_mid_cycle(cycles=5)
            self.cov(f"reset_{kind}")
            n_before = len(self.done)
            t_end = self.cycle + IDLE_AFTER
            await self.run(until=lambda: self.cycle >= t_end, limit=IDLE_AFTER + 10)
            if len(self.done) != n_before:
                self.error(f"reset {kind}: {len(self.done) - n_before} write-backs after it")
            await self.check_reset_values(kind)
            self.logger.info(f"reset {kind}: {lost} messages dropped, {n_before} epochs "
                             f"before it")
        # after the last reset: every channel from FIRST, bit-exact against the reset model
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        n0 = len(self.done)
        self.start(per_chan)
        await self.run(limit=300000)
        n = len(self.done) - n0
        if n != per_chan * self.NCH:
            self.error(f"after the resets: {n} write-backs, expected {per_chan * self.NCH}")
        await self.check_state_readback(range(self.NCH))
        cnt = await self.rd(tm.GLB_BASE + tm.GLB_CLOSE_CNT)
        rec = await self.rd(tm.GLB_BASE + tm.GLB_REC_CNT)
        if cnt != n or rec != n:
            self.error(f"after the resets: CLOSE_CNT {cnt} REC_CNT {rec}, expected {n}")

    def reset_point_reached(self, kind):
        fl = self.inflight.values()
        if kind == "after_lreq":
            return any(c.lreq_cycle is not None and c.wb_cycle is None for c in fl)
        if kind == "record":
            return 1 <= len(self.rec_got) < tm.REC_BEATS - 1
        return any(c.cfg is not None and c.lreq_cycle is None for c in fl)
