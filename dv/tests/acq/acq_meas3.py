"""Three-pass busy measurement: a GPS L1 C/A job of three Doppler passes, 1 ms coherent
intervals (COH x N = 2,048 decimated samples in main at 4.092 Msps and SPC 2, 1,024 in the
smallest configuration at 2.046 Msps and SPC 1) and four non-coherent intervals, every bin of
the bank, one window of the code phases, samples buffered before the job (compute-bound; the
distinct list's candidate queue and the pass turnarounds are inside the measured span). Prints
ACQ_MEAS with CYC_BUSY, CYC_JOB, CYC_WAIT, SRCH_STALL and the busy fraction CYC_BUSY / CYC_JOB;
the target is at least 90% and a figure below it fails the test (both configurations). The
result is checked bit-exact against the model."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, place, rq_for
from acg_model import signal as sg

BUSY_TARGET = 0.90
PASSES = 3
NONCOH = 4


@pyuvm.test()
class AcqMeas3(AcqTestBase):
    SEED = 8316
    WATCHDOG_CYCLES = 900000

    async def run_test(self):
        hw = self.hw
        S, N, B = self.S, self.N, self.B
        main = S > 2
        fs = 4.092e6 if main else 2.046e6
        l2 = 1 if main else 0
        coh = 2048 // N if main else 1024 // N  # 1 ms of decimated samples
        dstep = 500.0
        job = ca_job(17, fs, job_id=0xD3, log2_spc=l2, group=S.bit_length() - 1,
                     phase_start=0, phase_count=min(S * N, 1023 << l2),
                     dop_centre=fw_of(-B * dstep, fs), dop_step=fw_of(dstep, fs), coh=coh,
                     noncoh=NONCOH, dop_passes=PASSES, det_thr=3 * 256, start_sidx=0)
        job.rq_shift = rq_for(hw, job)
        sat = place(sg.gps_l1ca(17, doppler_hz=dstep, cn0_dbhz=48.0), fs, 0, job, 55.2)
        per_dec = 2 ** 32 / job.ds()
        samples = int(coh * NONCOH * N * per_dec) + 64
        n = (samples + 7) // 8 * 8
        if n > self.sbuf_samples:
            self.error(f"{n} samples do not fit the band buffer ({self.sbuf_samples})")
            return
        i, q = make_signal(hw, [sat], n, fs, seed=143)
        self.queue_samples(0, i, q)
        await self.wait_written()
        run = await self.run_job(job)
        exp = self.check(run, name="three-pass measurement")
        if exp is None or run.res is None:
            return
        for e in physics(exp, JobCase("three-pass measurement", job, want_status=1)):
            self.error(e)
        cwait = await self.check_cycle_regs(run, "three-pass measurement")
        r = run.res
        busy, cjob = r["cyc_busy"], r["cyc_job"]
        frac = busy / cjob if cjob else 0.0
        self.logger.info(
            f"ACQ_MEAS {self.cfg_name}: three Doppler passes, GPS C/A SPC {1 << l2} at "
            f"{fs / 1e6:.3f} Msps, {B} bins, {job.phase_count} phases, COH {coh} x N {N} (1 ms) "
            f"x NONCOH {NONCOH}, samples buffered: CYC_BUSY {busy}, CYC_JOB {cjob}, CYC_WAIT "
            f"{cwait}, SRCH_STALL {r['srch_stall']}, candidates {exp.candidates}, busy "
            f"{100 * frac:.1f}% (target >= 90%)")
        if cwait:
            self.error(f"three-pass measurement: CYC_WAIT {cwait} with every sample buffered")
        if frac < BUSY_TARGET:
            self.error(f"three-pass measurement: busy fraction {100 * frac:.1f}% below the "
                       f"target of {100 * BUSY_TARGET:.0f}%")
        self.cov("cp_acq_meas3")
