"""Candidate-queue stall of the distinct peak list: data whose MAG rises along the visiting order,
so that every valid cell of the job is a candidate (formats chapter, Distinct peak list L).
Constant samples (I = Q = +1), one input sample per decimated sample (SPC 1, DS = 2^32 - 1),
DOP_STEP 0 (every bin alike), GROUP 0 with every code group on the same memory code: replica
samples 0 .. N - 1 are -1 and N .. (COH + 1) N - 1 are +1, so the coherent sum of cell phase j
is the same for every block but block 0, whose partial correlation rises by 2 with j: MAG
rises with the step and is the same for every cell of a step. The model must show every valid
cell as a candidate; the engine must report SRCH_STALL > 0 in the result and in
ACQ_SRCH_STALL (equal, the field saturating), and the list, the group bests and the rest of
the result bit-exact. A second job with ACQ_PEAK_FLOOR above every MAG has no candidate: PEAKS
0, an empty list, SRCH_STALL 0 (nothing can fill the queue), the group bests still reported."""

from dataclasses import replace

import numpy as np
import pyuvm

import acg_seed
from acg_env.acq_env import AcqTestBase
from acg_model import acq as am

COH = 4
CODE_LEN = 1023


def ramp_code(N, seed):
    """Memory-code chips (1 stands for -1): 1 on 0 .. N - 1, 0 on N .. (COH + 1) N - 1, random
    after (never read by the job's cells)."""
    rng = np.random.default_rng(acg_seed.seed(seed))
    chips = rng.integers(0, 2, size=CODE_LEN)
    chips[:N] = 1
    chips[N:(COH + 1) * N] = 0
    return chips


@pyuvm.test()
class AcqStall(AcqTestBase):
    SEED = 7931

    async def run_test(self):
        S, N, B = self.S, self.N, self.B
        chips = ramp_code(N, 5)
        for g in range(S):
            await self.load_mem(g, chips)
        job = am.AcqJob(job_id=0x93, code_src=1, mem_slot=0, code_len=CODE_LEN, log2_spc=0,
                        group=0, phase_start=0, phase_count=N, dop_centre=0, dop_step=0,
                        coh=COH, noncoh=1, dop_passes=1, code_step=(1 << 32) - 1, rq_shift=7,
                        det_thr=0, start_sidx=0)
        n = ((COH + 1) * N + 64 + 7) // 8 * 8
        self.queue_samples(0, np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64))
        await self.wait_written()
        # the stimulus: every valid cell a candidate in the model
        exp0 = self.model().run_job(job, self.band_samples(0), 0)
        if exp0.candidates != S * N * B:
            self.error(f"the model has {exp0.candidates} candidates, the stimulus is made for "
                       f"every one of the {S * N * B} cells")
        mags = [int(exp0.passes[0].mag[0, j, 0]) for j in range(N)]
        if any(b <= a for a, b in zip(mags, mags[1:])):
            self.error(f"the model's MAG does not rise with the step: {mags[:8]} ..")
        run = await self.run_job(job)
        exp = self.check(run, name="every cell a candidate")
        if run.res is None or exp is None:
            return
        await self.check_cycle_regs(run, "every cell a candidate")
        stall = run.res["srch_stall"]
        self.logger.info(f"every cell a candidate ({exp.candidates}): SRCH_STALL {stall}, "
                         f"ACQ_SRCH_STALL {run.srch_stall_reg}, PEAKS {run.res['peaks']}")
        if not stall or not run.srch_stall_reg:
            self.error(f"SRCH_STALL {stall} / ACQ_SRCH_STALL {run.srch_stall_reg} with "
                       f"{exp.candidates} candidates ({S * B} a step): the candidate queue must "
                       f"fill and the search wait")
        else:
            self.cov("cp_acq_srch_stall")
        # no candidate: FLOOR above every MAG
        await self.set_peak_floor(max(mags) + 1)
        job2 = replace(job, job_id=0x94)
        run2 = await self.run_job(job2)
        exp2 = self.check(run2, name="FLOOR above every MAG")
        if run2.res is None or exp2 is None:
            return
        await self.check_cycle_regs(run2, "FLOOR above every MAG")
        if exp2.candidates or exp2.top:
            self.error(f"the model lists {len(exp2.top)} entries ({exp2.candidates} "
                       f"candidates) with FLOOR above every MAG")
        if run2.res["srch_stall"] or run2.srch_stall_reg:
            self.error(f"SRCH_STALL {run2.res['srch_stall']} / ACQ_SRCH_STALL "
                       f"{run2.srch_stall_reg} without a candidate")
        if not any(any(e.values()) for e in (run2.res["bests"] or [])):
            self.error("FLOOR above every MAG: the group bests are missing (no zone, no floor)")
        self.cov("cp_acq_floor_empty")
        await self.set_peak_floor(0)
