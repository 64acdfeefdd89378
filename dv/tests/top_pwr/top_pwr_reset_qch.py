"""Top level, reset under traffic with a quiesce in progress.

Two channels track short-code satellites (ring 0). QREQn falls and, while the device is still
in Q_REQUEST (the open epochs not yet complete: QACCEPTn high, QDENY low, QCH_STATUS
Q_REQUEST with QUIESCE = 1), every reset input is asserted with QREQn driven high and the
stream stopped (the controller and the SoC reset together). Checked after the release
(register map, power chapter):
- QCH_STATUS 0x0000_0018 (Q_RUN), QACCEPTn high, QDENY low, PWR_CTRL 0, the channels FREE,
  ring 0 OFF, no interrupt status; the Q-Channel checker sees a legal exit from reset;
- a new run (new stream from band sample 0, ring 0 at another base) tracks with every record
  bit-exact against dv/acg_model/top.py and no RESUME (nothing of the interrupted quiesce is
  left: no gap, no parked state);
- a new quiesce request is accepted and its exit resumes tracking (the sequence re-armed).
Prints TOP_PWR_MEAS: accept latency after the reset."""

import pyuvm

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import QCH_QUIESCE, QCH_STATUS, Q_REQUEST, TopPwrTestBase
from acg_model import top as tm

CHANS = [1, 2]
N_EPOCHS = 30


@pyuvm.test()
class TopPwrResetQch(TopPwrTestBase):
    SEED = 7801
    RING_B = tm.RingSetup(base=0x0_6100_0000, size_log2=16, burst_len=8, burst_tmo=0,
                          irq_count=1, irq_tmo=0)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        run = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS, seed=91, cn0=66.0,
                              doppler=(800.0, -1700.0))
        await self.start_short_run(run)
        await self.wait_all_epochs(6)
        # request right after a boundary of the first channel: its open epoch has most of its
        # 1,300 bus cycles to go, so the sequence cannot complete before the reset
        c0 = run.setups[0].chan
        v0 = await self.rd(tm.chan_addr(c0, tm.CH_EPOCH_CNT))
        while await self.rd(tm.chan_addr(c0, tm.CH_EPOCH_CNT)) == v0:
            pass
        await self.set_qreqn(0)
        n = await self.wait_q(lambda a, dn: a == 0 or dn == 1, 40)
        st = await self.rd(QCH_STATUS)
        if n is not None or st & 7 != Q_REQUEST or not st & QCH_QUIESCE:
            self.error(f"quiesce not in progress before the reset: answer after {n} bus "
                       f"cycles, QCH_STATUS 0x{st:08x}")
        await self.reset_under_traffic()
        await self.check_after_reset(CHANS)
        # a new run after the reset
        run2 = ps.ShortCodeRun(self.cfg_name, cfg, CHANS, N_EPOCHS, seed=93, cn0=66.0,
                               doppler=(800.0, -1700.0))
        await self.start_short_run(run2, ring=self.RING_B)
        await self.wait_all_epochs(8)
        ans, n_acc = await self.quiesce(limit=100000)
        if ans != "accept":
            self.error(f"quiesce after the reset: answer {ans} after {n_acc} bus cycles")
        cnt0 = await self.epoch_cnts()
        w_acc = await self.widx()
        await self.exit_quiesce()
        w_ax = await self.widx()
        g = await self.quiesce_gap(w_acc, w_acc, w_ax, run2.eps) if ans == "accept" else 0
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        gaps = {c: {k: g} for c, k in cnt0.items()} if ans == "accept" else {}
        exp = run2.expected(self.hw, gaps=gaps)
        nxt = self.check_records(exp, got, {c: max(1, len(v) - 3) for c, v in exp.items()})
        self.check_resume_flags(got, gaps)
        for s in run2.setups:
            await self.check_chan_counts(s.chan, nxt[s.chan], exp[s.chan])
        await self.check_commit_counts(len(got))
        self.check_sent(0, run2.sig)
        self.logger.info(f"TOP_PWR_MEAS reset_qch {self.cfg_name}: after the reset {len(got)} "
                         f"records bit-exact (WR_IDX 0x{wr:x}); new quiesce accepted after "
                         f"{n_acc} bus cycles")
