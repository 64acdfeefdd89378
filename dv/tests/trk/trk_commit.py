"""First COMMIT of a profile at the issue of a message that uses it: each profile is staged
with random values and never committed, so its active set reads the reset values; one message
at a time on an idle engine, and the profile's first COMMIT placed so that its write takes
effect one cycle before the message's issue, at the edge that ends the issue cycle, or one
cycle after it. The issue sees the active set as a combinational read in the issue cycle
would (loop-engine chapter, Registers and Details fixed by the design): the new profile when
the commit's edge is at or before the start of the issue cycle, else the reset values. The
issue cycle is the lock request's cycle less the form's issue-to-lock-request cycles (47 in the
pipelined form; the schedules of that chapter, trk_env.SCHEDULE), the commit's
edge the one that ends the write's first request cycle; the lock request's profile fields
tell which set was used, and the rest of the message is checked bit-exact against the model
with that set. The case fails if no issue lands in the cycle right after a first COMMIT."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from acg_env.env_base import PERIOD_CORE_PS
from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
# Issue cycle start minus the commit's edge, in cycles, aimed for the profiles in turn:
# 0 is the cycle right after the commit (new set), -1 the commit's own cycle (old set).
AIMS = [0, -1, 0, 1]


@pyuvm.test()
class TrkCommitFirst(TrkTestBase):
    SEED = 4707
    WATCHDOG_CYCLES = 60000
    # The configuration beats follow each read after the same delay, so that every message's
    # offer-to-issue time is that of the first one (the commit is aimed from it).
    CFG_DELAY = 2

    def message(self, ch, epoch, p):
        rng = self.rng
        c = rand_cfg(rng, self.F, self.NPROF)
        c.profile = p
        self.chan_cfg[ch] = c
        msg = dict(acc=rand_sums(rng, c, self.F), sat=0, tag_sidx=5000 * (epoch + 1),
                   tag_cp_frac=0, tag_cp_idx=0, tag_sec_idx=0, tag_car_phase=0,
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32, code_step=0x4000_0000,
                   epoch_cnt=epoch, chan=ch, gen=5, band=0, first=1, resume=0,
                   overrun=0, cfg_err=0)
        return Close(msg=msg, pess=0)

    def take_lreq(self, cyc):
        ch = int(self.dut.lreq_chan_o.value)
        super().take_lreq(cyc)
        cl = self.inflight.get(ch)
        if cl is not None and cl.prof is not None:
            self.used[ch] = cl.prof.copy()

    async def mon_lreq(self):
        clk = self.dut.clk_i
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            if int(self.dut.lreq_valid_o.value):
                self.lreq_t[int(self.dut.lreq_chan_o.value)] = get_sim_time("ps")

    async def commit_at(self, p, t_edge):
        """COMMIT profile p with its write taking effect at the edge at time t_edge: the
        request is driven after the edge at t_edge - PERIOD, so that cycle is its first."""
        clk = self.dut.clk_i
        while get_sim_time("ps") < t_edge - 2 * PERIOD_CORE_PS:
            await RisingEdge(clk)
        await self.wr(tm.TRK_BASE + tm.PROF_STRIDE * p + tm.PROF_COMMIT, 1)
        self.t_commit = self.reg.last_ready_edge_ps - self.reg.last_wait * PERIOD_CORE_PS

    async def one(self, ch, p, epoch, aim=None, lat=None):
        """One message of channel ch on profile p; with aim, the first COMMIT of p placed
        'aim' cycles before the predicted issue. Returns the issue time (ps)."""
        clk = self.dut.clk_i
        cl = self.message(ch, epoch, p)
        self.offer(cl, lane=0, delay=0)
        await RisingEdge(clk)
        t0 = get_sim_time("ps")
        self.used.pop(ch, None)
        self.lreq_t.pop(ch, None)
        task = None
        if aim is not None:
            self.prof_alt[p] = self.model.prof[p].copy()
            self.model.commit(p)
            task = cocotb.start_soon(self.commit_at(p, t0 + lat - aim * PERIOD_CORE_PS))
        await self.run()
        if task is not None:
            await task
        if ch not in self.lreq_t or ch not in self.used:
            self.error(f"chan {ch}: no lock request seen")
            return None
        k = self.sched["issue_to_lreq"]
        if k is None:
            self.error(f"{self.form} form: issue to lock request not stated")
            return None
        t_issue = self.lreq_t[ch] - k * PERIOD_CORE_PS
        if aim is None:
            return t_issue - t0
        old, new = self.prof_alt.pop(p), self.model.prof[p]
        pre_old = self.model.pre(cl.msg, cl.cfg, cl.pess, old).lock_req["prof"]
        pre_new = self.model.pre(cl.msg, cl.cfg, cl.pess, new).lock_req["prof"]
        if pre_old == pre_new:
            self.error(f"test bug: profile {p} staged with the reset lock fields")
        d = int(round((t_issue - self.t_commit) / PERIOD_CORE_PS))
        exp_new = d >= 0
        got_new = self.used[ch] == new
        self.logger.info(f"profile {p}: issue cycle starts {d} cycles after the first COMMIT "
                         f"took effect (aimed {aim}); it used the "
                         f"{'new' if got_new else 'reset'} set")
        if got_new != exp_new:
            self.error(f"profile {p}: issue {d} cycles after its first COMMIT took effect "
                       f"used the {'new' if got_new else 'reset'} profile, expected the "
                       f"{'new' if exp_new else 'reset'} one")
        return d

    async def body(self):
        rng = self.rng
        self.used = {}
        self.lreq_t = {}
        self.t_commit = None
        cocotb.start_soon(self.mon_lreq())
        self.rsp_policy = lambda cl: tm.quiet_rsp()
        profs = [rand_profile(rng) for _ in range(self.NPROF)]
        for p in range(self.NPROF):
            await self.load_profile(p, profs[p], commit=False)
        # issue latency of a message offered to the idle engine (reset profile, no commit)
        lat = await self.one(0, 0, 0)
        if lat is None:
            return
        self.logger.info(f"offer to issue: {int(round(lat / PERIOD_CORE_PS))} cycles")
        hits = 0
        for p in range(self.NPROF):
            aim = AIMS[p % len(AIMS)]
            d = await self.one(1 + p % (self.NCH - 1), p, 1 + p, aim, lat)
            hits += int(d == 0)
        self.cov("profile_first_commit_at_issue")
        if not hits:
            self.error("no issue landed in the cycle right after a first COMMIT")
