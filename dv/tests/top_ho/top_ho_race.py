"""Top level, hardware handover racing a host RELEASE (channel chapter, ownership arbiter and
"Handover racing a host release"; job queue chapter, result and handover).

The stimulus and the acquisition job are those of top_ho_case.py (PRN 5 confirmed with its
handover start values, template 1). The whole RF stream is written first, so every run of the
job works on the same buffered samples and takes the same time from its submission to its
handover request. A calibration run (no release) measures that time D and the time L from a
CMD write's start on the bus to its arrival at the channel unit's register port. Then, in
each of two scenarios, the job is re-run once per point with the host's RELEASE of channel r
written so that it reaches the channel unit k cycles from the handover request, k swept one
cycle at a time over the window [-WIN, WIN] (points re-run, with the issue shifted, for any
offset that the bus-to-core crossing made the sweep miss). The cycle in which the release
reaches the arbiter and the cycle it is served in are recorded too (measured: a release of a
channel in INIT reaches the arbiter only once INIT is over, 17 cycles after the handover):

* LOWEST_FREE: channel 0 held by the host, r = 1 the lowest FREE channel, the one the
  handover will claim. A release served before the handover finds r FREE (no effect, no
  error) and the handover takes r; a release that reaches the arbiter after the handover
  waits until r has left INIT, then stops and frees the fully initialized channel (RUN,
  STOPPING, FREE); the result record names r and its generation either way (STATUS 3).
* NO_FREE: every channel held by the host (IDLE), r = 2. A release served first frees r and
  the handover takes it (STATUS 3, HO_CHAN r); a handover served first finds no FREE channel
  (STATUS 4, NO_FREE_CHANNEL, HO_FAIL counts) and the release then frees r.

Checked at every point, against the channel model (acg_model.chan) applied in the order in
which the probe saw the arbiter serve the two operations (a host command and a handover in the
same cycle: the host first): exactly one handover answer, with the model's ok, channel and
generation; the ring-1 record bit-exact to the acquisition model's record with that STATUS,
HO_CHAN and HO_GEN; the release answered without error and never applied to a channel in
INIT; through the registers afterwards: STATUS (owner, state, generation) of every channel,
FREE_MASK, HO_COUNT, HO_FAIL, JQ_HO_OK and JQ_HO_FAIL; for a handover that got a channel and
kept it, that channel's active configuration read back through the window (template with the
request's code fields). The sweep must have covered every offset of [-WIN, WIN] in both
scenarios, and both outcomes in each, with at least one point where the release reached the
arbiter in the same cycle as the handover request, which the host command must win (fixed
priority); a sweep that cannot show the race fails. Line TOP_HO_RACE with the offsets and
outcomes.
"""

from dataclasses import replace

import pyuvm

from acg_env.top_ho_env import (ACQ_CYC_BUSY, ACQ_CYC_JOB, ACQ_SRCH_STALL, JQ_GLB, OwnProbe,
                                desc_words)
from acg_env.top_ho_env import template_writes
from acg_model import acq as am
from acg_model import chan as chm
from acg_model import jobq as jm
from acg_model import top as tm
from top_ho.top_ho_case import ENTRY, JOB_ID, TPL, TopHoCase

WIN = 3
ROUNDS = 8  # sweep rounds over the offsets still missing
CMD_RELEASE_ENUM = 1  # acg_chan_cmd_e CMD_RELEASE
ST_MASK = 0xF1F  # STATUS owner [1:0], state [4:2], GEN [11:8]


@pyuvm.test()
class TopHoRace(TopHoCase):
    SEED = 7103
    WATCHDOG_CYCLES = 3_000_000
    SUBMIT_AT = None
    N_BAND_RUN = 2600  # the job's data and a few epochs of the new channel

    async def body(self):
        self.require_tracking()
        self.require_acq()
        cfg = self.cfg
        self.nch = cfg["num_chan"]
        self.build_plan()
        self.res = self.acq_expected()
        self.op = OwnProbe(self.dut, self.nch)
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F1)
        await self.start_ring0()
        await self.start_ring1()
        await self.wr_list(tm.profile_writes(0, self.prof))
        self.cm = chm.ChanModel(cfg)
        for t, lane in ((TPL, self.tpl_lane), (0, self.tpl0_lane)):
            for a, v in template_writes(t, lane, self.tpl_ch.trk, cfg["num_fingers"]):
                await self.wr(a, v)
                self.cm.templates[t] = chm.bank_write(self.cm.templates[t], a & 0xFF, v)
        enable = await self.program_port(self.port)
        await self.wr(*enable)
        self.send(0, self.sig)
        await self.drain_driver(200)
        self.check_sent(0, self.sig)
        self.n_rec1 = 0
        self.jq = dict(ok=0, fail=0)
        self.job_id = JOB_ID
        # ---- calibration: no release
        pt = await self.point("LOWEST_FREE", None)
        if pt is None:
            return
        self.D = pt["t_req"] - pt["t_sub"]
        self.logger.info(f"calibration: submit to handover request {self.D} core cycles, "
                         f"CMD write start to arbiter {self.L} cycles")
        # ---- sweeps
        summary = {}
        n_pts = 0
        for scen in ("LOWEST_FREE", "NO_FREE"):
            seen = {}
            same_cycle = []
            # aim per offset, moved one cycle towards the offset after each miss (the landing
            # moves with the bus-to-core clock phase, so an aim can land one cycle either side)
            aim = {k: k for k in range(-WIN, WIN + 1)}
            for _ in range(ROUNDS):
                todo = [k for k in range(-WIN, WIN + 1) if k not in seen]
                if not todo:
                    break
                for k in todo:
                    pt = await self.point(scen, aim[k])
                    n_pts += 1
                    if pt is None:
                        return
                    d = pt["delta"]
                    if -WIN <= d <= WIN:
                        seen.setdefault(d, pt["outcome"])
                    if d < k:
                        aim[k] += 1
                    elif d > k:
                        aim[k] -= 1
                    if pt["arb_delta"] == 0:
                        same_cycle.append(pt["outcome"])
            summary[scen] = seen
            miss = [k for k in range(-WIN, WIN + 1) if k not in seen]
            if miss:
                self.error(f"{scen}: release offsets {miss} from the handover request not "
                           f"reached by the sweep")
            outs = set(seen.values())
            if len(outs) < 2:
                self.error(f"{scen}: one outcome only over the window ({outs}): the race is "
                           f"not shown")
            if not same_cycle:
                self.error(f"{scen}: no point with the release at the arbiter in the cycle of "
                           f"the handover request")
            elif any(not o.startswith("release first") for o in same_cycle):
                self.error(f"{scen}: release and handover request at the arbiter in the same "
                           f"cycle, outcomes {same_cycle}: the host command has priority")
        self.logger.info(
            f"TOP_HO_RACE {self.cfg_name}: submit to handover request {self.D} cycles; "
            + "; ".join(f"{s}: " + ", ".join(f"{k:+d} {v}" for k, v in sorted(m.items()))
                        for s, m in summary.items())
            + f"; {n_pts} points, {self.n_rec1} ring-1 records bit-exact")

    # ------------------------------------------------------------------------------------
    async def claim(self, c):
        t0 = self.op.cycle
        n0 = len(self.op.port_cmds)
        await self.wr(tm.chan_addr(c, tm.CH_CMD), tm.CMD_CLAIM)
        if self.cm.cmd(c, chm.CMD_CLAIM):
            self.error(f"model: claim of channel {c} refused")
        if not hasattr(self, "L") and len(self.op.port_cmds) > n0:
            self.L = self.op.port_cmds[n0][0] - t0

    async def release_all(self):
        """Release every owned channel and wait for the FREE pool to be full."""
        for c in range(self.nch):
            if self.cm.ch[c].st != chm.FREE:
                await self.wr(tm.chan_addr(c, tm.CH_CMD), tm.CMD_RELEASE)
                self.cm.cmd(c, chm.CMD_RELEASE)
        for c in range(self.nch):
            if self.cm.ch[c].st == chm.STOPPING:
                await self.wait_state(c, tm.ST_FREE)
                self.cm.stop_done(c)
        want = (1 << self.nch) - 1
        for k in range((self.nch + 31) // 32):
            v = await self.rd(chm.GLOBAL_BASE + chm.G_FREE_MASK + 4 * k)
            if v != (want >> (32 * k)) & 0xFFFF_FFFF:
                self.error(f"FREE_MASK{k} 0x{v:08x} after releasing every channel")

    async def wait_state(self, c, state, limit=400):
        for _ in range(limit):
            st = await self.rd(tm.chan_addr(c, tm.CH_STATUS))
            if tm.status_state(st) == state:
                return st
            await self.cycles("clk_bus", 20)
        self.error(f"channel {c}: state {state} not reached (STATUS 0x{st:08x})")
        return st

    async def point(self, scen, k):
        """One run of the job; k: release offset aimed at (None: no release)."""
        cm = self.cm
        op = self.op
        if scen == "LOWEST_FREE":
            held = [0]
            r = 1
        else:
            held = list(range(self.nch))
            r = 2
        for c in held:
            await self.claim(c)
        self.job_id = (self.job_id + 1) & 0xFF
        job = replace(self.job, job_id=self.job_id)
        words = desc_words(job, prio=3, ho_en=1, tpl=TPL)
        n_arr, n_app, n_req, n_acc = (len(op.arrivals), len(op.applies), len(op.ho_req),
                                      len(op.ho_acc))
        n_port = len(op.port_cmds)
        n_rsp = len(self.ho_probe.ho_rsp_job)
        await self.submit_job(ENTRY, words)
        t_sub = op.cycle
        if k is not None:
            target = t_sub + self.D - self.L + k
            if op.cycle >= target:
                self.error(f"{scen} offset {k}: release issue cycle already passed")
            await op.wait_cycle(target)
            await self.wr(tm.chan_addr(r, tm.CH_CMD), tm.CMD_RELEASE)
        st = await self.wait_job_done(ENTRY)
        if st is None:
            return None
        cyc_busy = await self.rd(ACQ_CYC_BUSY)
        cyc_job = await self.rd(ACQ_CYC_JOB)
        srch_stall = await self.rd(ACQ_SRCH_STALL)
        await self.wait_dma_idle()
        # ---- what the arbiter did
        reqs = op.ho_req[n_req:]
        accs = op.ho_acc[n_acc:]
        rsps = self.ho_probe.ho_rsp_job[n_rsp:]
        if len(reqs) != 1 or len(accs) != 1 or len(rsps) != 1:
            self.error(f"{scen} offset {k}: handover requests {reqs}, acceptances "
                       f"{[a for a, _ in accs]}, answers {rsps}: one each expected")
            return None
        t_req, (t_acc, st_acc) = reqs[0], accs[0]
        rel_arr = [a for a in op.arrivals[n_arr:] if a[1] == r and a[2] == CMD_RELEASE_ENUM]
        rel_app = [a for a in op.applies[n_app:] if a[1] == r and a[2] == CMD_RELEASE_ENUM]
        rel_port = [a for a in op.port_cmds[n_port:] if a[1] == r and a[2] == tm.CMD_RELEASE]
        # ---- the model in the arbiter's order
        recs, wr1 = await self.read_ring1()
        if len(recs) != self.n_rec1 + 1:
            self.error(f"{scen} offset {k}: {len(recs)} ring-1 records, {self.n_rec1 + 1} "
                       f"expected")
            return None
        got = recs[-1]
        ho_sidx = got[6] & ((1 << 48) - 1)
        ho_cp = got[7] >> 96
        if (ho_sidx, ho_cp) not in self.allowed:
            self.error(f"{scen} offset {k}: HO_SIDX {ho_sidx} / HO_CP_FRAC 0x{ho_cp:08x} not "
                       f"an allowed code-period start")
        res = self.res
        rdict = dict(status=am.ST_CONFIRMED, ho_valid=1, ho_sidx=ho_sidx, ho_cp_frac=ho_cp,
                     ho_fw=res.ho_fw, ho_step=res.ho_step, ho_mem_slot=res.ho_mem_slot,
                     ho_l2_init=res.ho_l2_init, ho_l2_out=res.ho_l2_out)
        req = jm.ho_request(words, rdict)
        delta = None
        rel_first = False
        if k is not None:
            if len(rel_arr) != 1 or len(rel_app) != 1 or len(rel_port) != 1:
                self.error(f"{scen} offset {k}: release at the register port {rel_port}, "
                           f"arrivals {rel_arr}, applications {rel_app}: one each expected")
                return None
            delta = rel_port[0][0] - t_req
            d_arb = (rel_arr[0][0] - t_req, rel_app[0][0] - t_acc)
            t_app, _, _, err, st_app = rel_app[0]
            rel_first = t_app < t_acc
            if t_app == t_acc:
                self.error(f"{scen} offset {k}: release and handover served in the same cycle "
                           f"{t_app}")
            if err:
                self.error(f"{scen} offset {k}: release answered with err")
            if st_app == chm.INIT:
                self.error(f"{scen} offset {k}: release applied to channel {r} in INIT")
        if rel_first:
            cm.cmd(r, chm.CMD_RELEASE)
        ok, c_exp, g_exp = cm.handover(req)
        if k is not None and not rel_first:
            before = cm.ch[r].st
            cm.cmd(r, chm.CMD_RELEASE)
            if before == chm.RUN:
                # released after the handover took r: applied once INIT is over
                if rel_app[0][0] < t_acc + 2:
                    self.error(f"{scen} offset {k}: release of the handed-over channel applied "
                               f"{rel_app[0][0] - t_acc} cycles after the handover (INIT not "
                               f"done)")
        if ok:
            self.jq["ok"] += 1
            status = jm.ST_HO
        else:
            self.jq["fail"] += 1
            status = jm.ST_HO_FAIL
        outcome = (f"{'release' if rel_first else 'handover'} first: "
                   + (f"ch {c_exp}" if ok else "NO_FREE"))
        _, ok_g, c_g, g_g, j_g = rsps[0]
        if (ok_g, j_g) != (ok, self.job_id) or (ok and (c_g, g_g) != (c_exp, g_exp)):
            self.error(f"{scen} offset {k}: handover answer ok {ok_g} chan {c_g} GEN {g_g} job "
                       f"0x{j_g:02x}, expected ok {ok} chan {c_exp} GEN {g_exp} job "
                       f"0x{self.job_id:02x}")
        if (st >> 4) & 0xF != status:
            self.error(f"{scen} offset {k}: descriptor STATUS word 0x{st:08x}, last STATUS "
                       f"{status} expected")
        exp_rec = am.result_record(replace(res, status=status), self.job_id, cyc_busy=cyc_busy,
                                   cyc_job=cyc_job, ho_chan=c_exp if ok else 0,
                                   ho_gen=g_exp if ok else 0, ho_valid=1, ho_sidx=ho_sidx,
                                   ho_cp_frac=ho_cp, srch_stall=srch_stall)
        bad = [b for b in range(max(len(got), len(exp_rec)))
               if b >= len(got) or b >= len(exp_rec) or got[b] != exp_rec[b]]
        for b in bad[:3]:
            gv = f"0x{got[b]:032x}" if b < len(got) else "none"
            ev = f"0x{exp_rec[b]:032x}" if b < len(exp_rec) else "none"
            self.error(f"{scen} offset {k}: ring-1 record beat {b}: {gv}, expected {ev}")
        if not bad:
            self.n_rec1 += 1
        else:
            self.n_rec1 = len(recs)
        # ---- the released channel's stop completes
        if cm.ch[r].st == chm.STOPPING:
            await self.wait_state(r, tm.ST_FREE)
            cm.stop_done(r)
        # ---- registers against the model
        await self.check_regs(scen, k)
        if ok and cm.ch[c_exp].st == chm.RUN:
            await self.check_ho_channel(cm, c_exp, g_exp)
        self.logger.info(f"{scen} offset {k}: release at the channel unit {delta} cycles from "
                         f"the handover request (at the arbiter, served from the handover's "
                         f"acceptance: {d_arb if k is not None else None}), {outcome}, STATUS "
                         f"{status}")
        await self.release_all()
        return dict(t_sub=t_sub, t_req=t_req, delta=delta, outcome=outcome,
                    arb_delta=d_arb[0] if k is not None else None)

    async def check_regs(self, scen, k):
        cm = self.cm
        for c in range(self.nch):
            v = await self.rd(tm.chan_addr(c, tm.CH_STATUS))
            e = cm.status(c)
            if v & ST_MASK != e & ST_MASK:
                self.error(f"{scen} offset {k}: channel {c} STATUS 0x{v:08x}, expected owner "
                           f"{e & 3} state {(e >> 2) & 7} GEN {(e >> 8) & 0xF}")
        want = sum(1 << c for c in range(self.nch) if cm.ch[c].st == chm.FREE)
        for w in range((self.nch + 31) // 32):
            v = await self.rd(chm.GLOBAL_BASE + chm.G_FREE_MASK + 4 * w)
            if v != (want >> (32 * w)) & 0xFFFF_FFFF:
                self.error(f"{scen} offset {k}: FREE_MASK{w} 0x{v:08x}, expected "
                           f"0x{(want >> (32 * w)) & 0xFFFF_FFFF:08x}")
        for a, want_v, name in ((chm.GLOBAL_BASE + chm.G_HO_COUNT, cm.ho_count, "HO_COUNT"),
                                (chm.GLOBAL_BASE + chm.G_HO_FAIL, cm.ho_fail, "HO_FAIL"),
                                (JQ_GLB + jm.GLB_HO_OK, self.jq["ok"], "JQ_HO_OK"),
                                (JQ_GLB + jm.GLB_HO_FAIL, self.jq["fail"], "JQ_HO_FAIL")):
            v = await self.rd(a)
            if v != want_v:
                self.error(f"{scen} offset {k}: {name} = {v}, expected {want_v}")
