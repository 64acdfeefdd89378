"""Galileo E1-B BOC(1,1) from a memory-code slot: two E1 satellites (E1-B data and E1-C pilot
with its secondary code on BOC(1,1)) at 8.184 Msps, the wanted E1-B code loaded into a slot of
the code RAM through its host window. One job at SPC 2 and one at SPC 4 over the same samples
(BOC sub-samples h >= SPC / 2 inverted), both confirmed; everything checked bit-exact against
the model, and the model's peak must be at the injected satellite."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, bin_of, cell_phase, fw_of, make_signal, mem_job, rq_for
from acg_model import codes
from acg_model import signal as sg

FS = 8.184e6


def plan(hw):
    S, N = hw["acq_sections"], hw["acq_taps"]
    main = S > 2
    slot = 5 if main else 1
    dstep = 2000.0 if main else 8000.0
    want = sg.galileo_e1(41, code_phase=1000.05, doppler_hz=-1.0 * dstep, cn0_dbhz=63.0)
    other = sg.galileo_e1(57, code_phase=2200.0, doppler_hz=1500.0, cn0_dbhz=55.0)
    i, q = make_signal(hw, [want, other], 16384, FS, seed=41)
    cases = []
    for jid, (log2_spc, start) in enumerate(((1, 1024), (2, 2048))):
        job = mem_job(slot, codes.E1_LEN, FS, boc=1, job_id=0x41 + jid, log2_spc=log2_spc,
                      group=S.bit_length() - 1, dop_step=fw_of(dstep, FS), coh=4, noncoh=2,
                      det_thr=3 * 256, conf_thr=640, verify_en=1, start_sidx=start)
        ph = cell_phase(want, FS, start, job)
        job.phase_count = min(S * N, 1000)
        job.phase_start = int(ph) - job.phase_count // 3
        job.rq_shift = rq_for(hw, job)
        cases.append(JobCase(f"E1 SPC {1 << log2_spc}", job,
                             want_ph=job.phase_count // 3 + (ph % 1),
                             want_bin=round(bin_of(want.doppler_hz, FS, job, hw["acq_bins"])),
                             want_status=2))
    return Plan(samples={0: (i, q)}, cases=cases,
                mem={slot: codes.memory_code(codes.E1_LEN, 41)})


@pyuvm.test()
class AcqE1(AcqTestBase):
    SEED = 7404

    async def run_test(self):
        await self.run_plan(plan(self.hw))
