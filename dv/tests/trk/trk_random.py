"""Random traffic on every channel: random loop configurations (enables, fold, bank modes,
override, aiding, frequency-rate aid, finger selects, words of every sign), random profiles
(designed and full-range coefficients, both orders), finger sums of every scale and the
corner cases, FIRST, OVERRUN (with a restart in the next generation) and RESUME epochs,
random lock responses with false-lock corrections and secondary synchronization events,
random pessimistic lock, random configuration-read timing. Every lock request, write-back and
record is checked against the model; afterwards the loop state of every channel is read back
through its registers and CLOSE_CNT / REC_CNT are checked."""

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_bank, rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
REQUIRED = ["first_epoch", "fll_prev_invalid", "fll_fold", "costas_q_axis", "cordic_zero",
            "dll_den_zero", "bank0", "bank1", "order2", "order3", "override_carr",
            "override_code", "aid_fw", "aid_dfw", "false_lock_applied", "sec_phase_flip",
            "code_step_clamp", "filter_saturation", "overrun_record", "resume_record",
            "close_fifo_full", "first_start_clamp"]


@pyuvm.test()
class TrkRandom(TrkTestBase):
    SEED = 4101
    WATCHDOG_CYCLES = 300000
    CFG_RDY_PROB = 0.7
    CFG_GAP_PROB = 0.3

    def next_epoch(self, ch):
        rng = self.rng
        sq = self.seq[ch]
        if sq["left"] == 0:
            return
        sq["left"] -= 1
        if sq["restart"]:
            sq.update(gen=(sq["gen"] + 1) & 15, epoch=0, restart=False, cfg=None)
        first = int(sq["epoch"] == 0)
        if sq["cfg"] is None or rng.random() < 0.5:
            sq["cfg"] = rand_cfg(rng, self.F, self.NPROF)
            if rng.random() < 0.1:
                # CODE_STEP_NOM at a bound of the code step's range: any code-aid and DLL
                # correction towards it is clamped (cover point code_step_clamp), which
                # random words reach only by chance
                sq["cfg"].code_step_nom = [1, MASK32][int(rng.integers(0, 2))]
        c = sq["cfg"]
        clamp = first and rng.random() < 0.25
        if clamp:
            # CAR_FW - AID_FW beyond 32 bits: the FIRST start value is clamped
            c.aid_en = 1
            c.aid_fw = (-(1 << 31) + rint(rng, 0, 1 << 20)) & MASK32
        self.chan_cfg[ch] = c.copy()
        overrun = int(rng.random() < (0.03 if first else 0.05))
        resume = int(not first and not overrun and rng.random() < 0.06)
        if first:
            # mostly CAR_FW - AID_FW inside 32 bits; sometimes any word (clamped start value)
            fw = rint(rng, -(1 << 30), 1 << 30) & MASK32 if rng.random() < 0.7 else \
                rint(rng, 0, MASK32)
        else:
            fw = sq["fw"]
        if clamp:
            fw = (1 << 31) - 1 - rint(rng, 0, 1 << 20)
        sq["sidx"] += int(rng.integers(1000, 30000))
        msg = dict(acc=rand_sums(rng, c, self.F), sat=int(rng.integers(0, 256)) if
                   rng.random() < 0.1 else 0, tag_sidx=sq["sidx"] & ((1 << 48) - 1),
                   tag_cp_frac=rint(rng, 0, MASK32), tag_cp_idx=int(rng.integers(0, 1 << 14)),
                   tag_sec_idx=int(rng.integers(0, 128)), tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=fw, code_step=rint(rng, 1, MASK32), epoch_cnt=sq["epoch"],
                   chan=ch, gen=sq["gen"], band=int(rng.integers(0, self.hw["num_ports"])),
                   first=first, resume=resume, overrun=overrun,
                   cfg_err=int(rng.random() < 0.05))
        sq["epoch"] += 1
        if overrun:
            sq["restart"] = True
        cl = Close(msg=msg, pess=0 if first else int(rng.integers(0, 2)), on_wb=self.on_wb)
        self.offer(cl, delay=int(rng.integers(0, 3)) if rng.random() < 0.7 else
                   int(rng.integers(0, 200)))

    def on_wb(self, _test, cl):
        ch = cl.msg["chan"]
        self.seq[ch]["fw"] = cl.post.wb["car_fw"] if not cl.post.wb["no_update"] else \
            cl.msg["car_fw"]
        self.next_epoch(ch)

    async def body(self):
        rng = self.rng
        order3_p0 = None
        for p in range(self.NPROF):
            prof = rand_profile(rng)
            if p == 0:
                order3_p0 = prof.order3
            elif p == 1:
                # both loop-filter orders among the profiles (cover points order2, order3)
                prof.order3 = 1 - order3_p0
            if p == self.NPROF - 1:
                # shifts of 24 .. 31: the 64-bit states saturate within a few epochs
                prof.bank = [rand_bank(rng, "big") for _ in range(2)]
            await self.load_profile(p, prof)
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        per_chan = 16 if self.NCH > 16 else 60
        self.seq = {ch: dict(left=per_chan, gen=int(rng.integers(0, 16)), epoch=0,
                             restart=False, cfg=None, sidx=rint(rng, 0, 1 << 40), fw=0)
                    for ch in range(self.NCH)}
        for ch in range(self.NCH):
            self.next_epoch(ch)
        await self.run(limit=250000)
        n = len(self.done)
        if n != per_chan * self.NCH:
            self.error(f"{n} write-backs, expected {per_chan * self.NCH}")
        await self.check_state_readback(range(self.NCH))
        cnt = await self.rd(tm.GLB_BASE + tm.GLB_CLOSE_CNT)
        rec = await self.rd(tm.GLB_BASE + tm.GLB_REC_CNT)
        if cnt != n or rec != self.recs:
            self.error(f"CLOSE_CNT {cnt} REC_CNT {rec}, expected {n} and {self.recs}")
        for name in REQUIRED:
            if name not in self.cover:
                self.error(f"cover point {name} not reached")
        self.logger.info(f"{n} epochs, {self.recs} records; cover {sorted(self.cover.items())}")
