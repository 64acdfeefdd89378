"""Top level, reset under traffic while the duty-cycled idle has the lanes parked.

Two channels track short-code satellites with the duty cycle on (R = 4, G = 6 epochs). After
the first park (the channels' EPOCH_CNT unchanged for more than two epoch lengths, inside the
idle gap) every reset input is asserted with the stream stopped. Checked after the release
(power chapter, register map):
- PWR_CTRL 0 (duty cycle off), QCH_STATUS 0x0000_0018, the channels FREE, ring 0 OFF, no
  interrupt status;
- a new run with the duty cycle programmed again (R = 4, G = 2): the RESUME epochs of the
  reference channel are R apart, at least three, and every record of both channels is
  bit-exact against dv/acg_model/top.py with the gaps of dv/acg_model/pwr.py (nothing of
  the interrupted idle is left: no propagation of the old gap, no stale park).
Prints TOP_PWR_MEAS: EPOCH_CNT at the reset, RESUME epochs after it."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import TopPwrTestBase, gaps_from_resume
from acg_model import pwr as pwrm
from acg_model import top as tm

CHANS = [3, 0]
R = 4
G_FIRST = 6
G = 2
N_EPOCHS = 36


@pyuvm.test()
class TopPwrResetDuty(TopPwrTestBase):
    SEED = 7901
    RING_B = tm.RingSetup(base=0x0_6200_0000, size_log2=16, burst_len=8, burst_tmo=0,
                          irq_count=1, irq_tmo=0)

    async def wait_parked(self, limit=200):
        """Poll until EPOCH_CNT of every channel stays unchanged over 3,000 bus cycles (more
        than two epoch lengths): the lanes are parked in the idle gap."""
        last = None
        for _ in range(limit):
            v = await self.epoch_cnts()
            if v == last and min(v.values()) >= R:
                return v
            last = v
            for _ in range(3000):
                await RisingEdge(self.dut.clk_bus)
        self.error(f"never parked (EPOCH_CNT {last})")
        return last

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        run = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS, seed=95, cn0=66.0,
                              doppler=(-600.0, 2300.0))

        async def duty_first():
            await self.duty_cycle(1, R, G_FIRST)

        await self.start_short_run(run, before_enable=duty_first)
        at_reset = await self.wait_parked()
        await self.reset_under_traffic()
        await self.check_after_reset(CHANS)
        run2 = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS, seed=97, cn0=66.0,
                               doppler=(-600.0, 2300.0))

        async def duty_again():
            await self.duty_cycle(1, R, G)

        await self.start_short_run(run2, ring=self.RING_B, before_enable=duty_again)
        await self.drain_driver(40)
        await self.settle()
        await self.duty_cycle(0)
        got, wr = await self.read_ring0()
        res = ps.resume_epochs(got)
        ref = res.get(CHANS[0], [])
        if len(ref) < 3 or any(b - a != R for a, b in zip(ref, ref[1:])):
            self.error(f"after the reset: reference channel RESUME epochs {ref}, at least "
                       f"three, {R} apart expected")
        gaps = gaps_from_resume(got, G)
        gaps[CHANS[0]] = pwrm.duty_gaps(R, R, G, 10 * N_EPOCHS)
        exp = run2.expected(self.hw, gaps=gaps)
        want = R * len(ref) + 1
        nxt = self.check_records(exp, got, {c: min(want, len(v)) for c, v in exp.items()})
        self.check_resume_flags(got, gaps)
        for s in run2.setups:
            await self.check_chan_counts(s.chan, nxt[s.chan], exp[s.chan])
        await self.check_commit_counts(len(got))
        self.check_sent(0, run2.sig)
        self.logger.info(f"TOP_PWR_MEAS reset_duty {self.cfg_name}: reset with EPOCH_CNT "
                         f"{at_reset} (parked); after it RESUME epochs {res}, {len(got)} "
                         f"records bit-exact (WR_IDX 0x{wr:x})")
