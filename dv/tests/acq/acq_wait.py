"""A job that waits for the writer: START all ones (start_now), the writer slower than the
engine (one word every 16 cycles, half a sample a cycle). START_SIDX must be the writer's index
at the start; CYC_WAIT must be non-zero and CYC_JOB + CYC_WAIT the job's cycles; ACQ_STATUS
shows BUSY throughout and WAIT at some point; the result is bit-exact against the model run
from the reported START_SIDX, and the handover start values (the trackers follow the moving
writer) must be a code-period start of the confirmed phase and the most recent one written
well before the result."""

import cocotb
import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6
FAST = 2048  # samples written at full speed before the job


@pyuvm.test()
class AcqWait(AcqTestBase):
    SEED = 8011

    async def run_test(self):
        hw = self.hw
        S, N = self.S, self.N
        main = S > 2
        dstep = 2000.0 if main else 8000.0
        # code period starts at sample FAST + 1,624: inside the verification data
        sat = sg.gps_l1ca(19, code_phase=105.0, doppler_hz=dstep, cn0_dbhz=62.0)
        other = sg.gps_l1ca(2, code_phase=700.0, doppler_hz=-dstep, cn0_dbhz=50.0)
        n = 8192
        i, q = make_signal(hw, [sat, other], n, FS, seed=111)
        job = ca_job(19, FS, job_id=0xA1, log2_spc=1, group=S.bit_length() - 1,
                     dop_step=fw_of(dstep, FS), coh=4 if main else 8, noncoh=1,
                     det_thr=3 * 256, conf_thr=640, verify_en=1, start_now=1,
                     start_sidx=(1 << 48) - 1)
        job.rq_shift = rq_for(hw, job)
        if main:
            job.phase_start, job.phase_count = 0, 2046
        else:
            job.phase_start, job.phase_count = 1233 - 64, 256
        self.queue_samples(0, i[:FAST], q[:FAST])
        await self.wait_written()
        self.wr_period[0] = 16
        self.queue_samples(0, i[FAST:], q[FAST:])
        t = cocotb.start_soon(self.run_job(job))
        saw_wait = 0
        saw_busy = 0
        reads = 0
        await self.cycles(200)
        while not t.done() and reads < 12:
            v = await self.rd(am.ACQ_BASE + am.ACQ_STATUS)
            if t.done():
                break
            reads += 1
            saw_busy += v & 1
            saw_wait += (v >> 1) & 1
            await self.cycles(150)
        run = await t
        if reads and saw_busy != reads:
            self.error(f"ACQ_STATUS BUSY clear in {reads - saw_busy} of {reads} reads during "
                       f"the job")
        if reads and not saw_wait:
            self.error(f"ACQ_STATUS WAIT never set in {reads} reads while the reader waits")
        exp = self.check(run, name="start_now")
        if exp is None or run.res is None:
            return
        for e in physics(exp, JobCase("start_now", job, want_status=2)):
            self.error(e)
        cwait = await self.check_cycle_regs(run, "start_now")
        if cwait == 0:
            self.error("start_now: CYC_WAIT is 0 although the writer was slower than the engine")
        else:
            self.cov("cp_acq_wait_writer")
        if exp.handover is not None:
            w = self.bands[0].w_at(run.result_cycle)
            if not exp.handover.period_starts(w):
                self.error("start_now: the stimulus has no code-period start before the result")
        await self.wait_written()
