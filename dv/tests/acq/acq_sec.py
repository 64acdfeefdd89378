"""Secondary-code wipe-off of the acquisition replica: a pilot satellite of a short memory code
(150 chips, no data) with a 13-chip secondary code at 4.092 Msps, SPC 2 (LC = 300), searched
with coherent intervals of about six primary periods, several phase windows and (main) eight
code groups, so the secondary index runs through section starts, window starts, period wraps
inside a block and the verification dwell's MP advance. Job 1 runs with SEC_EN and the
SEC_START that matches the signal (confirmed); job 2 is the same search without SEC_EN (the
sign flips between periods cancel the coherent sums). Both are checked bit-exact against the
model, and the model must show the secondary-code gain (job 1's best MAG at least 1.5 times
job 2's), so a replica without the wipe-off fails job 1."""

import copy

import numpy as np
import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (JobCase, Plan, bin_of, cell_phase, fw_of, make_signal, mem_job,
                              rq_for, sec_start_of)
from acg_model import codes
from acg_model import signal as sg

FS = 4.092e6
CODE_LEN = 150
SEC = np.array([1, 1, 1, 0, 0, 1, 0, 1, 0, 0, 0, 0, 1], dtype=np.int8)  # 13 chips
N_SMP = 16384


def plan(hw):
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    main = S > 2
    slot = 7 if main else 1
    group = 1  # G N = 256 (main, 8 code groups) or 128 (smallest)
    ng = S >> group
    dstep = 500.0
    want = sg.test_code_sat(CODE_LEN, 301, secondary=SEC, code_phase=123.4 + 5 * CODE_LEN,
                            doppler_hz=1.0 * dstep, cn0_dbhz=60.0 if main else 63.0)
    other = sg.test_code_sat(CODE_LEN, 302, secondary=SEC, code_phase=40.0 + 2 * CODE_LEN, doppler_hz=-700.0,
                             cn0_dbhz=52.0)
    i, q = make_signal(hw, [want, other], N_SMP, FS, seed=303)
    start = 256
    coh = 15 if main else 29  # 1,920 or 1,856 decimated samples: about 6.3 periods
    job = mem_job(slot, CODE_LEN, FS, job_id=0x61, log2_spc=1, group=group,
                  dop_centre=0, dop_step=fw_of(dstep, FS), coh=coh, noncoh=2 if main else 1,
                  det_thr=3 * 256, conf_thr=640, verify_en=1, start_sidx=start)
    job.phase_count = job.lc()  # NW = 2 (main) or 3 (smallest) windows
    ph = cell_phase(want, FS, start, job)
    job.phase_start = (int(ph) - 200) % job.lc()  # the satellite at cell phase 200 + fraction
    job.rq_shift = rq_for(hw, job)
    job.sec_en = 1
    job.sec_len = len(SEC)
    job.sec_start = sec_start_of(want, FS, start, job, len(SEC))
    want_ph = (cell_phase(want, FS, start, job))
    case1 = JobCase("secondary code on", job, want_ph=want_ph,
                    want_bin=round(bin_of(want.doppler_hz, FS, job, B)), want_group=0,
                    want_status=2)
    job2 = copy.copy(job)
    job2.job_id = 0x62
    job2.sec_en = 0
    case2 = JobCase("secondary code off", job2)
    sec_code = sum(int(b) << k for k, b in enumerate(SEC))
    mem = {slot: codes.memory_code(CODE_LEN, 301)}
    for g in range(1, ng):
        mem[slot + g] = codes.memory_code(CODE_LEN, 310 + g)
    return Plan(samples={0: (i, q)}, cases=[case1, case2], mem=mem, sec_code=sec_code)


@pyuvm.test()
class AcqSec(AcqTestBase):
    SEED = 7611

    async def run_test(self):
        out = await self.run_plan(plan(self.hw))
        (_, e1), (_, e2) = out
        if e1 is None or e2 is None or e1.search_best is None or e2.search_best is None:
            self.error("a job gave no model result")
            return
        m1, m2 = e1.search_best.mag, e2.search_best.mag
        if 2 * m1 < 3 * m2:
            self.error(f"the model shows no secondary-code gain: best MAG {m1} with SEC_EN, "
                       f"{m2} without")
        self.logger.info(f"secondary-code gain: best MAG with SEC_EN {m1} (status "
                         f"{e1.status}), without {m2} (status {e2.status})")
