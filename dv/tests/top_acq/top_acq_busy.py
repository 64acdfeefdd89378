"""Top level, acquisition throughput and busy fraction of a compute-bound job: RF port 0 at
81.84 Msps, front end decimating by 4 to 20.46 Msps on band 0, two satellites of GPS C/A
codes at a short-code chip rate of about 10.23 Mcps (a programmable test rate: one band sample
per decimated sample at SPC 2, so the dwell needs few samples) with Doppler and noise. The
whole dwell is first written into the sample buffer; then one search job (one code over all
sections, every phase of the main configuration or a 128-phase window around the satellite in
the smallest, one Doppler pass of 64 blocks, no verification, no map dump) is written into the
job queue's descriptor ring through AXI4-Lite. Its 8-beat result record in ring 1
(cocotbext-axi memory) is compared bit for bit with the models (the engine model on the band
samples of the front-end model, the record layout of the job queue model; CYC_JOB is the only
field taken from the design, checked to lie between CYC_BUSY and a bound). The model's best
peak must be at the satellite's cell phase and Doppler bin. ACQ_CYC_BUSY / ACQ_CYC_JOB must
equal the record's.
Measurements (line TOP_ACQ_MEAS): the partial correlations per busy cycle (BLOCKS x S x N x N
sample-by-chip products over CYC_BUSY, with CYC_BUSY = BLOCKS x N checked against the model)
and the busy fraction CYC_BUSY / CYC_JOB, checked against 2,048 and 90% in the main
configuration (the requirements' acquisition targets)."""

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import bin_of, ca_job, fw_of, near_phase
from acg_env.top_acq_env import (TopAcqTestBase, cell_phase, desc_words, rec_bytes, res_dict,
                                 rq_for_band)
from acg_model import acq as am
from acg_model import codes
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64  # the job's first band sample
DECIM = 4  # 20.46 Msps band
CODE_STEP = (1 << 31) - (1 << 20)  # chips per band sample x 2^32: DS = 2^32 - 2^21 at SPC 2
BLOCKS = 64  # COH x NONCOH
COH = 16
DSTEP = {"main": 5000.0, "small": 10000.0}
PCB_MIN = 2048  # partial correlations per busy cycle (main configuration)
BUSY_MIN = 0.90  # busy fraction of a job whose samples are buffered (main configuration)


def fast_ca(prn, fs, **kw):
    """A GPS C/A code at the job's chip rate (CODE_STEP chips per band sample): the short-code
    test signal of this module."""
    comp = sg.Component(codes.chip_to_level(codes.gps_ca(prn)), 1.0, None, None, 20)
    return sg.Satellite(f"CA{prn}-fast", [comp], chip_rate=fs * CODE_STEP / 2 ** 32,
                        carrier_hz=sg.F_L1, **kw)


@pyuvm.test()
class TopAcqBusy(TopAcqTestBase):
    SEED = 6711
    WATCHDOG_CYCLES = 400000

    async def body(self):
        am.self_check()
        jm.self_check()
        cfg = self.cfg
        name = self.cfg_name
        main = name == "main"
        S, N, B = cfg["acq_sections"], cfg["acq_taps"], cfg["acq_bins"]
        P = cfg["fe_taps_per_phase"]
        port = stim.make_port(name, cfg, 0, DECIM, seed=5)
        fs = port.fs
        dstep = DSTEP[name]
        sats = [fast_ca(7, fs, code_phase=300.25, doppler_hz=dstep, cn0_dbhz=62.0),
                fast_ca(12, fs, code_phase=800.6, doppler_hz=-dstep, cn0_dbhz=56.0)]
        ds = CODE_STEP << 1
        n_dec = BLOCKS * N
        n_band = START + int(n_dec * 2 ** 32 / ds) + 256
        sig, si, sq = stim.rf_stream(port, sats, n_band, cfg, seed=23)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        job = ca_job(7, fs, job_id=0x61, log2_spc=1, group=S.bit_length() - 1, dop_centre=0,
                     dop_step=fw_of(dstep, fs), coh=COH, noncoh=BLOCKS // COH, dop_passes=1,
                     det_thr=3 * 256, conf_thr=0, verify_en=0, map_dump=0, start_sidx=START,
                     phase_start=0, phase_count=2046)
        job.code_step = CODE_STEP
        want = cell_phase(sats[0], port, P, START, job)
        if S * N < 2046:
            # a window of S N phases with the satellite 40 phases in
            job.phase_start = int(want - 40) % job.lc()
            job.phase_count = S * N
            want = cell_phase(sats[0], port, P, START, job)
        job.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], job, START, n_dec)
        job.check_fields()
        if band.end() < START + n_dec + 8:
            self.error(f"model: {band.end()} band samples, the job needs {START + n_dec}")
        wbin = round(bin_of(sats[0].doppler_hz, fs, job, B))
        r = am.AcqModel(cfg).run_job(job, band)
        top = r.search_best
        if r.status != am.ST_DETECTED or top is None or top.bin != wbin or \
                not near_phase(top.phase, want, job.lc()):
            self.error(f"model: status {r.status}, best {top}; the satellite is at cell phase "
                       f"{want:.2f}, bin {wbin}")
        if r.blocks != BLOCKS:
            self.error(f"model: {r.blocks} blocks, the job is {BLOCKS}")
        # program ring 1 and the front end, buffer the whole dwell, then submit the job
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, P)
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        await self.cycles("clk_core", 400)
        self.check_sent(0, sig)
        words = desc_words(job, prio=1)
        await self.submit(0, words)
        await self.wait_finished(1, 20 * BLOCKS * N + 40000)
        await self.wait_dma_idle(20000)
        st = await self.rd(jm.desc_addr(0, 15))
        exp_st = jm.DONE | r.status << 4
        if st & 0xF3 != exp_st:
            self.error(f"descriptor STATUS 0x{st:08x}, expected 0x{exp_st:02x}")
        recs, wr = await self.read_ring1()
        if len(recs) != 1 or wr != rec_bytes(cfg):
            self.error(f"ring 1: WR_IDX 0x{wr:x}, {len(recs)} records, 1 expected")
            return
        got = recs[0]
        cyc_busy = r.blocks * N
        cyc_job = jm.bits(got[7], 32, 32)
        if not cyc_busy <= cyc_job <= 2 * cyc_busy + 4000:
            self.error(f"CYC_JOB {cyc_job} outside [{cyc_busy}, {2 * cyc_busy + 4000}]")
        stall = await self.rd(am.ACQ_BASE + am.ACQ_SRCH_STALL)
        if jm.record_srch_stall(got) != min(stall, am.SRCH_STALL_MAX):
            self.error(f"record SRCH_STALL {jm.record_srch_stall(got)}, ACQ_SRCH_STALL {stall}")
        exp = jm.record(words, res_dict(r, cyc_busy, cyc_job, stall), None)
        bad = self.check_record("job 0x61", got, exp)
        busy = await self.rd(am.ACQ_BASE + am.ACQ_CYC_BUSY)
        cjob = await self.rd(am.ACQ_BASE + am.ACQ_CYC_JOB)
        cwait = await self.rd(am.ACQ_BASE + am.ACQ_CYC_WAIT)
        got_busy = jm.bits(got[7], 0, 32)
        blocks = jm.bits(got[7], 64, 32)
        if (busy, cjob) != (got_busy, cyc_job):
            self.error(f"ACQ_CYC_BUSY {busy} / ACQ_CYC_JOB {cjob} differ from the record's "
                       f"{got_busy} / {cyc_job}")
        if cwait:
            self.error(f"ACQ_CYC_WAIT {cwait}: the job waited for samples (not compute-bound)")
        frac = got_busy / cyc_job if cyc_job else 0.0
        pcb = blocks * S * N * N / got_busy if got_busy else 0.0
        self.logger.info(
            f"TOP_ACQ_MEAS {name}: compute-bound job, samples buffered, GPS C/A code at "
            f"{sats[0].chip_rate / 1e6:.3f} Mcps on a {fs / 1e6:.2f} Msps band, SPC 2, "
            f"{job.phase_count} phases, {blocks} blocks of {N}: {pcb:.0f} partial correlations "
            f"per busy cycle, CYC_BUSY {got_busy} / CYC_JOB {cyc_job} = {100 * frac:.1f}% busy, "
            f"CYC_WAIT {cwait}; record {'bit-exact' if not bad else f'{bad} beats differ'}, best "
            f"phase {r.best.phase} bin {r.best.bin} ratio {r.best_ratio / 256:.1f}, SRCH_STALL "
            f"{stall}")
        if main:
            if pcb < PCB_MIN:
                self.error(f"{pcb:.0f} partial correlations per busy cycle, target {PCB_MIN}")
            if frac < BUSY_MIN:
                self.error(f"busy {100 * frac:.1f}%, target at least {100 * BUSY_MIN:.0f}%")
