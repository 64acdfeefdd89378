"""Correlation-map dump off the job's busy path, with ring-2 staging full: a GPS L1 C/A job
with MAP_DUMP over two Doppler passes and the verification dwell, its map beats taken by the
DMA's ring-2 staging (acg_dma_stage, as in the DMA) whose drain stops for STALL cycles from the
first beat, then at once a second job without MAP_DUMP while the first job's last dump still
runs. Records that find the staging full are dropped whole and counted. Checked: both jobs'
results and every map record on the engine's port bit-exact against the model (the engine
never waits for the dump); in the main configuration (split pass buffers) the first job's last
map record leaves after its result and after the second job was accepted; ACQ_MAP_DONE then counts the two pass dumps with the first job's
JOB_ID and last search pass; at least one record dropped; the records out of the staging are
whole model records, in order, and their count plus the staging's drop count is the number of
records; the jobs' status is the model's. Prints ACQ_MEAS with both jobs' busy fractions
(search passes of 48 blocks; the dump of a pass takes S N / 4 records of 1 + B cycles), checked
against 90% in the main configuration."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, bin_of, ca_job, cell_phase, fw_of, make_signal, physics, \
    rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6
BUSY_MIN = 0.90  # busy target of a job whose samples are buffered (main configuration)
STALL = {"main": 3000, "small": 120}  # staging drain stopped, cycles from the first map beat


def split_records(beats):
    recs, cur = [], []
    for data, last in beats:
        cur.append(data)
        if last:
            recs.append(cur)
            cur = []
    return recs, cur


@pyuvm.test()
class AcqMapFull(AcqTestBase):
    SEED = 7712

    async def run_test(self):
        hw = self.hw
        S, N, B = self.S, self.N, self.B
        main = S > 2
        dstep = 2000.0 if main else 8000.0
        sat = sg.gps_l1ca(9, code_phase=410.5, doppler_hz=(B + 1) * dstep, cn0_dbhz=56.0)
        other = sg.gps_l1ca(14, code_phase=90.0, doppler_hz=-2500.0, cn0_dbhz=48.0)
        job = ca_job(9, FS, job_id=0x71, log2_spc=1, group=S.bit_length() - 1,
                     dop_step=fw_of(dstep, FS), coh=16, noncoh=3, dop_passes=2,
                     det_thr=3 * 256, conf_thr=640, verify_en=1, map_dump=1, start_sidx=64)
        if main:
            job.phase_start, job.phase_count = 0, 2046
        else:
            job.phase_start, job.phase_count = 700, 128
        job.rq_shift = rq_for(hw, job)
        if not main:
            ph = cell_phase(sat, FS, job.start_sidx, job)
            job.phase_start = (job.phase_start + int(ph) - 40) % job.lc()
        samples = 2 * 2 * job.coh * job.noncoh * N + 1024
        i, q = make_signal(hw, [sat, other], (samples + 7) // 8 * 8, FS, seed=77)
        self.queue_samples(0, i, q)
        await self.wait_written()
        self.st_stall = STALL[self.cfg_name]
        self.st_stall_armed = True
        run = await self.run_job(job, wait_map=False)
        if run.res is None:
            self.error("map dump job: no result")
            return
        # the next job starts while the first job's last dump runs
        job2 = ca_job(9, FS, job_id=0x72, log2_spc=1, group=job.group, dop_step=job.dop_step,
                      coh=job.coh, noncoh=job.noncoh, dop_passes=2, det_thr=3 * 256,
                      conf_thr=0, verify_en=0, map_dump=0, start_sidx=job.start_sidx)
        job2.phase_start, job2.phase_count, job2.rq_shift = \
            job.phase_start, job.phase_count, job.rq_shift
        run2 = await self.run_job(job2)
        if not await self.wait_dump(run):
            self.error(f"map dump: {len(run.map_records())} records within the time limit, "
                       f"expected {self.dump_records(job)}")
        exp = self.check(run, name="map dump, staging full")
        exp2 = self.check(run2, name="job after the map-dump job")
        if exp is None or exp2 is None or run2.res is None:
            return
        # With split pass buffers (main) the last pass's dump runs beside the verification
        # pass and after the result; with shared banks the verification pass waits for it.
        if run.map_last_cycle is None:
            self.error("map dump: no map beat")
        elif main and run.map_last_cycle <= run.result_cycle:
            self.error(f"map dump: last map beat in cycle {run.map_last_cycle}, not after the "
                       f"result in cycle {run.result_cycle} (the last dump is on the busy path)")
        elif main and run2.accept_cycle >= run.map_last_cycle:
            self.error(f"map dump: the next job was accepted in cycle {run2.accept_cycle}, "
                       f"after the last map beat in cycle {run.map_last_cycle}")
        await self.cycles(4)
        md = await self.rd(am.ACQ_BASE + am.ACQ_MAP_DONE)
        want_md = (job.dop_passes << 0) | (job.job_id << 16) | ((job.dop_passes - 1) << 24)
        if md != want_md:
            self.error(f"ACQ_MAP_DONE 0x{md:08x}, expected 0x{want_md:08x} (two pass dumps, "
                       f"JOB_ID 0x{job.job_id:02x}, last pass {job.dop_passes - 1})")
        st = await self.rd(am.ACQ_BASE + am.ACQ_STATUS)
        if st & am.ACQ_STATUS_MAP:
            self.error(f"ACQ_STATUS 0x{st:08x}: MAP set after the last dump")
        case = JobCase("map dump, staging full", job,
                       want_bin=round(bin_of(sat.doppler_hz, FS, job, B, d=1)), want_status=2)
        for e in physics(exp, case):
            self.error(e)
        # drain what is left in the staging
        for _ in range(2000):
            await self.cycles(1)
            if int(self.dut.st_valid_o.value) == 0 and self.st_stall_end is not None and \
                    self.cycle > self.st_stall_end + 8:
                break
        await self.cycles(8)
        recs, partial = split_records(self.st_beats)
        drops = int(self.dut.st_drops_o.value)
        total = len(exp.map_records)
        if partial:
            self.error(f"staging output ends inside a record ({len(partial)} beats)")
        if drops == 0:
            self.error("no record dropped: the staging never filled (the test misses its case)")
        if len(recs) + drops != total:
            self.error(f"{len(recs)} records out of the staging and {drops} dropped, the job "
                       f"sent {total}")
        k = 0
        for r in recs:
            while k < total and exp.map_records[k] != r:
                k += 1
            if k == total:
                self.error(f"staging record 0x{r[0]:032x} is not the next model record")
                break
            k += 1
        self.cov("cp_acq_map_dump_full")
        busy, cjob = run.res["cyc_busy"], run.res["cyc_job"]
        frac = busy / cjob if cjob else 0.0
        busy2, cjob2 = run2.res["cyc_busy"], run2.res["cyc_job"]
        frac2 = busy2 / cjob2 if cjob2 else 0.0
        self.logger.info(
            f"ACQ_MEAS {self.cfg_name}: map dump, GPS C/A SPC 2, {job.phase_count} phases, "
            f"2 Doppler passes and the verification of {job.coh * job.noncoh} blocks of {N}: "
            f"{total} records, {drops} dropped at the full staging, CYC_BUSY {busy}, CYC_JOB "
            f"{cjob}, busy {100 * frac:.1f}%; last map beat {run.map_last_cycle - run.result_cycle}"
            f" cycles after the result; next job (2 passes, no dump) CYC_BUSY {busy2}, CYC_JOB "
            f"{cjob2}, busy {100 * frac2:.1f}%")
        if main:
            for name, f in (("map-dump job", frac), ("next job", frac2)):
                if f < BUSY_MIN:
                    self.error(f"{name}: busy {100 * f:.1f}% below the "
                               f"{100 * BUSY_MIN:.0f}% target")
