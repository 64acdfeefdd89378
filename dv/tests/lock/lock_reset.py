"""Reset under traffic: channels at the maximum request rate, with locks, C/N0, false locks,
bit synchronization searches holding contexts and secondary synchronizations in progress, get
an asynchronous reset in the middle of a cycle with requests in flight. Checked: no response
and no lock_evt_o pulse of a request from before the reset (the environment drops their
expectations and fails on any response it did not expect), pess_lock_o all 0, every register
at its reset value (CHG_MASK0..3, BS_BUSY and every channel's CH_LOCK, CH_CN0, CH_FL, CH_FLCNT
read 0); then every channel starts again with FIRST and runs bit-exact against a reset
model, including the search contexts (all free after the reset)."""

import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, Stream
from acg_model import lock as lm


@pyuvm.test()
class LockReset(LockTestBase):
    SEED = 6313

    def streams_for(self, chans, n, gen0):
        out = []
        for k, ch in enumerate(chans):
            g = ls.RandGen(self, ch, (gen0 + ch) % 16, n, allow_bs=k < self.BS_CTX)
            g.style = "signal"
            g.amp, g.cn0 = 3e5, 45.0
            if k < self.BS_CTX:
                # a long search that holds its context at the reset
                g.en.update(bs_en=1, cn0_en=0, sym_en=0)
                g.p.update(bs_epochs=20, bs_win=100)
            out.append(self.add_stream(Stream(ch, g.make, n)))
        return out

    async def body(self):
        self.start_loop()
        rng = self.rng
        if self.NCH > 8:
            chans = sorted(int(x) for x in rng.choice(self.NCH, 40, replace=False))
        else:
            chans = list(range(self.NCH))
        self.streams_for(chans, 200, 1)
        await self.cycles(7000 + int(rng.integers(0, 8)))
        inflight = len(self.expect)
        busy = self.model.busy()
        flags = sum(self.model.ch[c].opt for c in chans)
        if not inflight or not busy or not flags:
            self.error(f"test: reset without traffic in flight ({inflight} responses due, "
                       f"contexts 0x{busy:x}, {flags} channels locked)")
        await self.reset_under_traffic(cycles=5)
        self.cov("reset_under_traffic")
        await self.cycles(2 * 96)
        pl = int(self.dut.pess_lock_o.value)
        if pl:
            self.error(f"pess_lock_o 0x{pl:x} after reset")
        await self.check_global_regs()
        await self.check_chan_regs(range(self.NCH))
        # restart every channel with FIRST
        self.streams = []
        self.streams_for(chans, 60, 5)
        await self.finish()
        if self.rsp_count == 0:
            self.error("test: no responses after the reset")
