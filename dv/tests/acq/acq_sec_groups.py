"""Per-group secondary codes: two code groups with different secondary codes, each finding its
satellite only with its own code. Memory codes of 150 chips at 4.092 Msps, SPC 2 (LC = 300),
coherent intervals of about six primary periods; two code groups (GROUP log2 S - 1), group 0 on
slot A, group 1 on slot A + 1. Satellite A transmits code A with a 13-chip secondary code,
satellite B code B with an 11-chip one, different phases and Doppler.
Job 1: group 0 with the descriptor's SEC_LEN 13, SEC_START of satellite A and ACQ_SEC_CODE 0 =
A's secondary code; group 1 with ACQ_SEC_CFG 1 (SEC_LEN 11, SEC_START of satellite B) and
ACQ_SEC_CODE 1 = B's secondary code (written at 0x200 + 16 g + 4 w; group 0 through its alias
0x040). Job 2: the secondary codes exchanged between the groups (group 0 runs B's 11-chip
code, group 1 A's 13-chip code), so that neither group has its satellite's code. Both jobs
bit-exact against the model (list, group bests, verification with the best group's secondary
code); the model's group bests of job 1 must be at the satellites and at least 1.5 times those
of job 2."""

import numpy as np
import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (bin_of, cell_phase, fw_of, make_signal, mem_job, near_phase,
                              rq_for, sec_start_of)
from acg_model import acq as am
from acg_model import codes
from acg_model import signal as sg

FS = 4.092e6
CODE_LEN = 150
SEC_A = np.array([1, 1, 1, 0, 0, 1, 0, 1, 0, 0, 0, 0, 1], dtype=np.int8)  # 13 chips
SEC_B = np.array([0, 1, 1, 0, 1, 1, 1, 0, 0, 0, 1], dtype=np.int8)  # 11 chips
START = 256


def word(chips):
    return sum(int(b) << k for k, b in enumerate(chips))


@pyuvm.test()
class AcqSecGroups(AcqTestBase):
    SEED = 7971

    async def run_test(self):
        hw = self.hw
        S, N, B = self.S, self.N, self.B
        main = S > 2
        slot = 5 if main else 1
        group = S.bit_length() - 2  # two code groups
        dstep = 500.0
        sat_a = sg.test_code_sat(CODE_LEN, 401, secondary=SEC_A, code_phase=57.3 + 4 * CODE_LEN,
                                 doppler_hz=dstep, cn0_dbhz=60.0 if main else 63.0)
        sat_b = sg.test_code_sat(CODE_LEN, 402, secondary=SEC_B, code_phase=12.6 + 3 * CODE_LEN,
                                 doppler_hz=-dstep, cn0_dbhz=60.0 if main else 63.0)
        i, q = make_signal(hw, [sat_a, sat_b], 16384, FS, seed=407)
        coh = 15 if main else 29
        job = mem_job(slot, CODE_LEN, FS, job_id=0xD5, log2_spc=1, group=group,
                      dop_centre=0, dop_step=fw_of(dstep, FS), coh=coh, noncoh=2 if main else 1,
                      det_thr=3 * 256, conf_thr=640, verify_en=1, start_sidx=START)
        job.phase_count = job.lc()
        job.phase_start = 0
        job.rq_shift = rq_for(hw, job)
        job.sec_en = 1
        st_a = sec_start_of(sat_a, FS, START, job, len(SEC_A))
        st_b = sec_start_of(sat_b, FS, START, job, len(SEC_B))
        ph_a = cell_phase(sat_a, FS, START, job)
        ph_b = cell_phase(sat_b, FS, START, job)
        await self.load_mem(slot, codes.memory_code(CODE_LEN, 401))
        await self.load_mem(slot + 1, codes.memory_code(CODE_LEN, 402))
        self.queue_samples(0, i, q)
        await self.wait_written()
        res = []
        for k, (ca, la, sa, cb, lb, sb) in enumerate((
                (SEC_A, len(SEC_A), st_a, SEC_B, len(SEC_B), st_b),
                (SEC_B, len(SEC_B), st_b, SEC_A, len(SEC_A), st_a))):
            j = am.AcqJob(**{**vars(job)})
            j.job_id = 0xD5 + k
            j.sec_len, j.sec_start = la, sa
            await self.set_sec_code(word(ca), 0)
            await self.set_sec_code(word(cb), 1)
            await self.set_sec_cfg(1, lb, sb)
            name = ("own secondary codes", "exchanged secondary codes")[k]
            run = await self.run_job(j)
            exp = self.check(run, name=name)
            if run.res is not None:
                await self.check_cycle_regs(run, name)
            res.append(exp)
        e1, e2 = res
        if e1 is None or e2 is None or e1.status == am.ST_DESC_ERR:
            self.error("a job gave no model result")
            return
        for g, ph, hz in ((0, ph_a, dstep), (1, ph_b, -dstep)):
            b1, b2 = e1.bests[g], e2.bests[g]
            if not near_phase(b1.phase, ph, job.lc(), 1.5) or \
                    b1.bin != round(bin_of(hz, FS, job, B)):
                self.error(f"group {g}: the model's best {b1} with its own secondary code is not "
                           f"at its satellite (phase {ph:.1f})")
            if 2 * b1.mag < 3 * b2.mag:
                self.error(f"group {g}: the model's best MAG {b1.mag} with its own secondary "
                           f"code, {b2.mag} with the other group's: no gain")
            self.logger.info(f"group {g}: best MAG {b1.mag} with its own secondary code, "
                             f"{b2.mag} with the other's")
        self.cov("cp_acq_sec_groups")
