"""Top level, Q-Channel quiesce during an acquisition job: denied with QCH_ABORT = 0, accepted
with the job aborted with QCH_ABORT = 1, and a normal job after the exit.

One GPS L1 C/A satellite (PRN 7) on RF port 0, decimated by 20 to 4.092 Msps; the stream is in
the buffer before the jobs start. Search jobs (one code over all sections, a 256-phase window
around the satellite, one Doppler pass, two non-coherent sums so that a job lasts long enough
to be caught running) go through the descriptor ring; their records go to ring 1.
Checked against the power chapter, the job queue and acquisition chapters and the models:
1. QCH_CTRL.ABORT = 0, job 0x51 RUNNING (descriptor STATUS state 2), QREQn low: the device
   denies (QDENY high, QACCEPTn never low), QCH_DENY_COUNT = 1, DENY_CAUSE = 1 (JOB); QREQn
   high returns to Q_RUN;
   the job runs to its end as if no request had come: its ring-1 record bit-exact against the
   engine and job-queue models (CYC_JOB taken from the record and bounded, as in the
   top-level acquisition test);
2. QCH_CTRL.ABORT = 1, job 0x52 RUNNING, QREQn low: the device accepts; the job ended with
   STATUS 5 (descriptor STATUS DONE with status 5; its ring-1 record has STATUS 5, its JOB_ID
   and START_SIDX, CYC_BUSY = BLOCKS x N and every other field 0) and the record is in memory
   before QACCEPTn falls (ring-1 WR_IDX); QREQn high returns to Q_RUN;
3. job 0x53 after the exit: bit-exact record (the aborted job left no state behind).
Prints TOP_PWR_MEAS: deny and accept latencies in bus cycles."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env import top_trk_stim as stim
from acg_env.top_acq_env import RING1, desc_words, rec_bytes
from acg_env.top_pwr_env import (DENY_JOB, QCH_CTRL, QCH_CTRL_ABORT, QCH_DENY_COUNT,
                                 QCH_STATUS, TopPwrAcqTestBase, deny_cause)
from acg_env.top_trk_env import R_WR_IDX
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64
COH = {"main": 2, "small": 4}
NONCOH = 2
DSTEP = {"main": 1000.0, "small": 2000.0}
PRN = 7


@pyuvm.test()
class TopPwrQchJob(TopPwrAcqTestBase):
    SEED = 7401

    async def body(self):
        am.self_check()
        cfg = self.cfg
        N = cfg["acq_taps"]
        port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        sat = sg.gps_l1ca(PRN, code_phase=300.25, doppler_hz=2000.0, cn0_dbhz=57.0)
        mp = COH[self.cfg_name] * N
        n_band = START + 4 * mp * NONCOH + 64
        sig, si, sq = stim.rf_stream(port, [sat], n_band, cfg, seed=29)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        jobs = {jid: self.make_job(jid, port, sat, si, sq, PRN, START, COH[self.cfg_name], NONCOH,
                                   DSTEP[self.cfg_name]) for jid in (0x51, 0x52, 0x53)}
        model = am.AcqModel(cfg)
        res = {jid: model.run_job(j, band) for jid, j in jobs.items()}
        if res[0x51].status != am.ST_DETECTED:
            self.error(f"model: job status {res[0x51].status}, the satellite is not detected")
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, cfg["fe_taps_per_phase"])
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        for _ in range(400):
            await RisingEdge(self.dut.clk_core)
        words = {jid: desc_words(j) for jid, j in jobs.items()}
        limit = 40 * COH[self.cfg_name] * NONCOH * N * 4 + 40000
        meas = []
        # 1. deny
        await self.wr(QCH_CTRL, 0)
        await self.submit(0, words[0x51])
        if await self.wait_running(0):
            ans, n = await self.quiesce(limit=20000)
            if ans != "deny":
                self.error(f"job running, QCH_ABORT = 0: answer {ans} ({n} bus cycles), deny "
                           f"expected")
            meas.append(f"deny after {n}")
            st = await self.rd(jm.desc_addr(0, 15))
            if st & 3 != jm.RUNNING:
                self.error(f"the job ended (STATUS 0x{st:08x}) before the denial was seen: the "
                           f"case was not tested")
            await self.exit_quiesce()
            if any(v == 0 for _, v in self.qmon.events["qacceptn"]):
                self.error("QACCEPTn fell during a denied request")
            cnt = await self.rd(QCH_DENY_COUNT)
            st = await self.rd(QCH_STATUS)
            if cnt != 1 or deny_cause(st) != DENY_JOB:
                self.error(f"QCH_DENY_COUNT {cnt}, QCH_STATUS 0x{st:08x} after one denial "
                           f"(DENY_CAUSE {DENY_JOB} expected)")
        await self.wait_finished(1, limit)
        await self.wait_dma_idle(20000)
        # 2. abort
        await self.wr(QCH_CTRL, QCH_CTRL_ABORT)
        await self.submit(1, words[0x52])
        if await self.wait_running(1):
            ans, n = await self.quiesce(limit=40000)
            if ans != "accept":
                self.error(f"job running, QCH_ABORT = 1: answer {ans} ({n} bus cycles), accept "
                           f"expected")
            meas.append(f"abort and accept after {n}")
            wr1 = await self.rd(RING1 + R_WR_IDX)
            if wr1 != 2 * rec_bytes(self.cfg):
                self.error(f"stopped: ring-1 WR_IDX 0x{wr1:x}, both records expected")
            st = await self.rd(jm.desc_addr(1, 15))
            if st & 0xF3 != jm.DONE | jm.ST_ABORT << 4:
                self.error(f"aborted job: descriptor STATUS 0x{st:08x}, DONE with status 5 "
                           f"expected")
            await self.exit_quiesce()
        await self.wait_finished(2, limit)
        await self.wr(QCH_CTRL, 0)
        # 3. a normal job after the exit
        await self.submit(2, words[0x53])
        await self.wait_finished(3, limit)
        await self.wait_dma_idle(20000)
        recs, wr = await self.read_ring1()
        if len(recs) != 3:
            self.error(f"ring 1: {len(recs)} records (WR_IDX 0x{wr:x}), 3 expected")
        for got in recs:
            jid = jm.bits(got[0], 16, 8)
            if jid not in jobs:
                self.error(f"ring 1: record of JOB_ID 0x{jid:02x}")
                continue
            if jid == 0x52:
                self.check_aborted(got, jobs[jid])
            else:
                self.check_normal(f"job 0x{jid:02x}", got, words[jid], res[jid])
        self.logger.info(f"TOP_PWR_MEAS qch_job {self.cfg_name}: "
                         + "; ".join(meas) + " bus cycles after QREQn low")
