"""GPS L5 from the dual LFSR with a short cycle (XA short-cycled at 8190 chips, XB from its
initial state) at 40.92 Msps, SPC 2: several phase windows (PHASE_COUNT over NW = 3 windows,
the last one partly invalid) and two Doppler passes (the satellite in the second one), with two
code groups in the main configuration (group 1's XB from ACQ_GRP_L2 1, a second satellite in
the first Doppler pass and the last window). The I5 and Q5 components with their secondary
codes and data make the signal; the short dwell needs strong satellites. Checked bit-exact
against the model; the model's peak must be at the wanted satellite."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (JobCase, Plan, bin_of, cell_phase, fw_of, l5_job, make_signal,
                              place, rq_for)
from acg_model import codegen as cg
from acg_model import codes
from acg_model import signal as sg

FS = 40.92e6


def plan(hw):
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    main = S > 2
    xb_a = codes.random_state(13, 51)
    xb_b = codes.random_state(13, 52)
    dstep = 20000.0 if main else 80000.0
    centre = -B * dstep
    sat_a = sg.gps_l5(xb_a, codes.random_state(13, 53), doppler_hz=3000.0, cn0_dbhz=68.0,
                      code_phase=2000.3)
    sat_b = sg.gps_l5(xb_b, codes.random_state(13, 54), doppler_hz=centre + 1.1 * dstep,
                      cn0_dbhz=64.0)
    job = l5_job(xb_a, FS, job_id=0x51, log2_spc=1, dop_centre=fw_of(centre, FS),
                 dop_step=fw_of(dstep, FS), coh=8 if main else 4, noncoh=2, dop_passes=2,
                 det_thr=3 * 256, conf_thr=640, verify_en=1, start_sidx=512)
    grp = {}
    if main:
        job.group = 3  # two code groups of 1024 phases
        gn = 8 * N
        grp[1] = (cg.state_field(xb_b), cg.stage_mask([13]))
    else:
        job.group = 1
        gn = 2 * N
    ph_a = cell_phase(sat_a, FS, job.start_sidx, job)
    job.phase_start = int(ph_a) - gn - gn // 3  # satellite A in window 1
    job.phase_count = 2 * gn + gn // 2  # three windows, the last half valid
    job.rq_shift = rq_for(hw, job)
    case = JobCase("L5 windows and passes", job, want_ph=gn + gn // 3 + ph_a % 1,
                   want_bin=round(bin_of(sat_a.doppler_hz, FS, job, B, d=1)), want_group=0,
                   want_status=2)
    place(sat_b, FS, job.start_sidx, job, 2 * gn + gn // 4 + 0.1)  # window 2, group 1
    i, q = make_signal(hw, [sat_a, sat_b], 16384, FS, seed=51)
    return Plan(samples={0: (i, q)}, cases=[case], grp_l2=grp)


@pyuvm.test()
class AcqL5(AcqTestBase):
    SEED = 7505

    async def run_test(self):
        await self.run_plan(plan(self.hw))
