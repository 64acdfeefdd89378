"""Throughput: a GPS L1 C/A job whose samples are already buffered (compute-bound), SPC 2,
every bin of the bank, one window of all code phases, one long pass without verification or
map dump (a 20 ms-equivalent dwell shortened to the blocks given below to keep the run short).
Prints ACQ_MEAS: the partial correlations per busy cycle (S x N, the sections' products while
they are busy), CYC_BUSY, CYC_JOB, CYC_WAIT, the busy fraction CYC_BUSY / CYC_JOB and the
average partial correlations per job cycle. The main configuration's target is a busy fraction
of at least 90% (a failing figure fails the test); the smallest configuration's figure is
printed only. The result is also checked bit-exact against the model."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, place, rq_for
from acg_model import signal as sg

FS = 4.092e6
BUSY_TARGET = 0.90
DWELL = {"main": (16, 4), "small": (16, 4)}  # COH, NONCOH


class AcqMeasBase(AcqTestBase):
    """The measurement; a subclass sets the dwell (DWELL) and the text that names it."""

    DWELL = DWELL
    DWELL_TEXT = " instead of 20 ms"

    async def run_test(self):
        hw = self.hw
        S, N, B = self.S, self.N, self.B
        main = S > 2
        COH, NONCOH = self.DWELL["main" if main else "small"]
        dstep = 1000.0 if main else 4000.0
        job = ca_job(31, FS, job_id=0xD1, log2_spc=1, group=S.bit_length() - 1,
                     phase_start=0, phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS),
                     coh=COH, noncoh=NONCOH, det_thr=3 * 256, start_sidx=0)
        job.rq_shift = rq_for(hw, job)
        sat = place(sg.gps_l1ca(31, doppler_hz=dstep, cn0_dbhz=52.0), FS, 0, job, 99.2)
        samples = 2 * COH * NONCOH * N + 64
        n = (samples + 7) // 8 * 8
        i, q = make_signal(hw, [sat], n, FS, seed=141)
        self.queue_samples(0, i, q)
        await self.wait_written()
        run = await self.run_job(job)
        exp = self.check(run, name="measurement")
        if exp is None or run.res is None:
            return
        for e in physics(exp, JobCase("measurement", job, want_status=1)):
            self.error(e)
        cwait = await self.check_cycle_regs(run, "measurement")
        r = run.res
        busy, cjob = r["cyc_busy"], r["cyc_job"]
        frac = busy / cjob if cjob else 0.0
        ms = samples / FS * 1e3
        self.logger.info(
            f"ACQ_MEAS {self.cfg_name}: GPS C/A SPC 2, {B} bins, {job.phase_count} phases in "
            f"one pass, COH {COH} x NONCOH {NONCOH} = {COH * NONCOH} blocks of {N} ({ms:.2f} ms "
            f"of 4.092 Msps data{self.DWELL_TEXT}), samples buffered: partial correlations per "
            f"busy cycle {S * N} (target 2048 in main), CYC_BUSY {busy}, CYC_JOB {cjob}, "
            f"CYC_WAIT {cwait}, busy {100 * frac:.1f}% (target >= 90% in main), average "
            f"{S * N * frac:.0f} partial correlations per job cycle")
        if cwait:
            self.error(f"measurement: CYC_WAIT {cwait} with every sample buffered")
        if main and frac < BUSY_TARGET:
            self.error(f"measurement: busy fraction {100 * frac:.1f}% below the target of "
                       f"{100 * BUSY_TARGET:.0f}%")
        if main and S * N != 2048:
            self.error(f"measurement: {S * N} partial correlations per busy cycle, target 2048")


@pyuvm.test()
class AcqMeas(AcqMeasBase):
    SEED = 8314
    WATCHDOG_CYCLES = 600000
