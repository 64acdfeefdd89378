"""Coherent-sum saturation: a strong noise-free C/A signal aligned with the decimated samples
(every requantized sample at +-7 with RQ_SHIFT 0) and a coherent interval long enough for the
16-bit coherent sums of the aligned cells to clamp (COH 40 of 128 taps, 80 of 64). SAT must be
set, NC_SAT clear, and the clamped MAG values, the top eight and the noise bit-exact with the
model. (NC_SAT needs some 100,000 coherent intervals and is not run.)"""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, ca_job, make_signal
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    coh = 40 if main else 80
    sat = sg.gps_l1ca(11, code_phase=100.0, doppler_hz=0.0, cn0_dbhz=77.0, carrier_phase=0.7,
                      data_symbols=0)
    i, q = make_signal(hw, [sat], 12288, FS, seed=95, noise=False)
    job = ca_job(11, FS, job_id=0x95, log2_spc=1, group=S.bit_length() - 1, phase_start=150,
                 phase_count=min(S * N, 1000), coh=coh, noncoh=1, det_thr=256, rq_shift=0,
                 start_sidx=0)
    return Plan(samples={0: (i, q)}, cases=[JobCase("saturation", job, want_ph=50.0,
                                                    want_status=1, ph_tol=1.0)])


@pyuvm.test()
class AcqSat(AcqTestBase):
    SEED = 7910

    async def run_test(self):
        p = plan(self.hw)
        for run, exp in await self.run_plan(p):
            if exp is not None and not exp.sat:
                self.error("saturation: the model's SAT flag is clear, the stimulus does not "
                           "saturate")
