"""Top level, duty-cycled tracking idle: two channels track short-code satellites (32-chip memory
codes at 10.23 Mchip/s, one code period per epoch, 64 band samples at 20.46 Msps) while the
core power controller runs R = 6 epochs of the reference channel followed by G = 3 epochs of
idle (PWR_CTRL written before the port is enabled), for several periods.

Checked against the power chapter and dv/acg_model (top.py with the gaps of pwr.py):
- every epoch record in ring 0, of both channels, bit-exact against the model with an idle gap
  of N = G x EPOCH_SAMPLES band samples before each RESUME epoch: the propagated carrier
  phase, code phase, EP_CHIP and NEXT_SIDX, the loop engine's no-update RESUME epoch (NCO
  words unchanged, previous prompt invalid) and the lock unit's report without update;
- RESUME is set on exactly the first epoch after each gap; the reference channel's first
  RESUME epoch is epoch R (EN set before the stream) and the next ones are one period (R
  epochs) apart, at least three (the reference channel's records are checked against the
  schedule, the other channel's against the gaps where it parked; either may miss its last
  RESUME record at the end of the stream); PWR_PERIODS counts the periods and PWR_GAP reads G; the
  other channel has the same number of gaps, each within one epoch of the reference
  channel's;
- the model keeps the carrier locked across the gaps (a stimulus that does not test tracking
  across the gap fails);
- the channels' EPOCH_CNT, the engine's REC_CNT and ring 0 agree, no drop, no error event.
Prints TOP_PWR_MEAS: periods seen, lane busy fraction over the run."""

import pyuvm

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import TopPwrTestBase, gaps_from_resume
from acg_model import pwr as pwrm

CHANS = [1, 5]
R = 6
G = 3
N_EPOCHS = {"main": 44, "small": 52}


@pyuvm.test()
class TopPwrDuty(TopPwrTestBase):
    SEED = 7101

    async def body(self):
        pwrm.self_check()
        self.require_tracking()
        cfg = self.cfg
        run = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS[self.cfg_name], seed=31,
                              doppler=(1500.0, -900.0), cn0=66.0)

        async def duty_on():
            await self.duty_cycle(1, R, G)

        await self.start_short_run(run, before_enable=duty_on)
        await self.drain_driver(40)
        await self.settle()
        await self.duty_cycle(0)
        got, wr = await self.read_ring0()
        if not got:
            self.error("no record in ring 0")
        res = ps.resume_epochs(got)
        ref = res.get(CHANS[0], [])
        if len(ref) < 3:
            self.error(f"reference channel {CHANS[0]}: RESUME epochs {ref}, at least three "
                       f"periods expected")
        if ref and ref[0] != R:
            self.error(f"reference channel: first RESUME epoch {ref[0]}, {R} expected (R "
                       f"closes counted from EN, set before the stream)")
        for a, b in zip(ref, ref[1:]):
            if b - a != R:
                self.error(f"reference channel: RESUME epochs {ref} not {R} epochs apart")
                break
        periods = await self.rd(pwrm.PWR_BASE + pwrm.PWR_PERIODS)
        gap = await self.rd(pwrm.PWR_BASE + pwrm.PWR_GAP)
        if periods < len(ref) or periods > len(ref) + 1 or gap != G:
            self.error(f"PWR_PERIODS {periods} for {len(ref)} RESUME epochs, PWR_GAP {gap} "
                       f"({G} expected)")
        other = res.get(CHANS[1], [])
        # the stream may end in the last idle gap or in the partial epoch after it, so either
        # channel may miss its last RESUME record
        if len(other) - len(ref) not in (-1, 0, 1) or any(abs(a - b) > 1
                                                         for a, b in zip(ref, other)):
            self.error(f"channel {CHANS[1]}: RESUME epochs {other}, the reference's {ref}")
        # reference channel: the gaps of the schedule (R closes from EN, then from each
        # release); the other channel: the gaps where it parked (its RESUME records)
        gaps = gaps_from_resume(got, G)
        gaps[CHANS[0]] = pwrm.duty_gaps(R, R, G, 10 * N_EPOCHS[self.cfg_name])
        exp = run.expected(self.hw, gaps=gaps)
        want = R * len(ref) + 1
        nxt = self.check_records(exp, got, {c: min(want, len(v)) for c, v in exp.items()})
        self.check_resume_flags(got, gaps)
        for k, s in enumerate(run.setups):
            ok, e = ps.lock_held(exp[s.chan], 8)
            if not ok:
                self.error(f"model: channel {s.chan} |E_P| {e} (tracking lost across the "
                           f"gaps)")
            await self.check_chan_counts(s.chan, nxt[s.chan], exp[s.chan])
        await self.check_commit_counts(len(got))
        m = await self.measure(f"duty {self.cfg_name}")
        self.logger.info(f"TOP_PWR_MEAS duty {self.cfg_name}: R {R} G {G}, RESUME epochs "
                         f"{res}, {len(got)} records bit-exact (WR_IDX 0x{wr:x}), lane busy "
                         f"{[b / m['cycles'] if m['cycles'] else 0 for b in m['busy']]}")
        self.check_sent(0, run.sig)
