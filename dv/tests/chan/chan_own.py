"""Channel ownership: CLAIM, RELEASE (IDLE, FREE, RUN with the scheduler busy), FREE_MASK and
RUN_MASK, templates, handover to the lowest free channel (result, start event, first load
from the template and the request), a handover racing a host CLAIM of the lowest free
channel and a host RELEASE (register request offered -3 .. +3 cycles from the handover
request; whichever the arbiter takes first wins and the other sees its result, which the
model checks from the register answer cycle and the handover acceptance cycle; a host
command and a handover are never taken in one cycle; the printed outcomes give, per offset,
the winner and the cycles from the handover's acceptance to the register answer, -1 being
the handover served in the cycle after the host command), a RELEASE reaching the arbiter
while the handover's channel is in INIT (waits for INIT, then frees a fully initialized
channel), no free channel (ok = 0, HO_FAIL)."""

import pyuvm

from acg_env.chan_env import START_FIELDS, ChanTestBase, RegOp
from acg_model import chan as cm
from chan_common import wait_init

HO_FIELDS = START_FIELDS


@pyuvm.test()
class ChanOwn(ChanTestBase):
    SEED = 7102
    WATCHDOG_CYCLES = 200000

    async def masks(self, what):
        m = self.model
        for j in range((self.nch + 31) // 32):
            free = sum(1 << (c - 32 * j) for c in range(32 * j, min(self.nch, 32 * j + 32))
                       if m.ch[c].st == cm.FREE)
            run = sum(1 << (c - 32 * j) for c in range(32 * j, min(self.nch, 32 * j + 32))
                      if m.ch[c].st == cm.RUN)
            op = await self.reg(cm.GLOBAL_BASE + cm.G_FREE_MASK + 4 * j)
            if op.rdata != free:
                self.error(f"{what}: FREE_MASK{j} 0x{op.rdata:08x}, expected 0x{free:08x}")
            op = await self.reg(cm.GLOBAL_BASE + cm.G_RUN_MASK + 4 * j)
            if op.rdata != run:
                self.error(f"{what}: RUN_MASK{j} 0x{op.rdata:08x}, expected 0x{run:08x}")
        run_o = int(self.dut.run_o.value)
        exp = sum(1 << c for c in range(self.nch) if m.ch[c].st == cm.RUN)
        if run_o != exp:
            self.error(f"{what}: run_o 0x{run_o:x}, expected 0x{exp:x}")

    async def free_all(self, keep=()):
        """Release every channel not in keep (RUN ones stop through STOPPING: the scheduler
        reports idle)."""
        m = self.model
        for x in range(self.nch):
            if x not in keep and m.ch[x].st in (cm.IDLE, cm.RUN, cm.OVERRUN):
                await self.cmd(x, cm.CMD_RELEASE)
        await self.wait_cycles(10)
        for x in range(self.nch):
            m.stop_done(x)

    async def host_vs_ho(self, bit, target, offset, job):
        """Host command 'bit' on channel target, answered about 'offset' cycles after the
        handover is offered. Returns (answer cycle - acceptance cycle, handover result)."""
        tgt = self.cycle + 10
        res = {}

        def ans(op):
            res["exp"] = self.model.cmd(target, bit)
        op = RegOp(addr=self.win(target, cm.R_CMD), write=True, data=bit, on_answer=ans,
                   not_before=tgt + offset)
        self.reg_q.append(op)
        t, hres, _ = await self.handover(self.ho_req(job), at=tgt)
        await op.done.wait()
        if op.err != res["exp"]:
            self.error(f"host 0x{bit:x} on {target} racing a handover: err {op.err}, "
                       f"expected {res['exp']}")
        await self.wait_cycles(30)  # INIT
        return op.answer - t, hres

    async def body(self):
        self.start_loop()
        rng = self.rng
        m = self.model
        await wait_init(self)
        await self.masks("after reset")
        # ----- claim, claim again, release, release a free channel
        c = int(rng.integers(0, self.nch))
        await self.cmd(c, cm.CMD_CLAIM)
        await self.check_status(c, "claimed")
        await self.cmd(c, cm.CMD_CLAIM)  # refused
        await self.cmd(c, cm.CMD_RELEASE)
        await self.cmd(c, cm.CMD_RELEASE)  # FREE: no effect, no error
        await self.check_status(c, "released")
        # ----- templates
        for t in range(m.tpl):
            regs = self.valid_cfg(eps=int(rng.integers(100, 5000)))
            for off, v in regs.items():
                await self.reg(cm.GLOBAL_BASE + cm.G_TEMPLATE + 0x100 * t + off, True, v)
                m.templates[t] = cm.bank_write(m.templates[t], off, v)
        # ----- claim a few low channels, handover takes the lowest free one
        held = sorted(set(int(x) for x in rng.integers(0, min(self.nch, 6), 3)))
        for h in held:
            await self.cmd(h, cm.CMD_CLAIM)
        await self.masks("claimed")
        n_ev = len(self.events)
        t, (ok, hc, gen), rsp = await self.handover(self.ho_req(1))
        if not ok:
            self.error("handover refused with free channels")
        await self.wait_cycles(30)
        evs = [(cy, e) for cy, e in self.events[n_ev:] if e["chan"] == hc]
        if not evs or evs[0][0] - t > 28:
            self.error(f"handover: no start event of chan {hc} within 28 cycles")
        ld = self.load(0, hc, HO_FIELDS)
        await self.wait_until(lambda: ld.last_cycle >= 0, what="first load after handover")
        await self.masks("after handover")
        await self.check_status(hc, "handed over")
        # ----- handover racing a host CLAIM of the lowest free channel
        job = 2
        outcomes = {}
        for offset in range(-3, 4):
            await self.free_all(keep=held)
            f0 = m.lowest_free()
            delta, (ok, hc2, _) = await self.host_vs_ho(cm.CMD_CLAIM, f0, offset, job)
            job += 1
            outcomes[offset] = ("host" if hc2 != f0 else "handover", delta)
            if delta == 0:
                self.error("a host command and a handover were taken in the same cycle")
            if delta == -1:
                self.hit("cp_handover_vs_claim")
        print(f"CHAN_OWN cfg={self.cfg_name} claim_vs_handover={outcomes}")
        # ----- handover racing a host RELEASE of an IDLE channel below the lowest free
        outcomes = {}
        for offset in range(-3, 4):
            await self.free_all(keep=held)
            low = [x for x in range(self.nch) if m.ch[x].st == cm.IDLE and
                   m.ch[x].owner == cm.OWN_HOST]
            f0 = m.lowest_free()
            if not low or f0 is None or low[0] > f0:
                r = f0
                await self.cmd(r, cm.CMD_CLAIM)
            else:
                r = low[0]
            delta, (ok, hc2, _) = await self.host_vs_ho(cm.CMD_RELEASE, r, offset, job)
            job += 1
            outcomes[offset] = ("released channel taken" if hc2 == r else "other channel",
                                delta)
            if abs(delta) <= 1:
                self.hit("cp_handover_vs_release")
        print(f"CHAN_OWN cfg={self.cfg_name} release_vs_handover={outcomes}")
        await self.masks("after the races")
        # ----- RELEASE of the handover's channel while it is in INIT
        await self.free_all(keep=held)
        t, (ok, hc3, gen3), _ = await self.handover(self.ho_req(job))
        job += 1
        res = {}

        def ans(op):
            res["exp"] = m.cmd(hc3, cm.CMD_RELEASE)
        op = RegOp(addr=self.win(hc3, cm.R_CMD), write=True, data=cm.CMD_RELEASE,
                   on_answer=ans)
        self.idle_mask &= ~(1 << hc3)  # the scheduler holds the new channel busy
        self.reg_q.append(op)
        await op.done.wait()
        evs = [cy for cy, e in self.events if e["chan"] == hc3 and cy >= t]
        if not evs or op.answer < evs[0]:
            self.error(f"RELEASE during INIT answered at {op.answer}, before INIT ended "
                       f"({evs})")
        await self.check_status(hc3, "released during INIT: STOPPING")
        self.hit("cp_release_running")
        self.idle_mask |= 1 << hc3
        await self.wait_cycles(10)
        m.stop_done(hc3)
        await self.check_status(hc3, "released: FREE")
        # ----- no free channel
        for x in range(self.nch):
            if m.ch[x].st == cm.FREE:
                await self.cmd(x, cm.CMD_CLAIM)
        fail0 = (await self.reg(cm.GLOBAL_BASE + cm.G_HO_FAIL)).rdata
        t, (ok, _, _), rsp = await self.handover(self.ho_req(job))
        if ok or rsp is None or rsp["ok"]:
            self.error(f"handover with no free channel: {rsp}")
        self.hit("cp_handover_no_free")
        fail1 = (await self.reg(cm.GLOBAL_BASE + cm.G_HO_FAIL)).rdata
        if (fail1 - fail0) & 0xFFFF_FFFF != 1:
            self.error(f"HO_FAIL +{fail1 - fail0}, expected +1")
        cnt = (await self.reg(cm.GLOBAL_BASE + cm.G_HO_COUNT)).rdata
        if cnt != m.ho_count:
            self.error(f"HO_COUNT {cnt}, expected {m.ho_count}")
        await self.masks("all owned")
        print(f"CHAN_OWN cfg={self.cfg_name} cover={sorted(self.cover.items())}")
