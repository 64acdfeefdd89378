"""Code groups: one code per section (GROUP 0) over C/A PRNs, group g >= 1 taking LFSR 2's INIT
and OUT from ACQ_GRP_L2 g (the wanted satellite's PRN is in a group >= 1, so the override must
act), and memory codes with group g using slot MEM_SLOT + g: GROUP 0 in the smallest
configuration, GROUP 2 (four groups of four sections, the size between) in the main one. The
signal carries C/A satellites and memory-code satellites at once. Confirmation runs the
winner's group code over all sections; the handover reports that group's code. Checked
bit-exact against the model, map dump on for the memory-code job (smallest configuration;
the main one's dump is in the C/A test); the model's best peak must be
in the wanted group at the satellite's phase."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (JobCase, Plan, ca_job, ca_l2, fw_of, make_signal, mem_job,
                              mem_sat, place, rng_codes, rq_for)
from acg_model import signal as sg

FS = 4.092e6
CLEN = 1023


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    dstep = 2000.0 if main else 8000.0
    coh = 8 if main else 4
    # C/A job: group 0 is PRN 1 (descriptor), group g is PRN g + 1 (ACQ_GRP_L2 g)
    ca = ca_job(1, FS, job_id=0x61, log2_spc=1, group=0, phase_start=100, phase_count=N,
                dop_step=fw_of(dstep, FS), coh=coh, noncoh=2, det_thr=3 * 256, conf_thr=640,
                verify_en=1, start_sidx=0)
    ca.rq_shift = rq_for(hw, ca)
    want_g = 2 if main else 1
    grp = {g: ca_l2(g + 1) for g in range(1, S)}
    s_ca = place(sg.gps_l1ca(want_g + 1, doppler_hz=dstep, cn0_dbhz=60.0), FS, 0, ca, 40.2)
    s_ca2 = place(sg.gps_l1ca(10, doppler_hz=-dstep, cn0_dbhz=52.0), FS, 0, ca, 90.3)
    # memory-code job: slots MEM_SLOT + g
    slot0 = 8 if main else 2
    mg = 2 if main else 0
    ng = S >> mg
    mem = {slot0 + g: rng_codes(600 + g, CLEN) for g in range(ng)}
    mj = mem_job(slot0, CLEN, FS, job_id=0x62, log2_spc=1, group=mg, phase_start=300,
                 phase_count=(S * N) >> 2 if main else N, dop_step=fw_of(dstep, FS), coh=coh,
                 noncoh=2, det_thr=3 * 256, conf_thr=640, verify_en=1,
                 map_dump=0 if main else 1, start_sidx=2048)
    mj.rq_shift = rq_for(hw, mj)
    mwant = ng - 1
    s_m1 = place(mem_sat(mem[slot0 + mwant], doppler_hz=0.0, cn0_dbhz=60.0), FS, 2048, mj,
                 N // 2 + 0.1)
    sats = [s_ca, s_ca2, s_m1]
    if main:
        sats.append(place(mem_sat(mem[slot0 + 1], doppler_hz=dstep, cn0_dbhz=52.0), FS, 2048,
                          mj, 3 * N + 5.2))
    i, q = make_signal(hw, sats, 16384, FS, seed=61)
    cases = [JobCase("C/A one code per section", ca, want_ph=40.2, want_bin=1,
                     want_group=want_g, want_status=2),
             JobCase(f"memory codes GROUP {mg}", mj, want_ph=N // 2 + 0.1, want_bin=0,
                     want_group=mwant, want_status=2)]
    return Plan(samples={0: (i, q)}, cases=cases, mem=mem, grp_l2=grp)


@pyuvm.test()
class AcqGroups(AcqTestBase):
    SEED = 7606

    async def run_test(self):
        await self.run_plan(plan(self.hw))
        self.cov("cp_acq_group_16")
