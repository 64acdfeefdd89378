"""Satellites at the Doppler bin edges: one at the lowest bin of the bank (beta = -B/2, the
bank's alias edge), one at the highest (B/2 - 1), one half-way between bins -1 and 0, and one
half-way between the last bin of Doppler pass 0 and the first bin of pass 1 (two passes). C/A
at SPC 2, three PRNs in one signal, one job per satellite, checked bit-exact against the model;
the model's best peak must be at the satellite's phase (and bin, where it is not half-way)."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, ca_job, fw_of, make_signal, place, rq_for
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    main = S > 2
    # half the bank's alias span (B bins x step = 1 / (2 block durations)), so that the bank's
    # edges are not aliases of each other
    dstep = 1000.0 if main else 4000.0
    pc = min(S * N, 2046)
    cases = []
    sats = []
    spec = [(4, -B // 2, -B // 2, 1, "lowest bin"), (8, B // 2 - 1, B // 2 - 1, 1, "highest bin"),
            (15, -0.5, None, 1, "between bins -1 and 0"),
            (22, B // 2 - 0.5, None, 2, "between the passes")]
    for k, (prn, beta, want_bin, passes, name) in enumerate(spec):
        job = ca_job(prn, FS, job_id=0x81 + k, log2_spc=1, group=S.bit_length() - 1,
                     phase_start=0, phase_count=pc, dop_step=fw_of(dstep, FS),
                     coh=8 if main else 8, noncoh=2, dop_passes=passes, det_thr=3 * 256,
                     conf_thr=0, verify_en=1, start_sidx=0)
        job.rq_shift = rq_for(hw, job)
        ph = 20.2 + (pc // 5) * k
        sats.append(place(sg.gps_l1ca(prn, doppler_hz=beta * dstep, cn0_dbhz=61.0), FS, 0, job,
                          ph))
        cases.append(JobCase(f"satellite at the {name}", job, want_ph=ph, want_bin=want_bin,
                             want_status=2))
    i, q = make_signal(hw, sats, 16384, FS, seed=81)
    return Plan(samples={0: (i, q)}, cases=cases)


@pyuvm.test()
class AcqBinEdge(AcqTestBase):
    SEED = 7808

    async def run_test(self):
        await self.run_plan(plan(self.hw))
