"""Correlation-map dump off the job's busy path, with ring-2 staging full. A GPS L1 C/A job
with MAP_DUMP over two Doppler passes and the verification dwell, its map beats taken by the
DMA's ring-2 staging (acg_dma_stage, as in the DMA) whose drain stops for STALL cycles from the
first beat; then the same search with MAP_DUMP and without verification, whose last pass's
dump runs after its result, and at once a short job without MAP_DUMP that is accepted while
that dump runs. Records that find the staging full are dropped whole and counted. Checked: the
three jobs' results and every map record on the engine's port bit-exact against the model (the
engine never waits for the dump); the second job's last map record leaves after its result
and after the third job was accepted; ACQ_MAP_DONE then counts the four pass dumps with the
second job's JOB_ID and last pass, ACQ_STATUS.MAP is 0; at least one record dropped; the
records out of the staging are whole model records, in order, and their count plus the
staging's drop count is the number of records; the first job's status is the model's and its
satellite's. Prints ACQ_MEAS with the two map-dump jobs' busy fractions (search passes of 48
blocks; the dump of a pass takes S N / 4 records of 1 + B cycles), checked against 90% in the
main configuration."""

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
        run = await self.run_job(job)
        if run.res is None:
            self.error("map dump job: no result")
            return
        # A second job with MAP_DUMP and without verification: its last pass's dump runs
        # after its result, and a third job (no dump) is accepted while it runs.
        job2 = ca_job(9, FS, job_id=0x72, log2_spc=1, group=job.group, dop_step=job.dop_step,
                      coh=job.coh, noncoh=job.noncoh, dop_passes=2, det_thr=3 * 256,
                      conf_thr=0, verify_en=0, map_dump=1, start_sidx=job.start_sidx)
        job2.phase_start, job2.phase_count, job2.rq_shift = \
            job.phase_start, job.phase_count, job.rq_shift
        job3 = ca_job(9, FS, job_id=0x73, log2_spc=1, group=job.group, dop_step=job.dop_step,
                      coh=job.coh, noncoh=1, dop_passes=1, det_thr=3 * 256, conf_thr=0,
                      verify_en=0, map_dump=0, start_sidx=job.start_sidx)
        job3.phase_start, job3.phase_count, job3.rq_shift = \
            job.phase_start, job.phase_count, job.rq_shift
        run2 = await self.run_job(job2, wait_map=False)
        if run2.res is None:
            self.error("second map dump job: no result")
            return
        run3 = await self.run_job(job3)
        if not await self.wait_dump(run2):
            self.error(f"map dump: {len(run2.map_records())} records of the second job within "
                       f"the time limit, expected {self.dump_records(job2)}")
        exp = self.check(run, name="map dump, staging full")
        exp2 = self.check(run2, name="map dump without verification")
        exp3 = self.check(run3, name="job during the last dump")
        if exp is None or exp2 is None or exp3 is None or run3.res is None:
            return
        if run2.map_last_cycle is None:
            self.error("second map dump job: no map beat")
        elif run2.map_last_cycle <= run2.result_cycle:
            self.error(f"map dump: last map beat in cycle {run2.map_last_cycle}, not after the "
                       f"result in cycle {run2.result_cycle} (the last dump is on the busy "
                       f"path)")
        elif run3.accept_cycle >= run2.map_last_cycle:
            self.error(f"map dump: the next job was accepted in cycle {run3.accept_cycle}, "
                       f"after the last map beat in cycle {run2.map_last_cycle}")
        await self.cycles(4)
        md = await self.rd(am.ACQ_BASE + am.ACQ_MAP_DONE)
        ndump = job.dop_passes + job2.dop_passes
        want_md = ndump | (job2.job_id << 16) | ((job2.dop_passes - 1) << 24)
        if md != want_md:
            self.error(f"ACQ_MAP_DONE 0x{md:08x}, expected 0x{want_md:08x} ({ndump} pass dumps, "
                       f"JOB_ID 0x{job2.job_id:02x}, last pass {job2.dop_passes - 1})")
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
        exp_recs = exp.map_records + exp2.map_records
        total = len(exp_recs)
        if partial:
            self.error(f"staging output ends inside a record ({len(partial)} beats)")
        if drops == 0:
            self.error("no record dropped: the staging never filled (the test misses its case)")
        if len(recs) + drops != total:
            self.error(f"{len(recs)} records out of the staging and {drops} dropped, the jobs "
                       f"sent {total}")
        k = 0
        for r in recs:
            while k < total and exp_recs[k] != r:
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
            f"passes of {job.coh * job.noncoh} blocks of {N}: {total} records, {drops} dropped "
            f"at the full staging; 2 Doppler passes and the verification: CYC_BUSY {busy}, "
            f"CYC_JOB {cjob}, busy {100 * frac:.1f}%; 2 Doppler passes without verification: "
            f"CYC_BUSY {busy2}, CYC_JOB {cjob2}, busy {100 * frac2:.1f}%, last map beat "
            f"{run2.map_last_cycle - run2.result_cycle} cycles after the result, next job "
            f"accepted {run3.accept_cycle - run2.result_cycle} cycles after the result")
        if main:
            for name, f in (("map dump with verification", frac),
                            ("map dump without verification", frac2)):
                if f < BUSY_MIN:
                    self.error(f"{name}: busy {100 * f:.1f}% below the "
                               f"{100 * BUSY_MIN:.0f}% target")
