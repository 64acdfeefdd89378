"""Propagate requests of the power controller (power chapter, duty-cycled tracking idle, step
4): running channels parked at an epoch boundary (a closing write-back of a chosen state,
then the loop engine's NCO write-back) are advanced across gaps of G epochs, from one epoch
to 65,535, with code steps near EPOCH_CHIPS / EPOCH_SAMPLES plus a code Doppler that leaves
|d| below CODE_LEN, one channel with |d| above CODE_LEN (error: nothing written, no event)
and one request for a channel that is not running (dropped). Expected values come from the
formulas of the power chapter, computed here in Python: CAR_PHASE, CP_FRAC, CP_IDX,
SEC_IDX, EP_CHIP and NEXT_SIDX through the host state registers, the CHEV_PROP event
(start, band, epoch samples, generation) and, through one context load per channel, the
whole state including INIT_PENDING and RESUME = !FIRST. Requests are offered back to back;
the cycles from the first acceptance to the last event are printed (line CHAN_PROP)."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.chan_env import ChanTestBase
from acg_model import chan as cm
from acg_model import lane as lm
from chan_common import wait_init

M32 = (1 << 32) - 1


def propagate(st, cfg, g):
    """The power chapter's propagation formulas on field dicts; None when |d| >= CODE_LEN."""
    eps, ec, ln = cfg["epoch_samples"], cfg["epoch_chips"], cfg["code_len"]
    sl = cfg["sec_len"] or 128
    n = g * eps
    out = dict(st)
    out["car_phase"] = (st["car_phase"] + n * st["car_fw"]) & M32
    a = (st["cp_frac"] + n * st["code_step"]) % (1 << 64)
    c = a >> 32
    out["cp_frac"] = a & M32
    d = (c - g * ec) & M32
    if d >= 1 << 31:
        d -= 1 << 32
    if abs(d) >= ln:
        return None
    i = st["cp_idx"] + d
    wrap = -1 if i < 0 else (1 if i >= ln else 0)
    out["cp_idx"] = i - wrap * ln
    out["sec_idx"] = (st["sec_idx"] + wrap) % sl
    e = st["ep_chip"] + d
    out["ep_chip"] = e + ec if e < 0 else (e - ec if e >= ec else e)
    out["next_sidx"] = (st["next_sidx"] + n) % (1 << 48)
    out["init_pending"] = 1
    out["resume"] = 1 - st["first"]
    return out


@pyuvm.test()
class ChanProp(ChanTestBase):
    SEED = 7301
    WATCHDOG_CYCLES = 200000

    async def drive_props(self, reqs, log):
        """Offer the requests back to back (valid held until accepted)."""
        d = self.dut
        k = 0
        while True:
            await RisingEdge(d.clk_i)
            if k < len(reqs):
                d.prop_valid_i.value = 1
                d.prop_chan_i.value = reqs[k][0]
                d.prop_epochs_i.value = reqs[k][1]
            else:
                d.prop_valid_i.value = 0
            await ReadOnly()
            if int(d.prop_err_o.value):
                log["err"].append(self.cycle)
            log["busy"].append(int(d.prop_busy_o.value))
            if k < len(reqs) and int(d.prop_ready_o.value):
                log["acc"].append(self.cycle)
                k += 1
            if k == len(reqs) and not int(d.prop_busy_o.value) and log.get("end") is None:
                log["end"] = self.cycle
                return

    async def body(self):
        self.start_loop()
        rng = self.rng
        await wait_init(self)
        nch = self.nch
        chans = [int(x) for x in rng.choice(nch, size=min(6, nch - 1), replace=False)]
        idle_c = [c for c in range(nch) if c not in chans][0]
        gaps = [1, 3, 20, 255, 1000, 65535]
        plan = {}
        for k, c in enumerate(chans):
            ln = int(rng.choice([63, 255, 1023, 2046]))
            ec = ln * int(rng.integers(1, 5))
            eps = int(ec * rng.uniform(1.5, 8.0))
            sl = int(rng.integers(0, 128))
            regs = self.valid_cfg(eps=eps)
            regs[0x040] = (regs[0x040] & ~(0x7F << 14)) | (sl << 14)
            regs[0x044] = ln
            regs[0x048] = ec
            await self.start_channel(c, regs, sidx=int(rng.integers(0, 1 << 47)))
            g = gaps[k % len(gaps)]
            n = g * eps
            # Code Doppler: the gap leaves d chips off the grid; one channel beyond CODE_LEN.
            bad = (k == 2)
            d_t = (1.5 * ln if rng.random() < 0.5 else -1.5 * ln) if bad else \
                float(rng.uniform(-0.45, 0.45) * ln)
            step = int(round((g * ec + d_t) * (1 << 32) / n))
            step = min(max(step, 1), M32)
            vals = {name: int(rng.integers(0, 1 << min(w, 62))) for name, w in lm.STATE_LAYOUT
                    if not name.startswith("rsvd") and w <= 62}
            vals.update(acc=0, acc_sat=0, gen=self.model.ch[c].gen, ep_start=1,
                        init_pending=0, first=int(rng.integers(0, 2)), cfg_err=0, resume=0,
                        code_step=step, cp_idx=int(rng.integers(0, ln)),
                        sec_idx=int(rng.integers(0, sl or 128)),
                        ep_chip=0 if k % 2 == 0 else int(rng.integers(0, ec)),
                        next_sidx=int(rng.integers(0, 1 << 48)))
            ld = self.load(0, c)
            await self.wait_until(lambda: ld.last_cycle >= 0, what=f"load of chan {c}")
            wb = self.write_back(0, c, lm._pack(lm.STATE_LAYOUT, vals), closed=1)
            await wb.done.wait()
            self.nco(c, int(rng.integers(0, 1 << 32)), int(rng.integers(1, 1 << 32)))
            await self.wait_cycles(3)
            cfg = dict(epoch_samples=eps, epoch_chips=ec, code_len=ln, sec_len=sl)
            exp = propagate({k2: vals[k2] for k2 in vals}, cfg, g)
            plan[c] = dict(g=g, cfg=cfg, vals=vals, exp=exp, band=regs[0x040] & 3)
        # A channel that is claimed but not running: its request is dropped.
        await self.cmd(idle_c, cm.CMD_CLAIM)
        reqs = [(c, plan[c]["g"]) for c in chans]
        reqs.insert(2, (idle_c, 7))
        n_ev = len(self.events)
        log = dict(acc=[], err=[], busy=[])
        drv = cocotb.start_soon(self.drive_props(reqs, log))
        await self.wait_until(lambda: log.get("end") is not None, limit=4000,
                              what="propagation")
        drv.kill()
        self.dut.prop_valid_i.value = 0
        evs = [(t, e) for t, e in self.events[n_ev:]]
        # ----- events and error pulses
        n_bad = sum(1 for c in chans if plan[c]["exp"] is None)
        if len(log["err"]) != n_bad:
            self.error(f"{len(log['err'])} error pulses, expected {n_bad}")
        for c in chans + [idle_c]:
            got = [e for _, e in evs if e["chan"] == c]
            p = plan.get(c)
            if p is None or p["exp"] is None:
                if got:
                    self.error(f"chan {c}: event {got} for a dropped request")
                continue
            exp = dict(valid=1, kind=3, chan=c, gen=self.model.ch[c].gen, band=p["band"],
                       start=p["exp"]["next_sidx"], epoch_samples=p["cfg"]["epoch_samples"])
            if got != [exp]:
                self.error(f"chan {c}: events {got}, expected [{exp}]")
        # ----- host state registers, then the model's state for the load check
        for c in chans:
            p = plan[c]
            e = p["exp"] if p["exp"] is not None else p["vals"]
            await self.rwin(c, cm.R_NEXT_SIDX_LO, e["next_sidx"] & M32, what="NEXT_SIDX_LO")
            await self.rwin(c, cm.R_NEXT_SIDX_HI, e["next_sidx"] >> 32, what="NEXT_SIDX_HI")
            await self.rwin(c, cm.R_CP_FRAC, e["cp_frac"], what="CP_FRAC")
            await self.rwin(c, cm.R_CP_POS, e["cp_idx"] | (e["sec_idx"] << 14), what="CP_POS")
            await self.rwin(c, cm.R_EP_CHIP, e["ep_chip"], what="EP_CHIP")
            await self.rwin(c, cm.R_CAR_PHASE, e["car_phase"], what="CAR_PHASE")
            await self.rwin(c, cm.R_CAR_FW, e["car_fw"], what="CAR_FW")
            await self.rwin(c, cm.R_CODE_STEP, e["code_step"], what="CODE_STEP")
            if p["exp"] is not None:
                self.model.ch[c].state = lm._pack(lm.STATE_LAYOUT, p["exp"])
        for c in chans:
            ld = self.load(0, c)
            await self.wait_until(lambda: ld.last_cycle >= 0, what=f"load of chan {c}")
        self.hit("cp_prop_resume" if any(plan[c]["vals"]["first"] == 0 for c in chans)
                 else "cp_prop_first")
        span = log["end"] - log["acc"][0]
        self.logger.info(f"CHAN_PROP cfg={self.cfg_name}: {len(reqs)} requests "
                         f"({len(chans) - n_bad} propagated, {n_bad} error, 1 dropped) in "
                         f"{span} cycles from the first acceptance to idle, "
                         f"{span / len(reqs):.1f} cycles per request")
