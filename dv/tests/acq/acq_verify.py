"""Detection and the verification dwell. The band holds two stretches of the same noise and
interferer: in the first the wanted C/A satellite is switched off exactly where the search data
end (the verification data follow them), in the second it stays on. Jobs: on the first stretch
the detection is rejected by the verification dwell (STATUS 1); on the second it is confirmed
(STATUS 2, handover start values checked against the model's list of code-period starts), not
verified without VERIFY_EN (STATUS 1), and not detected with DET at its maximum (STATUS 0). All
checked bit-exact against the model."""

import numpy as np
import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (JobCase, Plan, ca_job, cell_phase, fw_of, make_signal, place,
                              rq_for)
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    dstep = 2000.0 if main else 8000.0
    coh = 8 if main else 4
    half = 8192

    def job(jid, start, **kw):
        j = ca_job(17, FS, job_id=jid, log2_spc=1, group=S.bit_length() - 1, phase_start=0,
                   phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS), coh=coh,
                   noncoh=2, det_thr=3 * 256, conf_thr=3 * 256, verify_en=1, start_sidx=start)
        for k, v in kw.items():
            setattr(j, k, v)
        j.rq_shift = rq_for(hw, j)
        return j

    j_rej = job(0x91, 0)
    sat = place(sg.gps_l1ca(17, doppler_hz=dstep, cn0_dbhz=60.0), FS, 0, j_rej, 60.3)
    other = sg.gps_l1ca(3, code_phase=500.0, doppler_hz=-dstep, cn0_dbhz=50.0)
    i_on, q_on = make_signal(hw, [sat, other], 2 * half, FS, seed=91)
    i_off, q_off = make_signal(hw, [other], 2 * half, FS, seed=91)
    # the search data of a job from sample 0 are MP decimated samples of 2 input samples
    cut = 2 * j_rej.noncoh * j_rej.coh * N
    n = np.arange(2 * half)
    off = (n >= cut) & (n < half)
    i = np.where(off, i_off, i_on)
    q = np.where(off, q_off, q_on)
    ph2 = cell_phase(sat, FS, half, j_rej)
    cases = [
        JobCase("rejected by the verification dwell", j_rej, want_ph=60.3, want_bin=1,
                want_status=1),
        JobCase("confirmed", job(0x92, half), want_ph=ph2, want_bin=1, want_status=2),
        JobCase("detected without VERIFY_EN", job(0x93, half, verify_en=0), want_ph=ph2,
                want_bin=1, want_status=1),
        JobCase("not detected (DET at its maximum)", job(0x94, half, det_thr=0xFFFF),
                want_ph=ph2, want_bin=1, want_status=0),
    ]
    if not main:
        for c in cases[1:]:  # the smallest configuration covers 128 phases around it
            c.job.phase_start = int(ph2) - 40
            c.job.phase_count = 128
            c.want_ph = 40 + ph2 % 1
        cases[0].job.phase_count = 128
    return Plan(samples={0: (i, q)}, cases=cases)


@pyuvm.test()
class AcqVerify(AcqTestBase):
    SEED = 7909

    async def run_test(self):
        await self.run_plan(plan(self.hw))
