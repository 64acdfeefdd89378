"""Correlation-map dump with ring-2 staging full: a GPS L1 C/A job with MAP_DUMP over two
Doppler passes and the verification dwell, its map beats taken by the DMA's ring-2 staging
(acg_dma_stage, as in the DMA) whose drain stops for STALL cycles from the first beat. Records
that find the staging full are dropped whole and counted. Checked: the job's result and every
map record on the engine's port bit-exact against the model (the engine never waits for the
dump); at least one record dropped; the records out of the staging are whole model records, in
order, and their count plus the staging's drop count is the number of records; the job's
status is the model's. Prints ACQ_MEAS with the job's busy fraction with the map dump (search
passes of 48 blocks; the dump of a pass takes S N / 4 records of 1 + B cycles)."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, bin_of, ca_job, cell_phase, fw_of, make_signal, physics, \
    rq_for
from acg_model import signal as sg

FS = 4.092e6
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
        exp = self.check(run, name="map dump, staging full")
        if exp is None or run.res is None:
            return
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
        self.logger.info(
            f"ACQ_MEAS {self.cfg_name}: map dump, GPS C/A SPC 2, {job.phase_count} phases, "
            f"2 Doppler passes and the verification of {job.coh * job.noncoh} blocks of {N}: "
            f"{total} records, {drops} dropped at the full staging, CYC_BUSY {busy}, CYC_JOB "
            f"{cjob}, busy {100 * frac:.1f}%")
