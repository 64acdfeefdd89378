"""Top level, acquisition end to end: three GPS L1 C/A satellites with delay, Doppler, data
and noise on RF port 0 at 81.84 Msps, front end decimating by 20 to 4.092 Msps on band 0;
ring 1 and two search jobs (one per wanted PRN, GPS C/A from the dual LFSR, SPC 1, one code
over all sections, every code phase of the main configuration or a 256-phase window around
the satellite in the smallest, one Doppler pass, a 0.5 ms coherent dwell, no verification,
no map dump) written into the job queue's descriptor ring through AXI4-Lite once the samples
are in the buffer, with different PRIO. Each job's result record (8 + ceil(S / 2) beats) in ring 1
(cocotbext-axi memory) is compared bit for bit with the models: the engine model on the band
samples of the front-end model of the RF codes sent, and the record layout of the job queue
model. CYC_BUSY must be BLOCKS x N (acquisition chapter, cycle counters); CYC_JOB is measured
by the design and is the only record field taken from it (it is checked to lie between
CYC_BUSY and a bound). The model's best peak of each job must be at its satellite's cell
phase and Doppler bin (a stimulus that does not test what it should fails). Also checked: the
descriptors' STATUS words, JQ_SUBMITTED / JQ_FINISHED, ACQ_JOBS, ACQ_CYC_BUSY / ACQ_CYC_JOB
against the last record, ring-1 WR_IDX and no drop.
Measurements (line TOP_ACQ_MEAS): CYC_BUSY / CYC_JOB and the partial correlations per busy
cycle of each record."""

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import bin_of, ca_job, fw_of, near_phase
from acg_env.top_acq_env import (TopAcqTestBase, cell_phase, desc_words, rec_bytes, res_dict,
                                 rq_for_band)
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64  # the jobs' first band sample
COH = {"main": 2, "small": 4}  # blocks of N decimated samples: 256 samples = 0.25 ms at SPC 1
DSTEP = {"main": 1000.0, "small": 2000.0}
JOBS = [(7, 0x41, 1), (12, 0x42, 3)]  # (PRN, JOB_ID, PRIO)


@pyuvm.test()
class TopAcqPeaks(TopAcqTestBase):
    SEED = 6701
    WATCHDOG_CYCLES = 300000

    async def body(self):
        am.self_check()
        jm.self_check()
        cfg = self.cfg
        name = self.cfg_name
        S, N, B = cfg["acq_sections"], cfg["acq_taps"], cfg["acq_bins"]
        P = cfg["fe_taps_per_phase"]
        port = stim.make_port(name, cfg, 0, 20, seed=3)
        fs = port.fs
        sats = [sg.gps_l1ca(7, code_phase=300.25, doppler_hz=2000.0, cn0_dbhz=59.0),
                sg.gps_l1ca(12, code_phase=800.6, doppler_hz=-2000.0, cn0_dbhz=57.0),
                sg.gps_l1ca(21, code_phase=123.6, doppler_hz=1000.0, cn0_dbhz=50.0)]
        by_prn = {7: sats[0], 12: sats[1]}
        mp = COH[name] * N
        n_band = START + 4 * mp + 64
        sig, si, sq = stim.rf_stream(port, sats, n_band, cfg, seed=19)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        if band.end() < START + 4 * mp + 8:
            self.error(f"model: {band.end()} band samples, the jobs need {START + 4 * mp}")
        # jobs
        cases = []
        for e, (prn, jid, prio) in enumerate(JOBS):
            job = ca_job(prn, fs, job_id=jid, log2_spc=0, group=S.bit_length() - 1,
                         dop_centre=0, dop_step=fw_of(DSTEP[name], fs), coh=COH[name],
                         noncoh=1, dop_passes=1, det_thr=3 * 256, conf_thr=0, verify_en=0,
                         map_dump=0, start_sidx=START, phase_start=0, phase_count=1023)
            want = cell_phase(by_prn[prn], port, P, START, job)
            if S * N < 1023:
                # a 256-phase window with the satellite 100 phases in
                job.phase_start = int(want - 100) % 1023
                job.phase_count = 256
                want = cell_phase(by_prn[prn], port, P, START, job)
            job.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], job, START, 4 * mp)
            job.check_fields()
            wbin = round(bin_of(by_prn[prn].doppler_hz, fs, job, B))
            cases.append((e, prio, job, want, wbin))
        models = {}
        m = am.AcqModel(cfg)
        for e, prio, job, want, wbin in cases:
            r = m.run_job(job, band)
            models[job.job_id] = r
            top = r.search_best
            if r.status != am.ST_DETECTED or top is None or top.bin != wbin or \
                    not near_phase(top.phase, want, job.lc()):
                self.error(f"model, job 0x{job.job_id:02x}: status {r.status}, best {top}; the "
                           f"satellite is at cell phase {want:.2f}, bin {wbin}")
        # program: ring 1, front end, stream
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, P)
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        await self.cycles("clk_core", 400)
        self.check_sent(0, sig)
        words = {}
        for e, prio, job, _, _ in cases:
            words[job.job_id] = desc_words(job, prio=prio)
            await self.submit(e, words[job.job_id])
        limit = 40 * sum(job.coh * job.noncoh * N * -(-job.phase_count // (S * N))
                         for _, _, job, _, _ in cases) + 40000
        await self.wait_finished(len(cases), limit)
        await self.wait_dma_idle(20000)
        sub = await self.rd(jm.GLB_BASE + jm.GLB_SUBMITTED)
        fin = await self.rd(jm.GLB_BASE + jm.GLB_FINISHED)
        if sub != len(cases) or fin != len(cases):
            self.error(f"JQ_SUBMITTED {sub}, JQ_FINISHED {fin}, {len(cases)} expected")
        for e, _, job, _, _ in cases:
            st = await self.rd(jm.desc_addr(e, 15))
            exp_st = jm.DONE | models[job.job_id].status << 4
            if st & 0xF3 != exp_st:
                self.error(f"descriptor {e} STATUS 0x{st:08x}, expected 0x{exp_st:02x}")
        recs, wr = await self.read_ring1()
        if len(recs) != len(cases) or wr != len(cases) * rec_bytes(cfg):
            self.error(f"ring 1: WR_IDX 0x{wr:x}, {len(recs)} records, {len(cases)} expected")
        seen = set()
        meas = []
        for got in recs:
            jid = jm.bits(got[0], 16, 8)
            if jid not in models or jid in seen:
                self.error(f"ring 1: record with JOB_ID 0x{jid:02x} not expected "
                           f"(beat 0 0x{got[0]:032x})")
                continue
            seen.add(jid)
            r = models[jid]
            job = next(c[2] for c in cases if c[2].job_id == jid)
            cyc_busy = r.blocks * N
            cyc_job = jm.bits(got[7], 32, 32)
            # the job's passes, its search and the result take more than the busy cycles;
            # the bound is generous (four times the busy cycles plus a fixed allowance)
            if not cyc_busy <= cyc_job <= 4 * cyc_busy + 4000:
                self.error(f"job 0x{jid:02x}: CYC_JOB {cyc_job} outside [{cyc_busy}, "
                           f"{4 * cyc_busy + 4000}]")
            # SRCH_STALL depends on timing: the record's own field (the last job's is checked
            # against ACQ_SRCH_STALL below)
            exp = jm.record(words[jid], res_dict(r, cyc_busy, cyc_job,
                                                 jm.record_srch_stall(got)), None)
            bad = self.check_record(f"job 0x{jid:02x}", got, exp)
            got_busy = jm.bits(got[7], 0, 32)
            blocks = jm.bits(got[7], 64, 32)
            frac = got_busy / cyc_job if cyc_job else 0.0
            pcb = blocks * S * N * N / got_busy if got_busy else 0.0
            meas.append(f"job 0x{jid:02x} CYC_BUSY {got_busy} / CYC_JOB {cyc_job} = "
                        f"{100 * frac:.1f}%, BLOCKS {blocks}, {pcb:.0f} partial correlations "
                        f"per busy cycle")
            tp = r.search_best
            self.logger.info(
                f"job 0x{jid:02x} (PRN {next(p for p, j, _ in JOBS if j == jid)}): record "
                f"{'bit-exact' if not bad else f'{bad} beats differ'}; best phase {tp.phase} "
                f"bin {tp.bin} mag {tp.mag} noise {r.noise} ratio {r.best_ratio / 256:.1f}, "
                f"phases {job.phase_start} + {job.phase_count}, RQ_SHIFT {job.rq_shift}")
        if seen != set(models):
            self.error(f"ring 1: no record of jobs {sorted(set(models) - seen)}")
        # the engine's registers give the last job's counters: the last record in ring 1
        jobs = await self.rd(am.ACQ_BASE + 0x010)
        busy = await self.rd(am.ACQ_BASE + 0x014)
        cjob = await self.rd(am.ACQ_BASE + 0x018)
        cwait = await self.rd(am.ACQ_BASE + 0x01C)
        if jobs != len(cases):
            self.error(f"ACQ_JOBS {jobs}, {len(cases)} expected")
        if recs and (busy, cjob) != (jm.bits(recs[-1][7], 0, 32), jm.bits(recs[-1][7], 32, 32)):
            self.error(f"ACQ_CYC_BUSY {busy} / ACQ_CYC_JOB {cjob} differ from the last record's "
                       f"beat 7 0x{recs[-1][7]:032x}")
        stall = await self.rd(am.ACQ_BASE + am.ACQ_SRCH_STALL)
        if recs and jm.record_srch_stall(recs[-1]) != min(stall, am.SRCH_STALL_MAX):
            self.error(f"ACQ_SRCH_STALL {stall}, the last record's SRCH_STALL "
                       f"{jm.record_srch_stall(recs[-1])}")
        meas.append(f"last job CYC_WAIT {cwait}")
        self.logger.info(f"TOP_ACQ_MEAS {name}: " + "; ".join(meas)
                         + f" (S x N = {S * N} products per busy cycle, samples buffered)")
