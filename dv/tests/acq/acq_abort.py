"""Abort while computing: STATUS 5 within a few hundred cycles of abort_i (only STATUS,
START_SIDX and the counters set), busy_o low after the result; once during the first search
passes of a four-pass job with the map dump on, once three cycles after the job was accepted,
and once while the job waits for samples the writer has not written (its start 2^20 samples
ahead: the reader's open read stream must be cancelled, sample-buffer chapter, Read ports).
A normal job afterwards is checked bit-exact against the model (the post-integrator, search
and reader state of the aborted jobs must be gone, and the read port free)."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, place, rq_for
from acg_model import signal as sg

FS = 4.092e6


@pyuvm.test()
class AcqAbort(AcqTestBase):
    SEED = 8213

    async def run_test(self):
        hw = self.hw
        S, N = self.S, self.N
        main = S > 2
        dstep = 2000.0 if main else 8000.0
        def job(jid, **kw):
            j = ca_job(29, FS, job_id=jid, log2_spc=1, group=S.bit_length() - 1,
                       phase_start=0, phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS),
                       coh=8 if main else 4, noncoh=2, det_thr=3 * 256, conf_thr=640,
                       verify_en=1, start_sidx=64)
            for k, v in kw.items():
                setattr(j, k, v)
            j.rq_shift = rq_for(hw, j)
            return j

        sat = place(sg.gps_l1ca(29, doppler_hz=-dstep, cn0_dbhz=60.0), FS, 64, job(0), 50.4)
        i, q = make_signal(hw, [sat], 16384, FS, seed=131)
        self.queue_samples(0, i, q)
        await self.wait_written()
        ahead = 16384 + (1 << 20)
        for jid, after, name, kw in ((0xC1, 3 * 8 * N // 2, "computing", {}),
                                     (0xC2, 3, "just accepted", {}),
                                     (0xC4, 400, "waiting for samples",
                                      dict(start_sidx=ahead))):
            jb = job(jid, dop_passes=4, map_dump=1, **kw)
            run = await self.run_job(jb, abort_after=after)
            await self.check_abort(run, name)
        jc = job(0xC3)
        run = await self.run_job(jc)
        exp = self.check(run, name="after the aborts")
        if exp is not None:
            for e in physics(exp, JobCase("after the aborts", jc, want_status=2)):
                self.error(e)
