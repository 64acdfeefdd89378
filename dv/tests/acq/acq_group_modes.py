"""Every grouping mode GROUP 0 .. log2 S on the configuration: one GPS L1 C/A job per GROUP value,
code group g on PRN g + 1 (group 0 from the descriptor, g >= 1 from ACQ_GRP_L2 g), one phase
window of G N phases (at most LC = 2,046); the signal carries PRN 1, 2, 4, .. S (one satellite for the last group of
every mode) at distinct phases below N plus noise. Each job bit-exact against the model (list,
PEAKS, every group best and 0 for groups at or above NG, result); the model's group best of
every group whose PRN is in the signal must be at that satellite's phase."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, ca_job, ca_l2, fw_of, make_signal, near_phase
from acg_env.acq_stim import place, rq_for
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    dstep = 2000.0 if main else 8000.0
    prns = [1 << k for k in range(S.bit_length())]  # 1, 2, 4, .. S
    cases = []
    for gr in range(S.bit_length()):
        G = 1 << gr
        job = ca_job(1, FS, job_id=0xC0 + gr, log2_spc=1, group=gr, phase_start=0,
                     phase_count=min(G * N, 2 * 1023), dop_step=fw_of(dstep, FS), coh=8 if main else 4,
                     noncoh=2, det_thr=3 * 256, start_sidx=0)
        job.rq_shift = rq_for(hw, job)
        cases.append(JobCase(f"GROUP {gr}", job, want_status=1))
    phs = {prn: 7.2 + (N - 20) * k / len(prns) for k, prn in enumerate(prns)}
    sats = [place(sg.gps_l1ca(prn, doppler_hz=0.0, cn0_dbhz=60.0), FS, 0, cases[0].job,
                  phs[prn]) for prn in prns]
    i, q = make_signal(hw, sats, 16384, FS, seed=131)
    return Plan(samples={0: (i, q)}, cases=cases,
                grp_l2={g: ca_l2(g + 1) for g in range(1, S)}), phs


@pyuvm.test()
class AcqGroupModes(AcqTestBase):
    SEED = 7961

    async def run_test(self):
        p, phs = plan(self.hw)
        out = await self.run_plan(p)
        for (run, exp), case in zip(out, p.cases):
            if exp is None:
                continue
            ng = self.S >> case.job.group
            for g in range(ng):
                prn = g + 1
                if prn not in phs:
                    continue
                b = exp.bests[g]
                if b is None or not near_phase(b.phase, phs[prn], case.job.lc(), 1.5):
                    self.error(f"{case.name}: the model's best of group {g} {b} is not at PRN "
                               f"{prn}'s phase {phs[prn]:.1f}")
            self.cov(f"cp_acq_group_mode_{case.job.group}")
