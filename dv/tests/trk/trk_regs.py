"""Registers of the loop engine: TRK_INFO, the reset values of the global counters and of every
profile register, write and read back of every profile field (staging), profile staging not used
before COMMIT (nor after a COMMIT write with bit 0 clear) and used whole after it (messages
checked bit-exact against the model with the active set), COMMIT while channels run (each
message sees the whole old or the whole new profile: the lock request's profile fields tell
which, and everything else must then match that one), writes to the loop state readback ignored,
TRK_STATUS when idle, and err for offsets that map to nothing."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1


@pyuvm.test()
class TrkRegs(TrkTestBase):
    SEED = 4505
    WATCHDOG_CYCLES = 150000

    def message(self, ch, epoch):
        rng = self.rng
        c = rand_cfg(rng, self.F, self.NPROF)
        self.chan_cfg[ch] = c
        msg = dict(acc=rand_sums(rng, c, self.F), sat=0, tag_sidx=5000 * (epoch + 1),
                   tag_cp_frac=0, tag_cp_idx=0, tag_sec_idx=0, tag_car_phase=0,
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32, code_step=0x4000_0000,
                   epoch_cnt=epoch, chan=ch, gen=5, band=0, first=int(epoch == 0), resume=0,
                   overrun=0, cfg_err=0)
        return Close(msg=msg, pess=int(rng.integers(0, 2)))

    async def body(self):
        rng = self.rng
        g = tm.GLB_BASE
        info = await self.rd(g + tm.GLB_TRK_INFO)
        ii, lat = self.sched["info_ii"], self.sched["info_lat"]
        if ii is None or lat is None:
            self.error(f"{self.form} form: TRK_INFO fields not stated")
        else:
            exp = self.NPROF | ii << 4 | lat << 12 | tm.LOCK_LAT << 24
            if info != exp:
                self.error(f"TRK_INFO 0x{info:08x}, expected 0x{exp:08x} ({self.form} form)")
        for off, e in ((tm.GLB_TRK_STATUS, 0), (tm.GLB_CLOSE_CNT, 0), (tm.GLB_REC_CNT, 0),
                       (tm.GLB_LAT_LAST, 0), (tm.GLB_LAT_MAX, 0), (tm.GLB_GAP_MIN, MASK32),
                       (tm.GLB_STALL_CNT, 0)):
            v = await self.rd(g + off)
            if v != e:
                self.error(f"global register 0x{off:03x} after reset 0x{v:x}, expected 0x{e:x}")
        for p in range(self.NPROF):
            for off, e in tm.Profile().reg_readback():
                v = await self.rd(tm.TRK_BASE + tm.PROF_STRIDE * p + off)
                if v != e:
                    self.error(f"profile {p} offset 0x{off:03x} after reset 0x{v:x}, "
                               f"expected 0x{e:x}")
        # staging write and read back
        profs = [rand_profile(rng) for _ in range(self.NPROF)]
        for p in range(self.NPROF):
            base = tm.TRK_BASE + tm.PROF_STRIDE * p
            for off, v in profs[p].reg_writes():
                await self.wr(base + off, v | (rint(rng, 0, MASK32) & ~self.field_mask(off)))
            self.model.staging[p] = profs[p].copy()
        for p in range(self.NPROF):
            for off, e in profs[p].reg_readback():
                v = await self.rd(tm.TRK_BASE + tm.PROF_STRIDE * p + off)
                if v != e:
                    self.error(f"profile {p} offset 0x{off:03x} reads 0x{v:x}, wrote 0x{e:x}")
        # COMMIT written with bit 0 clear copies nothing
        for p in range(self.NPROF):
            await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_COMMIT, 0)
        # not committed: messages use the reset profiles (all coefficients 0)
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        nch = min(self.NCH, 8)
        for ch in range(nch):
            self.offer(self.message(ch, 0))
        await self.run()
        for p in range(self.NPROF):
            await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_COMMIT, 1)
            self.model.commit(p)
        for ch in range(nch):
            self.offer(self.message(ch, 1))
        await self.run()
        # COMMIT while every channel runs
        new = [rand_profile(rng) for _ in range(self.NPROF)]
        for p in range(self.NPROF):
            base = tm.TRK_BASE + tm.PROF_STRIDE * p
            for off, v in new[p].reg_writes():
                await self.wr(base + off, v)
            self.model.staging[p] = new[p].copy()
        # channels that have not run yet start with a FIRST epoch
        self.epochs = {ch: 2 if ch < nch else 0 for ch in range(self.NCH)}
        self.left = {ch: 6 for ch in range(self.NCH)}

        def again(_t, cl):
            ch = cl.msg["chan"]
            if self.left[ch]:
                self.left[ch] -= 1
                self.epochs[ch] += 1
                nxt = self.message(ch, self.epochs[ch])
                nxt.on_wb = again
                self.offer(nxt)

        for ch in range(self.NCH):
            cl = self.message(ch, self.epochs[ch])
            cl.on_wb = again
            self.offer(cl)
        loop = cocotb.start_soon(self.run())
        await ClockCycles(self.dut.clk_i, 60)
        for p in range(self.NPROF):
            self.prof_alt[p] = self.model.prof[p].copy()
            self.model.commit(p)
        await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * (self.NPROF - 1) + tm.PROF_COMMIT, 1)
        for p in range(self.NPROF - 1):
            await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_COMMIT, 1)
        await loop
        self.prof_alt = {}
        self.cov("profile_commit_midrun")
        if "commit_race_old" not in self.cover or "commit_race_new" not in self.cover:
            self.error(f"COMMIT did not land between messages: old/new profile uses "
                       f"{self.cover.get('commit_race_old', 0)}/"
                       f"{self.cover.get('commit_race_new', 0)}")
        # the loop state readback is read-only: a write is ignored (OKAY)
        ch = self.NCH - 1
        exp_rb = self.model.state[ch].readback()
        for w in range(8):
            await self.wr(tm.STATE_RB_BASE + tm.STATE_RB_STRIDE * ch + 4 * w, 0xA5A5_5A5A)
        await self.check_state_readback([ch])
        if self.model.state[ch].readback() != exp_rb:
            self.error("test bug: model state changed")
        st = await self.rd(g + tm.GLB_TRK_STATUS)
        if st != 0:
            self.error(f"TRK_STATUS 0x{st:x} with the engine idle")
        # offsets that map to nothing
        bad = [tm.TRK_BASE + tm.PROF_STRIDE * self.NPROF, tm.TRK_BASE + 0x0A4,
               tm.TRK_BASE + 0x07C, g + 0x024, g + 0xFFC,
               tm.STATE_RB_BASE + tm.STATE_RB_STRIDE * self.NCH, 0x97FFC]
        for a in bad:
            v, err = await self.reg.read(a)
            if not err:
                self.error(f"read of 0x{a:05x} answered without err (0x{v:x})")
            err = await self.reg.write(a, 0x1234)
            if not err:
                self.error(f"write of 0x{a:05x} answered without err")

    @staticmethod
    def field_mask(off):
        for o, m in ((tm.PROF_PCTRL, 0x1), (tm.PROF_LOCK_K, MASK32),
                     (tm.PROF_LOCK_L, 0xFFFF), (tm.PROF_CN0_CFG, 0xFFFF_00FF),
                     (tm.PROF_BS_CFG, 0x7_FFFF), (tm.PROF_SC_CFG, 0x7F),
                     (tm.PROF_SYM_CFG, 0x3FF), (tm.PROF_FL_CFG, 0x7FFF),
                     (tm.PROF_FL_THR, 0x7FFF_FFFF)):
            if off == o:
                return m
        return 0x1F_FFFF
