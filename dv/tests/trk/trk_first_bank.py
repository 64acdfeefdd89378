"""Coefficient bank of a FIRST epoch (formats chapter, loop filters): a channel reused for a new
generation while its lock input still shows the previous generation's pessimistic lock.

Each channel runs five generations of four epochs one after the other (a restart or a reuse:
the next generation's FIRST message follows the previous generation's last write-back). The
lock responses report PESS_LOCK = 0 for a FIRST request (the lock unit resets the channel's
lock state) and 1 for every other, and pess_lock_i takes each response's flag in its cycle as
the lock unit's output does, so every FIRST epoch arrives with pess_lock_i = 1 from the
previous generation. BANK_MODE per generation: 0, 0, 3, 1, 2 (3 and 2 force a bank, 1 acts as
0). Every profile's banks 0 and 1 are different designed banks, with the PLL, FLL and DLL on
and no override.

Checked, besides every lock request, write-back and record against the model:
- a FIRST epoch under automatic selection (BANK_MODE 0 or 1) has BANK = 0 and exactly the
  record of the same message with bank 0 forced (BANK_MODE 2): CODE_CORR, CAR_LOOP,
  CAR_FW_NEXT and CODE_STEP_NEXT computed with bank 0; with bank 1 forced each of these
  fields differs in some of these epochs (the stimulus tells the banks apart);
- under automatic selection the later epochs follow the lock after the previous epoch (epoch
  1: bank 0, epochs 2 and 3: bank 1); a forced bank holds at FIRST as well.
Cover points: first_auto_pess (a FIRST epoch with pess_lock_i = 1 under automatic
selection), first_forced_bank1."""

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_bank, rand_cfg, rand_profile, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
GEN_MODES = [0, 0, 3, 1, 2]  # BANK_MODE of each generation of a channel
EPOCHS = 4  # epochs per generation
LOOP_FIELDS = ["code_corr", "car_loop", "car_fw_next", "code_step_next"]


@pyuvm.test()
class TrkFirstBank(TrkTestBase):
    SEED = 6113
    WATCHDOG_CYCLES = 200000
    PESS_AT_RSP = True

    def rsp(self, cl):
        r = tm.quiet_rsp()
        r["pess_lock"] = 0 if cl.msg["first"] else 1
        r["opt_lock"] = r["pess_lock"]
        return r

    def message(self, ch):
        rng = self.rng
        sq = self.seq[ch]
        g, e = divmod(sq["n"], EPOCHS)
        if e == 0:
            c = rand_cfg(rng, self.F, self.NPROF)
            c.profile = ch % self.NPROF
            c.pll_en = c.fll_en = c.dll_en = 1
            c.ovr_carr = c.ovr_code = 0
            c.bank_mode = GEN_MODES[g]
            self.chan_cfg[ch] = c
            sq["gen"] = (sq["gen"] + 1) % 16
            sq["sidx"] = rint(rng, 0, 1 << 40)
        c = self.chan_cfg[ch]
        sq["sidx"] += 4092
        msg = dict(acc=rand_sums(rng, c, self.F, "scale"), sat=0, tag_sidx=sq["sidx"],
                   tag_cp_frac=rint(rng, 0, MASK32), tag_cp_idx=0, tag_sec_idx=0,
                   tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=rint(rng, -(1 << 26), 1 << 26) & MASK32 if e == 0 else sq["fw"],
                   code_step=0x4000_0000 if e == 0 else sq["cs"], epoch_cnt=e, chan=ch,
                   gen=sq["gen"], band=0, first=int(e == 0), resume=0, overrun=0, cfg_err=0)
        sq["n"] += 1
        return Close(msg=msg, on_wb=self.on_wb)

    def on_wb(self, _test, cl):
        ch = cl.msg["chan"]
        self.seq[ch]["fw"] = cl.post.wb["car_fw"]
        self.seq[ch]["cs"] = cl.post.wb["code_step"]
        self.closes.append(cl)
        if self.seq[ch]["n"] < EPOCHS * len(GEN_MODES):
            self.offer(self.message(ch), lane=ch % self.NL)

    def forced(self, cl, mode):
        """The record of the message with BANK_MODE forced to 'mode' (2: bank 0, 3: bank 1)
        and the lock response the test sent."""
        c = cl.cfg.copy()
        c.bank_mode = mode
        pre = tm.pre_lock(cl.msg, c, tm.LoopState(), cl.prof, cl.pess, self.F)
        return tm.post_lock(pre, cl.rsp, self.F).beats

    def check_close(self, cl):
        m, c = cl.msg, cl.cfg
        where = f"chan {m['chan']} gen {m['gen']} epoch {m['epoch_cnt']} BANK_MODE {c.bank_mode}"
        if cl.rec_beats is None:
            self.error(f"{where}: no record")
            return
        got = tm.unpack_record(cl.rec_beats)
        auto = c.bank_mode in (0, 1)
        if m["first"]:
            if cl.pess != 1:
                self.error(f"test bug: {where}: FIRST with pess_lock_i {cl.pess}")
            want = 0 if auto else c.bank_mode - 2
            if auto:
                self.cov("first_auto_pess")
                beats0 = self.forced(cl, 2)
                b0, b1 = tm.unpack_record(beats0), tm.unpack_record(self.forced(cl, 3))
                for k in LOOP_FIELDS:
                    if b0[k] != b1[k]:
                        self.told_apart.add(k)
                diff = tm.record_diff(beats0, cl.rec_beats)
                if diff:
                    self.error(f"{where}: FIRST record differs from bank 0's: {diff[:6]}")
            elif want == 1:
                self.cov("first_forced_bank1")
        elif auto:
            want = int(m["epoch_cnt"] >= 2)  # the lock after the previous epoch
        else:
            want = c.bank_mode - 2
        if got["bank"] != want:
            self.error(f"{where}: BANK {got['bank']}, {want} expected (pess_lock_i {cl.pess})")

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            prof = rand_profile(rng)
            prof.bank = [rand_bank(rng, "design") for _ in range(2)]
            while prof.bank[1] == prof.bank[0]:
                prof.bank[1] = rand_bank(rng, "design")
            await self.load_profile(p, prof)
        self.rsp_policy = self.rsp
        nch = min(self.NCH, 8)
        self.closes = []
        self.seq = {ch: dict(n=0, gen=int(rng.integers(0, 16)), sidx=0, fw=0, cs=0)
                    for ch in range(nch)}
        for ch in range(nch):
            # the previous generation left its pessimistic lock on the channel's input
            self.pess_set(ch, 1)
            self.offer(self.message(ch), lane=ch % self.NL)
        await self.run(limit=150000)
        total = nch * EPOCHS * len(GEN_MODES)
        if len(self.closes) != total:
            self.error(f"{len(self.closes)} write-backs, expected {total}")
        self.told_apart = set()
        for cl in self.closes:
            self.check_close(cl)
        if self.told_apart != set(LOOP_FIELDS):
            self.error(f"stimulus: banks 0 and 1 differ in FIRST epochs only in "
                       f"{sorted(self.told_apart)} of {LOOP_FIELDS}")
        for name in ("first_auto_pess", "first_forced_bank1", "bank0", "bank1"):
            if name not in self.cover:
                self.error(f"cover point {name} not reached")
        self.logger.info(f"{len(self.closes)} epochs; cover {sorted(self.cover.items())}")
