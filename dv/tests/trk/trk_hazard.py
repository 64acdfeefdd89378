"""Stimulus that a datapath processing one channel's update in steps would get wrong and a
pipeline that takes each message whole at its issue would not, every message checked
bit-exact against the model:

1. Back-to-back closes of one channel: the channel's next epoch offered in the cycle after its
   write-back (its loop state is written in that cycle and read again at the next fetch),
   one channel alone on the idle engine, then three channels at once; the lock unit's
   pessimistic lock of the channel changes in its lock response's cycle (the message in
   flight keeps the bank of its issue, the next one takes the new bank).
2. A close arriving while another channel's update is in progress: on the idle engine a
   message of channel A, then one of channel B offered d cycles later, d swept from 0 to past
   A's write-back (also one cycle either side of A's lock request and write-back), B on A's
   lane and on the other lane in turn.
3. Host writes landing mid-update, under random traffic with back-to-back closes: profile
   staging writes (never used before COMMIT), COMMITs of profiles in use (each message uses
   the whole set active at its issue, the issue taken from its lock request and the form's
   schedule: either set within 2 cycles of the COMMIT), channel configuration changes (override, aiding words and
   enables, host words: a message uses the configuration read at its fetch), pessimistic lock
   toggles of channels without a message, and the loop state readback of a channel in flight
   before its lock request (each word that of before its update: no partial result is kept
   in the state RAM; the model's words of after it are also accepted).
Cover points: b2b_same_chan, close_during_update (another channel's close offered between a
message's acceptance and its lock request), commit_mid_update (a COMMIT written while a
message of that profile waits for its lock request), commit_after_lreq (a COMMIT written
between a message's lock request and its write-back), commit_in_update (a message issued
before a COMMIT and written back after it), commit_before_issue (accepted before a COMMIT,
issued after it), cfg_change_in_flight, readback_in_flight, pess_idle_toggle."""

import cocotb
import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
RB_NAMES = ["A_LO", "A_HI", "V_LO", "V_HI", "CI_LO", "CI_HI", "PREV_I", "PREV_Q"]
REQUIRED = ["b2b_same_chan", "close_during_update", "commit_mid_update", "commit_in_update",
            "commit_after_lreq", "commit_before_issue", "cfg_change_in_flight",
            "readback_in_flight", "pess_idle_toggle"]


PROF_ATTR = {tm.PROF_PCTRL: "order3", tm.PROF_LOCK_K: "lock_k", tm.PROF_LOCK_L: "lock_l",
             tm.PROF_CN0_CFG: "cn0_cfg", tm.PROF_BS_CFG: "bs_cfg", tm.PROF_SC_CFG: "sc_cfg",
             tm.PROF_SYM_CFG: "sym_cfg", tm.PROF_FL_CFG: "fl_cfg", tm.PROF_FL_THR: "fl_thr"}


def staged_after(staged, off, fresh):
    """The staging set 'staged' after the register at 'off' is written with fresh's value of
    it (the fields of that register taken from fresh, the others kept)."""
    out = staged.copy()
    if off < tm.PROF_PCTRL:
        b, j = off // 0x40, (off % 0x40) // 4
        out.bank[b][j] = fresh.bank[b][j]
    else:
        setattr(out, PROF_ATTR[off], getattr(fresh, PROF_ATTR[off]))
    return out


@pyuvm.test()
class TrkHazard(TrkTestBase):
    SEED = 4913
    WATCHDOG_CYCLES = 400000
    PESS_AT_RSP = True

    # ------------------------------------------------------------ per-channel sequences
    def seq_init(self):
        rng = self.rng
        self.seq = {ch: dict(epoch=0, gen=int(rng.integers(0, 16)), fw=0,
                             sidx=rint(rng, 0, 1 << 40), cfg=None) for ch in range(self.NCH)}

    def next_msg(self, ch, on_wb=None):
        rng = self.rng
        sq = self.seq[ch]
        first = int(sq["epoch"] == 0)
        if sq["cfg"] is None or rng.random() < 0.3:
            sq["cfg"] = rand_cfg(rng, self.F, self.NPROF)
        self.chan_cfg[ch] = sq["cfg"].copy()
        fw = rint(rng, -(1 << 28), 1 << 28) & MASK32 if first else sq["fw"]
        sq["sidx"] += int(rng.integers(1000, 30000))
        msg = dict(acc=rand_sums(rng, sq["cfg"], self.F), sat=0,
                   tag_sidx=sq["sidx"] & ((1 << 48) - 1), tag_cp_frac=rint(rng, 0, MASK32),
                   tag_cp_idx=int(rng.integers(0, 1 << 14)),
                   tag_sec_idx=int(rng.integers(0, 128)), tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=fw, code_step=rint(rng, 1, MASK32), epoch_cnt=sq["epoch"], chan=ch,
                   gen=sq["gen"], band=0, first=first, resume=0, overrun=0, cfg_err=0)
        sq["epoch"] += 1
        return Close(msg=msg, on_wb=self._wb_hook(on_wb))

    def _wb_hook(self, then):
        def hook(test, cl):
            self.seq[cl.msg["chan"]]["fw"] = cl.post.wb["car_fw"]
            self.last_wb[cl.msg["chan"]] = cl.wb_cycle
            if then is not None:
                then(test, cl)
        return hook

    # ------------------------------------------------------------ commit tracking
    def take_lreq(self, cyc):
        """A COMMIT of profile p seen in cycle t (the write's last cycle): a message issued
        (its lock request less the form's issue-to-lock-request cycles) more than 2 cycles
        before t must have used the set of before it, one issued more than 2 cycles after t
        the new set, one issued within 2 cycles of t either set, whole."""
        ch = int(self.dut.lreq_chan_o.value)
        cl = self.inflight.get(ch)
        self.prof_alt = {}
        saved = None
        if cl is not None and cl.cfg is not None:
            p = self.model.prof_index(cl.cfg)
            if p in self.commit_log:
                old, t = self.commit_log[p]
                issue = cyc - self.sched["issue_to_lreq"]
                if issue < t - 2:
                    saved = (p, self.model.prof[p])
                    self.model.prof[p] = old
                    if cyc + self.sched["lreq_to_wb"] > t:
                        # the COMMIT landed between this message's issue and its write-back
                        self.cov("commit_in_update")
                elif issue <= t + 2:
                    self.prof_alt = {p: old}
                elif cl.accept_cycle is not None and cl.accept_cycle <= t:
                    # accepted before the COMMIT, issued after it
                    self.cov("commit_before_issue")
        super().take_lreq(cyc)
        if saved is not None:
            self.model.prof[saved[0]] = saved[1]
        self.prof_alt = {}

    def take_wb(self, cyc):
        ch = int(self.dut.wb_chan_o.value)
        cl = self.inflight.get(ch)
        if cl is not None and cl.lreq_cycle is not None and cl.accept_cycle is not None:
            # another channel's close offered after this message was taken and before its
            # lock request: it arrived while this update was in progress
            if any(o is not cl and o.offer_cycle is not None and
                   cl.accept_cycle < o.offer_cycle <= cl.lreq_cycle
                   for o in self.inflight.values()):
                self.cov("close_during_update")
        super().take_wb(cyc)

    def drive_lanes(self):
        before = {id(c) for c in self.lane_cur if c is not None}
        super().drive_lanes()
        for c in self.lane_cur:
            if c is not None and id(c) not in before:
                ch = c.msg["chan"]
                if self.last_wb.get(ch) is not None and c.offer_cycle == self.last_wb[ch] + 1:
                    self.cov("b2b_same_chan")

    # ------------------------------------------------------------ phases
    async def phase_b2b(self, chans, epochs):
        left = {ch: epochs for ch in chans}

        def again(_t, cl):
            ch = cl.msg["chan"]
            if left[ch]:
                left[ch] -= 1
                self.offer(self.next_msg(ch, again), lane=ch % self.NL)

        for ch in chans:
            left[ch] -= 1
            self.offer(self.next_msg(ch, again), lane=ch % self.NL)
        await self.run(limit=200000)
        got = sum(1 for c in self.done if c.msg["chan"] in chans)
        return got

    async def phase_overlap(self):
        rng = self.rng
        a_ch, b_ch = 0, self.NCH - 1
        for ch in (a_ch, b_ch):
            self.offer(self.next_msg(ch), lane=0)
            await self.run()
        # one message alone: its offer, lock request and write-back times
        cl = self.next_msg(a_ch)
        self.offer(cl, lane=0)
        await self.run()
        lreq, lat = cl.lreq_cycle - cl.offer_cycle, cl.wb_cycle - cl.offer_cycle
        step = max(1, (lat + 24) // 40)
        ds = sorted(set(list(range(0, lat + 24, step)) +
                        [lreq - 1, lreq, lreq + 1, lat - 1, lat, lat + 1]))
        pairs = 0
        for k, d in enumerate(ds):
            a, b = (a_ch, b_ch) if k % 2 == 0 else (b_ch, a_ch)
            if self.NCH > 2 and rng.random() < 0.5:
                b = int(rng.integers(1, self.NCH - 1))
                if self.seq[b]["epoch"] == 0:
                    self.offer(self.next_msg(b), lane=0)
                    await self.run()
            cla = self.next_msg(a)
            clb = self.next_msg(b)
            self.offer(cla, lane=0)
            self.offer(clb, lane=(k // 2) % self.NL, delay=d + 1)
            await self.run()
            pairs += 1
        self.logger.info(f"overlap: alone lock request {lreq} and write-back {lat} cycles after "
                         f"the offer; {pairs} pairs, B offered 0 .. {max(ds)} cycles after A")

    async def host_writer(self, stop):
        """Host writes at random times until stop() (phase 3)."""
        rng = self.rng
        next_commit = {p: 0 for p in range(self.NPROF)}
        while not stop():
            for _ in range(int(rng.integers(20, 200))):
                await cocotb.triggers.RisingEdge(self.dut.clk_i)
            if stop():
                return
            kind = rng.random()
            if kind < 0.35:
                # staging write of a random field of a random profile (not used before COMMIT)
                p = int(rng.integers(0, self.NPROF))
                fresh = rand_profile(rng)
                writes = fresh.reg_writes()
                k = int(rng.integers(0, len(writes)))
                off, v = writes[k]
                await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + off, v)
                self.model.staging[p] = staged_after(self.model.staging[p], off, fresh)
            elif kind < 0.55:
                # a profile that a message waiting for its issue uses, if any
                wait = sorted((c for c in self.inflight.values() if c.accept_cycle is not None
                               and c.lreq_cycle is None), key=lambda c: c.cfg is not None)
                p = self.model.prof_index(wait[0].cfg or self.chan_cfg[wait[0].msg["chan"]]) \
                    if wait else int(rng.integers(0, self.NPROF))
                if self.cycle < next_commit[p]:
                    continue
                next_commit[p] = self.cycle + 2000
                if self.model.staging[p] == self.model.prof[p]:
                    await self.load_profile(p, rand_profile(rng), commit=False)
                if self.model.staging[p].lock_fields() == self.model.prof[p].lock_fields():
                    # the lock request's profile fields tell which set a message used: make
                    # them differ between the two sets
                    st = self.model.staging[p].copy()
                    st.lock_k ^= 1 + int(rng.integers(0, 0xFFFF))
                    await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_LOCK_K, st.lock_k)
                    self.model.staging[p] = st
                old = self.model.prof[p].copy()
                await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_COMMIT, 1)
                self.model.commit(p)
                self.commit_log[p] = (old, self.cycle)
                users = [c for c in self.inflight.values() if c.cfg is not None and
                         self.model.prof_index(c.cfg) == p]
                if any(c.lreq_cycle is None for c in users):
                    self.cov("commit_mid_update")
                if any(c.lreq_cycle is not None for c in users):
                    # after the lock request, before the write-back: the iterative form's
                    # carrier filter still reads the coefficients then (k = 89 .. 100)
                    self.cov("commit_after_lreq")
            elif kind < 0.85:
                ch = int(rng.integers(0, self.NCH))
                c = self.chan_cfg[ch].copy()
                c.ovr_carr, c.ovr_code = int(rng.random() < 0.3), int(rng.random() < 0.3)
                c.aid_en = int(rng.random() < 0.5)
                c.aid_fw = rint(rng, -(1 << 29), 1 << 29) & MASK32
                c.aid_dfw = rint(rng, -(1 << 20), 1 << 20) & MASK32
                c.carr_fw_host = rint(rng, 0, MASK32)
                c.code_step_host = rint(rng, 1, MASK32)
                self.chan_cfg[ch] = c
                self.seq[ch]["cfg"] = c.copy()
                cl = self.inflight.get(ch)
                if cl is not None and cl.cfg is not None and cl.wb_cycle is None:
                    self.cov("cfg_change_in_flight")
            else:
                # a channel whose update has started and has not reached its lock request: the
                # eight reads end long before its loop state write, which follows the lock
                # request by at least LOCK_LAT cycles (a read aimed at that write is
                # trk_rb_race's)
                # (and written back before: a state never written holds no defined value)
                busy = [c for c in self.inflight.values() if c.cfg is not None and
                        c.lreq_cycle is None and c.msg["chan"] in self.last_wb]
                if not busy:
                    continue
                ch = busy[int(rng.integers(0, len(busy)))].msg["chan"]
                await self.readback_either(ch)

    async def readback_either(self, ch):
        old = self.model.state[ch].readback()
        got = []
        for w in range(8):
            got.append(await self.rd(tm.STATE_RB_BASE + tm.STATE_RB_STRIDE * ch + 4 * w))
        new = self.model.state[ch].readback()
        self.cov("readback_in_flight")
        for w in range(8):
            if got[w] not in (old[w], new[w]):
                self.error(f"chan {ch} loop state {RB_NAMES[w]} read during its update: "
                           f"0x{got[w]:08x}, expected 0x{old[w]:08x} (before) or "
                           f"0x{new[w]:08x} (after)")

    async def phase_host(self, epochs):
        rng = self.rng
        self.PESS_IDLE_TOGGLE = 0.02
        left = {ch: epochs for ch in range(self.NCH)}

        def again(_t, cl):
            ch = cl.msg["chan"]
            if left[ch]:
                left[ch] -= 1
                self.offer(self.next_msg(ch, again),
                           delay=0 if rng.random() < 0.6 else int(rng.integers(1, 60)))

        for ch in range(self.NCH):
            left[ch] -= 1
            self.offer(self.next_msg(ch, again), delay=int(rng.integers(0, 40)))
        done = [False]
        writer = cocotb.start_soon(self.host_writer(lambda: done[0]))
        await self.run(limit=350000)
        done[0] = True
        await writer
        self.PESS_IDLE_TOGGLE = 0.0

    async def body(self):
        rng = self.rng
        self.last_wb = {}
        self.commit_log = {}
        self.seq_init()
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        n0 = len(self.done)
        got = await self.phase_b2b([1 % self.NCH], 8)
        chans = sorted({2 % self.NCH, (self.NCH // 2) % self.NCH, (self.NCH - 2) % self.NCH})
        got += await self.phase_b2b(chans, 8)
        self.logger.info(f"back to back: {got} epochs, "
                         f"{self.cover.get('b2b_same_chan', 0)} offered in the cycle after the "
                         f"channel's write-back")
        await self.phase_overlap()
        per_chan = 12 if self.NCH > 16 else 80
        await self.phase_host(per_chan)
        await self.check_state_readback(range(self.NCH))
        n = len(self.done) - n0
        cnt = await self.rd(tm.GLB_BASE + tm.GLB_CLOSE_CNT)
        rec = await self.rd(tm.GLB_BASE + tm.GLB_REC_CNT)
        if cnt != len(self.done) or rec != self.recs:
            self.error(f"CLOSE_CNT {cnt} REC_CNT {rec}, expected {len(self.done)} and "
                       f"{self.recs}")
        for name in REQUIRED:
            if name not in self.cover:
                self.error(f"cover point {name} not reached")
        self.logger.info(f"{n} epochs, {self.recs} records; cover {sorted(self.cover.items())}")
