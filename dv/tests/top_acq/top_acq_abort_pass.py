"""Top level, a host abort that reaches the acquisition engine in the cycle after its datapath
accepts the job's first pass, the cycle in which the input reader receives that pass's start
(acquisition chapter, Control: an abort during a job aborts the datapath and the search and
gives STATUS 5; every wait ends by an event that always comes or by an abort). Three GPS L1
C/A satellites on RF port 0, decimated by 20 to band 0, buffered before the jobs; ring 1. A
reference job (no abort; record bit-exact against the models) gives the core cycles from the
engine's job acceptance to the datapath's first pass acceptance (probed handshakes of
acg_acq). Then the same job is submitted and JQ_ABORT names its entry a few bus cycles after
the submit; the delay is corrected from the probed cycles of each trial, and each trial starts
PRE bus cycles later than the one before (the register bridge crosses into the core clock in
steps of two cycles at a given phase of the two clocks), until the engine's abort lands one
cycle after the pass acceptance (at most TRIALS trials; at least one must).
Every trial: one record of 8 + ceil(S / 2) beats, STATUS 5, JOB_ID, START_SIDX the
descriptor's START, only CYC_JOB beside them non-zero (no sample read: BLOCKS and CYC_BUSY 0),
and no sample-buffer read command of the engine from the abort on. Then the same job again,
whose record must be bit-exact against the models (the reader idle and its port free; the
reader's assertion fires if a pass starts while a dropped one is read)."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import ca_job, fw_of
from acg_env.top_acq_env import TopAcqTestBase, desc_words, rec_bytes, res_dict, rq_for_band
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64  # the jobs' first band sample
COH = {"main": 2, "small": 4}
DSTEP = {"main": 1000.0, "small": 2000.0}
TRIALS = 24
PRE = 7  # bus cycles added before each trial's submit (steps the bus-to-core clock phase)
ABORT_LIMIT = 200  # core cycles from the engine's abort to the record's first beat


@pyuvm.test()
class TopAcqAbortPass(TopAcqTestBase):
    SEED = 6761
    WATCHDOG_CYCLES = 300000

    async def probe(self):
        """Per core cycle: the engine's job and pass acceptances, its datapath abort, its
        sample-buffer read commands (accepted) and the record beats of the job queue."""
        acq = self.dut.u_top.u_acq
        run = self.dut.u_top.u_jobq.u_run
        cyc = 0
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            cyc += 1
            self.cyc = cyc
            if int(acq.job_valid_i.value) and int(acq.job_ready_o.value):
                self.job_acc.append(cyc)
            if int(acq.pass_valid.value) and int(acq.pass_ready.value):
                self.pass_acc.append(cyc)
            if int(acq.dp_abort.value):
                self.dp_aborts.append(cyc)
            if int(acq.sb_cmd_valid_o.value) and int(acq.sb_cmd_ready_i.value):
                self.rd_cmds.append(cyc)
            rec = run.rec_o.value
            if int(rec) >> (len(rec) - 1):  # acg_rec_beat_t: valid is the top bit
                self.rec_cycles.append(cyc)

    async def body(self):
        am.self_check()
        jm.self_check()
        cfg = self.cfg
        name = self.cfg_name
        S, N = cfg["acq_sections"], cfg["acq_taps"]
        self.cyc = 0
        self.job_acc, self.pass_acc, self.dp_aborts = [], [], []
        self.rd_cmds, self.rec_cycles = [], []
        cocotb.start_soon(self.probe())
        port = stim.make_port(name, cfg, 0, 20, seed=3)
        fs = port.fs
        sats = [sg.gps_l1ca(7, code_phase=300.25, doppler_hz=2000.0, cn0_dbhz=59.0),
                sg.gps_l1ca(12, code_phase=800.6, doppler_hz=-2000.0, cn0_dbhz=57.0),
                sg.gps_l1ca(21, code_phase=123.6, doppler_hz=1000.0, cn0_dbhz=50.0)]
        mp = COH[name] * N
        n_band = START + 4 * mp + 64
        sig, si, sq = stim.rf_stream(port, sats, n_band, cfg, seed=19)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        self.depth = jm.jq_depth(cfg["num_chan"])
        self.n_rec = 0

        def job(jid):
            j = ca_job(7, fs, job_id=jid, log2_spc=0, group=S.bit_length() - 1,
                       dop_centre=0, dop_step=fw_of(DSTEP[name], fs), coh=COH[name],
                       noncoh=1, dop_passes=1, det_thr=3 * 256, conf_thr=0, verify_en=0,
                       map_dump=0, start_sidx=START, phase_start=0, phase_count=min(S * N, 1023))
            j.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], j, START, 4 * mp)
            j.check_fields()
            return j

        exp_res = am.AcqModel(cfg).run_job(job(0x50), band)
        if exp_res.status not in (am.ST_NONE, am.ST_DETECTED):
            self.error(f"model: status {exp_res.status} for the search-only job")
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, cfg["fe_taps_per_phase"])
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        await self.cycles("clk_core", 400)
        self.check_sent(0, sig)
        # reference: job acceptance to first pass acceptance
        j0 = await self.run_exact(job(0x50), exp_res, "reference")
        acc = [c for c in self.pass_acc if c > j0]
        if j0 is None or not acc:
            self.error("reference: the engine took no job or accepted no pass")
            return
        delta = acc[0] - j0
        self.logger.info(f"first pass accepted {delta} core cycles after the engine's job "
                         f"acceptance")
        delay = 0
        hit = None
        for t in range(TRIALS):
            jid = 0x60 + t
            jb = job(jid)
            words = desc_words(jb)
            entry = self.n_rec % self.depth
            n_job, n_ab, n_cmd = len(self.job_acc), len(self.dp_aborts), len(self.rd_cmds)
            await self.cycles("clk_bus", PRE * t)
            await self.submit(entry, words)
            await self.cycles("clk_bus", delay)
            await self.wr(jm.GLB_BASE + jm.GLB_ABORT, 1 | entry << 8)
            where = f"trial {t} (abort {delay} bus cycles after the submit)"
            got = await self.next_record(where)
            if got is None:
                return
            self.check_aborted(got, jb, where)
            jacc = self.job_acc[n_job:]
            ab = self.dp_aborts[n_ab:]
            if jacc and ab:
                late = [c for c in self.rd_cmds[n_cmd:] if c >= ab[0]]
                if late:
                    self.error(f"{where}: {len(late)} engine read commands at or after the "
                               f"abort (core cycle {ab[0]}): {late}")
                want = jacc[0] + delta + 1
                recs = [c for c in self.rec_cycles if c >= ab[0]]
                if not recs or recs[0] - ab[0] > ABORT_LIMIT:
                    self.error(f"{where}: record {recs[0] - ab[0] if recs else None} cycles "
                               f"after the engine's abort (limit {ABORT_LIMIT})")
                self.logger.info(f"{where}: engine abort {ab[0] - jacc[0]} cycles after its "
                                 f"job acceptance ({delta + 1} wanted), CYC_JOB "
                                 f"{jm.bits(got[7], 32, 32)}")
                if ab[0] == want:
                    hit = (t, jm.bits(got[7], 32, 32))
                    break
                delay = max(0, delay + want - ab[0])
            else:
                # the abort took the job in the queue, before the engine had it
                self.logger.info(f"{where}: aborted before the engine took the job")
                delay += 4
        if hit is None:
            self.error(f"no trial placed the engine's abort one cycle after the pass "
                       f"acceptance in {TRIALS} trials")
        # the same job again: exact
        await self.run_exact(job(0x5F), exp_res, "after the abort")
        at = f"in trial {hit[0]}, CYC_JOB {hit[1]}" if hit else "not reached"
        self.logger.info(f"TOP_ACQ_MEAS {name}: first pass {delta} core cycles after the job; "
                         f"abort at the reader's start {at}")

    async def next_record(self, where, limit=40000):
        """Wait for the next record in ring 1 and return it (None and an error if none)."""
        want = self.n_rec + 1
        await self.wait_finished(want, limit)
        await self.wait_dma_idle(20000)
        recs, wr = await self.read_ring1()
        if len(recs) != want or wr != want * rec_bytes(self.cfg):
            self.error(f"{where}: ring 1 WR_IDX 0x{wr:x}, {len(recs)} records, {want} expected")
            return None
        self.n_rec = want
        return recs[-1]

    async def run_exact(self, jb, exp_res, where):
        """Submit a job, check its record bit-exact; returns the engine's acceptance cycle."""
        entry = self.n_rec % self.depth
        words = desc_words(jb)
        n_job = len(self.job_acc)
        await self.submit(entry, words)
        got = await self.next_record(where)
        if got is None:
            return None
        N = self.cfg["acq_taps"]
        cyc_busy = exp_res.blocks * N
        cyc_job = jm.bits(got[7], 32, 32)
        if not cyc_busy <= cyc_job <= 4 * cyc_busy + 4000:
            self.error(f"{where}: CYC_JOB {cyc_job} outside [{cyc_busy}, {4 * cyc_busy + 4000}]")
        exp = jm.record(words, res_dict(exp_res, cyc_busy, cyc_job, jm.record_srch_stall(got)),
                        None)
        bad = self.check_record(where, got, exp)
        st = await self.rd(jm.desc_addr(entry, 15))
        if st & 0xF3 != (jm.DONE | exp_res.status << 4):
            self.error(f"{where}: descriptor STATUS 0x{st:08x}")
        self.logger.info(f"{where}: record {'bit-exact' if not bad else f'{bad} beats differ'}")
        acc = self.job_acc[n_job:]
        return acc[0] if acc else None

    def check_aborted(self, got, job, where):
        """STATUS 5 by the engine (formats chapter, result record): STATUS, JOB_ID, START_SIDX
        the descriptor's START, CYC_JOB; CYC_BUSY and BLOCKS 0 (no pass computed), every other
        field 0; the descriptor DONE with STATUS 5 is checked by the caller's next read."""
        nb = am.res_beats(self.cfg["acq_sections"])
        if len(got) != nb:
            self.error(f"{where}: record of {len(got)} beats, {nb} expected")
            return
        want0 = (am.RES_TYPE | (nb - 1) << 8 | job.job_id << 16 | jm.ST_ABORT << 24
                 | (job.start_sidx & jm.MASK48) << 48)
        if got[0] != want0:
            self.error(f"{where}: beat 0 0x{got[0]:032x}, expected 0x{want0:032x}")
        for b in list(range(1, 7)) + list(range(8, nb)):
            if got[b]:
                self.error(f"{where}: beat {b} 0x{got[b]:032x}, 0 expected with STATUS 5")
        busy, blocks, cp = (jm.bits(got[7], 0, 32), jm.bits(got[7], 64, 32),
                            jm.bits(got[7], 96, 32))
        if busy or blocks or cp:
            self.error(f"{where}: beat 7 0x{got[7]:032x}: CYC_BUSY {busy}, BLOCKS {blocks}, "
                       f"HO_CP_FRAC {cp}")
