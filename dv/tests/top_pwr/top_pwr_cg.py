"""Top level, unit clock-gate enables (CG_EN) under traffic.

RF port 0 (decimation 4, 20.46 Msps) carries a short-code satellite tracked by one channel
(ring 0) and a GPS L1 C/A satellite for one acquisition job (ring 1). The stream is sent in
two parts with a pause between them. Checked against the register map (CG_EN) and the power
chapter (clock gates, gated-unit register answers):
1. While the channel tracks, CG_EN.ACQ = 0 (the acquisition engine and job queue are idle):
   CG_EN reads back; an access to an acquisition and a job-queue register is answered by
   the gated-unit rule (GATED_RESP, within GATED_LIMIT bus cycles, no hang); tracking goes
   on (EPOCH_CNT grows);
2. CG_EN.ACQ = 1: the registers answer OKAY again and a search job submitted now runs to the
   end: its ring-1 record bit-exact against the acquisition models (ungating resumes work);
3. in the pause (no stream, every record written, the tracking units idle) CG_EN.SBUF,
   LANE0, LANE1 and TRK = 0: an access to a loop-engine register is answered by the rule;
   then every gate is opened again and the second part of the stream is sent;
- every epoch record in ring 0, across both parts and all gate changes, is bit-exact against
  dv/acg_model/top.py (one run over the whole stream: gating idle units changes no result),
  no RESUME, no drop, no error event.
Prints TOP_PWR_MEAS: answer latency of a gated unit's register."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_agents.rf_driver import RfBurst
from acg_env import top_pwr_stim as ps
from acg_env.top_acq_env import desc_words
from acg_env.top_pwr_env import (CG_ALL, CG_EN, CGB_ACQ, CGB_LANE0, CGB_LANE1, CGB_SBUF,
                                 CGB_TRK, GATED_LIMIT, GATED_RESP, TopPwrAcqTestBase)
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 2
PRN = 12
START = 64
N_EPOCHS = 70
SPLIT_EPOCH = 44  # the first part of the stream ends near this epoch


@pyuvm.test()
class TopPwrCg(TopPwrAcqTestBase):
    SEED = 7701
    RING1 = tm.RingSetup(base=0x1_7000_0000, size_log2=14, burst_len=8, burst_tmo=0,
                         irq_count=1, irq_tmo=0)

    async def gated_access(self, addr, what):
        """One read of a register of a gated unit: the answer (resp) and its latency in bus
        cycles, against the gated-unit rule."""
        t0 = self.qmon.cycle
        v, resp = await self.axil.read32(addr)
        n = self.qmon.cycle - t0
        if resp != GATED_RESP or n > GATED_LIMIT:
            self.error(f"{what} register 0x{addr:05x} with its clock gated: resp {resp} after "
                       f"{n} bus cycles, resp {GATED_RESP} within {GATED_LIMIT} expected")
        return n

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        ca = sg.gps_l1ca(PRN, code_phase=77.2, doppler_hz=1000.0, cn0_dbhz=58.0)
        run = ps.ShortCodeRun(self.cfg_name, cfg, [CHAN], N_EPOCHS, seed=81, cn0=66.0,
                              extra_sats=[ca])
        job = self.make_job(0x71, run.port, ca, run.si, run.sq, PRN, START, 1, 1, 2000.0)
        jres = am.AcqModel(cfg).run_job(job, am.BandSamples(run.si, run.sq, cfg["smp_bits"]))
        words = desc_words(job)
        exp = run.expected(self.hw)
        # the stream in two parts: split on a port sample of the first part's end
        split = (run.setups[0].next_sidx + SPLIT_EPOCH * run.eps) * run.port.static.decim
        sig = run.sig
        await self.start_ring1()
        await self.start_short_run(run, send=False)
        self.rf.drv.push(RfBurst("a", 0, sig.i_code[:split], sig.q_code[:split]))
        meas = []
        # 1. gate the idle acquisition path while tracking
        await self.wait_epoch_cnt(CHAN, 6)
        cnt0 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        await self.wr(CG_EN, CG_ALL & ~(1 << CGB_ACQ))
        v = await self.rd(CG_EN)
        if v != CG_ALL & ~(1 << CGB_ACQ):
            self.error(f"CG_EN reads 0x{v:08x}")
        meas.append(await self.gated_access(am.ACQ_BASE + 0x010, "acquisition"))
        meas.append(await self.gated_access(jm.GLB_BASE + jm.GLB_SUBMITTED, "job queue"))
        await self.wait_epoch_cnt(CHAN, cnt0 + 3)
        # 2. ungate, a job runs
        await self.wr(CG_EN, CG_ALL)
        jobs = await self.rd(am.ACQ_BASE + 0x010)
        if jobs != 0:
            self.error(f"ACQ_JOBS {jobs} before any job")
        await self.submit(0, words)
        await self.wait_finished(1, 200000)
        # 3. pause: gate the tracking units while idle
        await self.drain_driver(40)
        await self.settle()
        mask = (1 << CGB_SBUF) | (1 << CGB_LANE0) | (1 << CGB_LANE1) | (1 << CGB_TRK)
        await self.wr(CG_EN, CG_ALL & ~mask)
        meas.append(await self.gated_access(tm.TRK_GLB + trkm.GLB_REC_CNT, "loop engine"))
        for _ in range(2000):
            await RisingEdge(self.dut.clk_bus)
        await self.wr(CG_EN, CG_ALL)
        self.rf.drv.push(RfBurst("b", 0, sig.i_code[split:], sig.q_code[split:]))
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        nxt = self.check_records(exp, got, {CHAN: max(1, len(exp[CHAN]) - 3)})
        self.check_resume_flags(got, {})
        await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN])
        await self.check_commit_counts(len(got))
        recs1, _ = await self.read_ring1()
        if len(recs1) != 1:
            self.error(f"ring 1: {len(recs1)} records, 1 expected")
        else:
            self.check_normal("job 0x71", recs1[0], words, jres)
        if len(got) < SPLIT_EPOCH + 4:
            self.error(f"{len(got)} records: tracking did not resume after the pause")
        self.check_sent(0, sig)
        self.logger.info(f"TOP_PWR_MEAS cg {self.cfg_name}: gated-unit register answers after "
                         f"{meas} bus cycles; {len(got)} records bit-exact (WR_IDX 0x{wr:x}) "
                         f"across the gate changes")

