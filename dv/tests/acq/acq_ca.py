"""GPS L1 C/A from the dual LFSR: one code over all sections (GROUP = log2 S), SPC 2 at
4.092 Msps, COH > 1 and NONCOH > 1, three satellites with delay, Doppler, data bits and noise
quantized to the configuration's sample bits. The wanted PRN is detected, confirmed by the
verification dwell and handed over; the map dump is on. Result, top eight, noise, ratio, flags,
handover start values and map records are checked bit-exact against the model; the model's
peak must be at the injected satellite."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, bin_of, ca_job, cell_phase, fw_of, make_signal, rq_for
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S = hw["acq_sections"]
    main = S > 2
    dstep = 2000.0 if main else 8000.0
    sats = [sg.gps_l1ca(7, code_phase=300.25, doppler_hz=1.0 * dstep, cn0_dbhz=60.0),
            sg.gps_l1ca(12, code_phase=800.0, doppler_hz=-3000.0, cn0_dbhz=50.0),
            sg.gps_l1ca(21, code_phase=123.6, doppler_hz=5000.0, cn0_dbhz=48.0)]
    i, q = make_signal(hw, sats, 16384, FS, seed=31)
    job = ca_job(7, FS, job_id=0x31, log2_spc=1, group=S.bit_length() - 1,
                 dop_step=fw_of(dstep, FS), coh=8 if main else 4, noncoh=2, dop_passes=1,
                 det_thr=3 * 256, conf_thr=640, verify_en=1, map_dump=1, start_sidx=800)
    if main:
        job.phase_start, job.phase_count = 0, 2046
    else:
        job.phase_start, job.phase_count = 960, 200
    job.rq_shift = rq_for(hw, job)
    case = JobCase("C/A one code", job, want_ph=cell_phase(sats[0], FS, job.start_sidx, job),
                   want_bin=round(bin_of(sats[0].doppler_hz, FS, job, hw["acq_bins"])),
                   want_status=2)
    return Plan(samples={0: (i, q)}, cases=[case])


@pyuvm.test()
class AcqCa(AcqTestBase):
    SEED = 7303

    async def run_test(self):
        await self.run_plan(plan(self.hw))
        self.cov("cp_acq_group_1")
