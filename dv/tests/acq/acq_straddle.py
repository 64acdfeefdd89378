"""A satellite whose code phase straddles two sections (cell phase N - 0.5: the last cycle of
section 0 and the first of section 1, one code over all sections), and one that straddles two
phase windows (cell phase G N - 0.5 with two windows of G = S / 4 sections in the main
configuration and of one section in the smallest, so the two halves of the peak come from
different passes). C/A at SPC 2, checked bit-exact against the model; the model's best peak
must be at one of the two straddled cells."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, ca_job, fw_of, make_signal, place, rq_for
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    log2s = S.bit_length() - 1
    dstep = 2000.0 if main else 8000.0
    base = dict(log2_spc=1, dop_step=fw_of(dstep, FS), coh=8 if main else 4, noncoh=2,
                det_thr=3 * 256, conf_thr=640, verify_en=1, start_sidx=1000)
    j1 = ca_job(9, FS, job_id=0x71, group=log2s, phase_start=300, phase_count=2 * N, **base)
    j1.rq_shift = rq_for(hw, j1)
    g2 = log2s - 2 if main else 0  # two windows of G N phases within the 2,046 of C/A
    gn = N << g2
    j2 = ca_job(9, FS, job_id=0x72, group=g2, phase_start=(300 + N - gn) % 2046,
                phase_count=2 * gn, **base)
    j2.rq_shift = j1.rq_shift
    sat = place(sg.gps_l1ca(9, doppler_hz=-dstep, cn0_dbhz=60.0), FS, 1000, j1, N - 0.5)
    other = sg.gps_l1ca(14, code_phase=600.0, doppler_hz=dstep, cn0_dbhz=50.0)
    i, q = make_signal(hw, [sat, other], 16384, FS, seed=71)
    cases = [JobCase("straddles sections 0 and 1", j1, want_ph=N - 0.5, want_bin=-1,
                     want_status=2, ph_tol=0.5),
             JobCase("straddles windows 0 and 1", j2, want_ph=gn - 0.5, want_bin=-1,
                     want_status=2, ph_tol=0.5)]
    return Plan(samples={0: (i, q)}, cases=cases)


@pyuvm.test()
class AcqStraddle(AcqTestBase):
    SEED = 7707

    async def run_test(self):
        await self.run_plan(plan(self.hw))
