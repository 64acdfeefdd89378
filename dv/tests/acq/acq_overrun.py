"""Samples overwritten before they are read: STATUS 6. A job whose start sample has already been
overwritten (the writer is more than the buffer ahead), and a four-pass job that starts just
inside the buffer while the writer runs on at one word a cycle and overwrites its samples while
the job runs (in its first pass or before a later pass re-reads them). The engine's reader must
have taken an overrun word in both; the results carry only STATUS, START_SIDX and the counters.
A normal job afterwards is checked bit-exact against the model (nothing of the ended jobs is
left behind)."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, place, rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6


@pyuvm.test()
class AcqOverrun(AcqTestBase):
    SEED = 8112

    async def run_test(self):
        hw = self.hw
        S, N = self.S, self.N
        main = S > 2
        size = self.sbuf_samples
        dstep = 2000.0 if main else 8000.0
        n1 = size + 4096

        def job(jid, start, **kw):
            j = ca_job(23, FS, job_id=jid, log2_spc=1, group=S.bit_length() - 1,
                       phase_start=0, phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS),
                       coh=4, noncoh=1, det_thr=3 * 256, conf_thr=640, start_sidx=start)
            for k, v in kw.items():
                setattr(j, k, v)
            j.rq_shift = rq_for(hw, j)
            return j

        # the final job starts 8,192 samples before the end: the satellite at cell phase 40.3
        jc = job(0xB3, n1, verify_en=1)
        sat = place(sg.gps_l1ca(23, doppler_hz=0.0, cn0_dbhz=60.0), FS, n1, jc, 40.3)
        i, q = make_signal(hw, [sat], n1 + 8192, FS, seed=121)
        self.queue_samples(0, i[:n1], q[:n1])
        await self.wait_written()
        ja = job(0xB1, 0)
        run = await self.run_job(ja)
        self.check_overrun(run, "start sample overwritten")
        # the writer runs on while a four-pass job reads just inside the buffer
        jb = job(0xB2, n1 - size + 512, dop_passes=4)
        self.queue_samples(0, i[n1:], q[n1:])
        run = await self.run_job(jb)
        self.check_overrun(run, "overwritten during the job")
        await self.wait_written()
        run = await self.run_job(jc)
        exp = self.check(run, name="after the overruns")
        for e in physics_errs(exp, jc):
            self.error(e)

    def check_overrun(self, run, where):
        if run.res is None:
            self.error(f"{where}: no result")
            return
        if self.check_ended(run, am.ST_OVERRUN, where):
            self.cov("cp_acq_overwritten")
        if run.overrun_words == 0:
            self.error(f"{where}: the engine's reader took no overrun word")


def physics_errs(exp, job):
    from acg_env.acq_stim import physics
    if exp is None:
        return []
    return physics(exp, JobCase("after the overruns", job, want_status=2))
