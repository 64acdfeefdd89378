"""Saturating and degenerate discriminator inputs, every message checked bit-exact against the
model: the prompt over every pair of a set of extreme components (0, +-1, +-3, +-(2^23 - 1),
+-2^24, +-2^30, +-(2^31 - 1): zero prompt power for the normalizations, the Q axis and the I
axis, full scale in every quadrant for the atan2, one LSB), early and late pairs from the same
set with the degenerate ones forced in turn (E = L = 0: the DLL's zero denominator; one of
them zero; E = L; full scale with opposite signs), consecutive epochs of a channel so that
the FLL's cross and dot see extreme previous and present prompts, the saturation flags set
in some epochs, and the unused fingers at full scale. Loops enabled (PLL, FLL, DLL), fold on
and off, designed and full-range profiles; the last channel starts with 12 epochs of one
full-scale prompt on a profile of the largest coefficients (its 64-bit filter states
saturate). Every
channel's loop state is read back at the end. Cover points: cordic_zero, costas_q_axis,
dll_den_zero, prompt_full_scale, prompt_one_lsb, fll_extreme_pair, filter_saturation."""

import itertools

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_bank, rand_cfg, rand_profile, rand_rsp, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
ACC_MAX = (1 << 31) - 1
VALS = [0, 1, -1, 3, -3, (1 << 23) - 1, -((1 << 23) - 1), 1 << 24, -(1 << 24), 1 << 30,
        -(1 << 30), ACC_MAX, -ACC_MAX]
EL_FORCED = [([0, 0], [0, 0]), ([0, 0], [ACC_MAX, -ACC_MAX]), ([-ACC_MAX, ACC_MAX], [0, 0]),
             ([ACC_MAX, ACC_MAX], [ACC_MAX, ACC_MAX]), ([ACC_MAX, 0], [-ACC_MAX, 0]),
             ([1, 0], [0, 1]), ([0, -1], [0, 0])]
SAT_EPOCHS = 12
REQUIRED = ["cordic_zero", "costas_q_axis", "dll_den_zero", "prompt_full_scale",
            "prompt_one_lsb", "fll_extreme_pair", "filter_saturation"]


@pyuvm.test()
class TrkCorner(TrkTestBase):
    SEED = 5133
    WATCHDOG_CYCLES = 400000

    def build_list(self):
        rng = self.rng
        prompts = [list(p) for p in itertools.product(VALS, VALS)]
        out = []
        for n in range(2):
            order = rng.permutation(len(prompts))
            for k, i in enumerate(order):
                el = EL_FORCED[(k + n) % len(EL_FORCED)] if k % 2 == 0 else \
                    ([VALS[int(rng.integers(0, len(VALS)))] for _ in range(2)],
                     [VALS[int(rng.integers(0, len(VALS)))] for _ in range(2)])
                out.append((prompts[i], list(el[0]), list(el[1])))
        return out

    def message(self, ch, p, e, lt):
        rng = self.rng
        sq = self.seq[ch]
        c = rand_cfg(rng, self.F, self.NPROF)
        c.pll_en = c.fll_en = c.dll_en = 1
        # one profile per channel, so that a channel on a full-range profile (odd profiles)
        # saturates its filter states within a few epochs (cover point filter_saturation)
        c.profile = ch % self.NPROF
        if ch == self.NCH - 1 and self.sat_left:
            c.ovr_carr = c.ovr_code = c.aid_en = 0
        c.ovr_carr = c.ovr_code = 0
        f = [int(x) for x in rng.permutation(self.F)[:3]]
        c.fsel_p, c.fsel_e, c.fsel_l = f
        self.chan_cfg[ch] = c
        acc = [[ACC_MAX if (k + j) % 2 else -ACC_MAX for j in range(2)]
               for k in range(tm.MAX_FINGERS)]
        acc[c.fsel_e], acc[c.fsel_l], acc[c.fsel_p] = e, lt, p
        first = int(sq["epoch"] == 0)
        sq["sidx"] += 4092
        msg = dict(acc=acc, sat=int(rng.integers(0, 256)) if rng.random() < 0.2 else 0,
                   tag_sidx=sq["sidx"], tag_cp_frac=rint(rng, 0, MASK32), tag_cp_idx=0,
                   tag_sec_idx=0, tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32 if first else sq["fw"],
                   code_step=0x4000_0000, epoch_cnt=sq["epoch"], chan=ch, gen=7, band=0,
                   first=first, resume=0, overrun=0, cfg_err=0)
        sq["epoch"] += 1
        full = all(abs(x) == ACC_MAX for x in p)
        lsb = sorted(abs(x) for x in p) == [0, 1]
        extreme = sq["prev"] is not None and all(abs(x) in (0, ACC_MAX) for x in sq["prev"] + p)
        sq["prev"] = p
        return Close(msg=msg, pess=int(rng.integers(0, 2)), on_wb=self.on_wb), full, lsb, \
            extreme

    def on_wb(self, _test, cl):
        ch = cl.msg["chan"]
        self.seq[ch]["fw"] = cl.post.wb["car_fw"]
        self.feed(ch)

    def feed(self, ch):
        if ch == self.NCH - 1 and self.sat_left:
            # the last channel first runs SAT_EPOCHS epochs of one full-scale prompt a
            # sixteenth of a turn off and early at full scale with late at 0 (D = +1) on the
            # saturating profile: its filter states reach the 64-bit limits
            cl, _, _, _ = self.message(ch, [ACC_MAX, ACC_MAX >> 1], [ACC_MAX, 0], [0, 0])
            self.sat_left -= 1
            self.offer(cl, lane=ch % self.NL)
            return
        if not self.todo:
            return
        k = 0
        prev = self.seq[ch]["prev"]
        if prev is not None and all(abs(x) in (0, ACC_MAX) for x in prev):
            # an extreme previous prompt: the next extreme one for the FLL, if any is left
            k = next((i for i, t in enumerate(self.todo)
                      if all(abs(x) in (0, ACC_MAX) for x in t[0])), 0)
        p, e, lt = self.todo.pop(k)
        cl, full, lsb, extreme = self.message(ch, p, e, lt)
        for flag, name in ((full, "prompt_full_scale"), (lsb, "prompt_one_lsb"),
                           (extreme, "fll_extreme_pair")):
            if flag:
                self.cov(name)
        self.offer(cl, lane=ch % self.NL)

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            prof = rand_profile(rng)
            if p % 2:
                prof.bank = [rand_bank(rng, "big") for _ in range(2)]
            if p == (self.NCH - 1) % self.NPROF:
                # the largest positive coefficient at the largest shift, both banks
                prof.bank = [[(0x7FFF, 31)] * tm.NUM_COEF for _ in range(2)]
            await self.load_profile(p, prof)
        self.sat_left = SAT_EPOCHS
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        self.seq = {ch: dict(epoch=0, fw=0, sidx=rint(rng, 0, 1 << 40), prev=None)
                    for ch in range(self.NCH)}
        self.todo = self.build_list()
        total = len(self.todo) + SAT_EPOCHS
        for ch in range(self.NCH):
            self.feed(ch)
        await self.run(limit=350000)
        if len(self.done) != total:
            self.error(f"{len(self.done)} write-backs, expected {total}")
        await self.check_state_readback(range(self.NCH))
        for name in REQUIRED:
            if name not in self.cover:
                self.error(f"cover point {name} not reached")
        self.logger.info(f"{len(self.done)} epochs; cover {sorted(self.cover.items())}")
