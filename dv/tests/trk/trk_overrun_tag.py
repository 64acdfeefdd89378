"""OVERRUN records that repeat the previous time tag (architecture, ordering: tags never
decrease; an OVERRUN record of an epoch that took no sample repeats the previous tag).

Each channel runs a generation of a few normal epochs (tags increasing) and ends it with an
OVERRUN close of an epoch that took no sample: the lane's close of an OVERRUN grant, or of an
overrun word first at an epoch start, carries the loaded state, zero sums and next_sidx = the
epoch's start, which is the previous record's TAG_SIDX (lane chapter). The channel is then
started again (next generation, FIRST, at a start index below the old tags) and ends that
generation the same way; half of the channels instead end it with an OVERRUN close that took
samples (its tag above the previous one). One channel's generation is a single FIRST epoch
that overruns at its start (no previous record). The lock responses are random.

Checked: every lock request, write-back and record against the model (no filter update, the
epoch's NCO words in the record), no assertion of the engine (a_tag_monotonic allows the equal
tag of an OVERRUN record), the environment's tag check (above the previous record's tag, or
equal to it in an OVERRUN record), and each channel's loop state read back at the end (an
OVERRUN message writes none). Cover points: overrun_tag_repeated, overrun_record."""

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
NORMAL = 3  # normal epochs before the overrun in a generation
GENS = 2


@pyuvm.test()
class TrkOverrunTag(TrkTestBase):
    SEED = 7219
    WATCHDOG_CYCLES = 150000

    def plan(self, ch):
        """(overrun tag relative to the previous tag, normal epochs) per generation."""
        if ch == 0:
            return [(0, 0)] + [(0, NORMAL)] * (GENS - 1)
        return [(0, NORMAL), (0 if ch % 2 else 1 + rint(self.rng, 0, 4000), NORMAL)]

    def message(self, ch):
        rng = self.rng
        sq = self.seq[ch]
        delta, normal = sq["plan"][sq["g"]]
        e = sq["e"]
        if e == 0:
            c = rand_cfg(rng, self.F, self.NPROF)
            c.profile = ch % self.NPROF
            self.chan_cfg[ch] = c
            sq["gen"] = (sq["gen"] + 1) % 16
            # a new generation starts where software chooses: here below the old tags
            sq["sidx"] = rint(rng, 1 << 30, 1 << 31) if sq["g"] == 0 else \
                rint(rng, 0, 1 << 29)
            sq["fw"] = rint(rng, -(1 << 26), 1 << 26) & MASK32
            sq["cs"] = 0x4000_0000
        c = self.chan_cfg[ch]
        ovr = int(e == normal)
        if ovr:
            # no sample taken (delta 0): the loaded state, zero sums, next_sidx = the start
            sq["sidx"] += delta
            acc = [[0, 0] for _ in range(tm.MAX_FINGERS)] if delta == 0 else \
                rand_sums(rng, c, self.F)
        else:
            sq["sidx"] += 4092 + int(rng.integers(-2, 3))
            acc = rand_sums(rng, c, self.F)
        msg = dict(acc=acc, sat=0, tag_sidx=sq["sidx"], tag_cp_frac=rint(rng, 0, MASK32),
                   tag_cp_idx=0, tag_sec_idx=0, tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=sq["fw"], code_step=sq["cs"], epoch_cnt=e, chan=ch, gen=sq["gen"],
                   band=0, first=int(e == 0), resume=0, overrun=ovr, cfg_err=0)
        if ovr:
            sq["g"] += 1
            sq["e"] = 0
            if delta == 0 and e > 0:
                self.repeats += 1
        else:
            sq["e"] += 1
        return Close(msg=msg, pess=int(rng.integers(0, 2)), on_wb=self.on_wb)

    def on_wb(self, _test, cl):
        ch = cl.msg["chan"]
        sq = self.seq[ch]
        if not cl.post.wb["no_update"]:
            sq["fw"] = cl.post.wb["car_fw"]
            sq["cs"] = cl.post.wb["code_step"]
        self.closes.append(cl)
        if sq["g"] < len(sq["plan"]):
            self.offer(self.message(ch), lane=ch % self.NL)

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        nch = min(self.NCH, 8)
        self.closes = []
        self.repeats = 0
        self.seq = {}
        for ch in range(nch):
            self.seq[ch] = dict(plan=self.plan(ch), g=0, e=0, gen=int(rng.integers(0, 16)),
                                sidx=0, fw=0, cs=0)
        total = sum(n + 1 for ch in range(nch) for _, n in self.seq[ch]["plan"])
        for ch in range(nch):
            self.offer(self.message(ch), lane=ch % self.NL)
        await self.run(limit=120000)
        if len(self.closes) != total:
            self.error(f"{len(self.closes)} write-backs, expected {total}")
        for cl in self.closes:
            m = cl.msg
            if cl.rec_beats is None:
                self.error(f"chan {m['chan']} epoch {m['epoch_cnt']}: no record")
                continue
            got = tm.unpack_record(cl.rec_beats)
            if got["overrun"] != m["overrun"] or got["tag_sidx"] != m["tag_sidx"]:
                self.error(f"chan {m['chan']} epoch {m['epoch_cnt']}: OVERRUN "
                           f"{got['overrun']} TAG_SIDX {got['tag_sidx']}, message "
                           f"{m['overrun']} {m['tag_sidx']}")
        await self.check_state_readback(range(nch))
        for name in ("overrun_tag_repeated", "overrun_record"):
            if name not in self.cover:
                self.error(f"cover point {name} not reached")
        self.logger.info(f"{len(self.closes)} epochs, {self.repeats} OVERRUN records repeating "
                         f"the previous tag; cover {sorted(self.cover.items())}")
