"""Descriptor errors: one job for each job check of the formats chapter (LOG2_SPC = 3,
GROUP > log2 S, COH = 0, NONCOH = 0, DOP_PASSES = 0, PHASE_COUNT = 0, PHASE_START = LC,
PHASE_COUNT = LC + 1, CODE_LEN = 31, CODE_STEP x SPC = 2^32, BAND = num_ports (smallest
configuration only: the main configuration's 2-bit band field cannot exceed its ports), a
memory code longer than code_chips, a memory code whose last code group's slot
MEM_SLOT + S / G - 1 reaches code_slots (two groups), NW x DOP_PASSES above 255, SEC_EN with
SEC_START = SEC_LEN) ends with
STATUS 7, no sample-buffer read command, the START_SIDX and zeros in every other field. The
jobs at the limits (PHASE_START = LC - 1 with PHASE_COUNT = LC, CODE_LEN = 32, the last two
slots in range, SEC_START = SEC_LEN - 1, SEC_START 127 with SEC_LEN code 0, SEC_START above
SEC_LEN without SEC_EN; a random 128-chip ACQ_SEC_CODE) are accepted and checked bit-exact against the model."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import ca_job, make_signal, rng_codes
from acg_model import acq as am

FS = 4.092e6


@pyuvm.test()
class AcqDescErr(AcqTestBase):
    SEED = 7202
    WATCHDOG_CYCLES = 200000

    def base(self, jid, **kw):
        job = ca_job(1, FS, job_id=jid, log2_spc=1, group=0, phase_start=0, phase_count=64,
                     coh=1, noncoh=1, dop_passes=1, det_thr=0xFFFF, rq_shift=8)
        for k, v in kw.items():
            setattr(job, k, v)
        return job

    async def run_test(self):
        hw = self.hw
        S = self.S
        log2s = S.bit_length() - 1
        i, q = make_signal(hw, [], 8192, FS, seed=21)
        self.queue_samples(0, i, q)
        await self.wait_written()
        slots = hw["code_slots"]
        bad = [
            ("LOG2_SPC 3", dict(log2_spc=3)),
            ("GROUP above log2 S", dict(group=log2s + 1)),
            ("COH 0", dict(coh=0)),
            ("NONCOH 0", dict(noncoh=0)),
            ("DOP_PASSES 0", dict(dop_passes=0)),
            ("PHASE_COUNT 0", dict(phase_count=0)),
            ("PHASE_START = LC", dict(phase_start=2046)),
            ("PHASE_COUNT = LC + 1", dict(phase_count=2047)),
            ("CODE_LEN 31", dict(code_len=31, phase_count=8)),
            ("CODE_STEP x SPC = 2^32", dict(code_step=1 << 31)),
            ("memory code longer than a slot", dict(code_src=1, mem_slot=0,
                                                    code_len=hw["code_chips"] + 1)),
            ("last group's slot out of range", dict(code_src=1, code_len=255,
                                                    group=log2s - 1, mem_slot=slots - 1)),
            ("NW x DOP_PASSES = 256", dict(phase_count=2 * self.N, dop_passes=128)),
            ("SEC_START = SEC_LEN", dict(sec_en=1, sec_len=13, sec_start=13)),
        ]
        if hw["num_ports"] < 4:
            bad.append(("BAND = num_ports", dict(band=hw["num_ports"])))
        jid = 1
        for name, kw in bad:
            job = self.base(jid, **kw)
            assert am.check_job(job, hw), f"test bug: {name} passes the model's checks"
            run = await self.run_job(job, limit=2000)
            self.check(run, name=f"{name} (job {jid})")
            jid += 1
        # at the limits: accepted
        ok = [
            ("PHASE_START = LC - 1, PHASE_COUNT = LC", dict(phase_start=2045, phase_count=2046,
                                                            group=log2s)),
            ("CODE_LEN 32", dict(code_len=32, code_src=1, mem_slot=0, phase_count=64,
                                 group=log2s)),
            ("last slot in range", dict(code_src=1, code_len=255, group=log2s - 1,
                                        mem_slot=slots - 2, phase_count=64)),
            ("SEC_START = SEC_LEN - 1", dict(sec_en=1, sec_len=13, sec_start=12, coh=2)),
            ("SEC_START 127, SEC_LEN 128", dict(sec_en=1, sec_len=0, sec_start=127, coh=2)),
            ("SEC_START above SEC_LEN, no SEC_EN", dict(sec_len=3, sec_start=90)),
        ]
        for s in range(slots - 2, slots):  # two code groups: the last two slots
            await self.load_mem(s, rng_codes(300 + s, 255))
        await self.load_mem(0, rng_codes(299, 255))
        await self.set_sec_code(int(self.rng.integers(0, 1 << 62)) << 66
                                | int(self.rng.integers(0, 1 << 62)) << 2 | 0x2)
        for name, kw in ok:
            job = self.base(jid, **kw)
            if kw.get("phase_count", 0) > 128 and S == 2:
                job.phase_count = 2046  # 16 windows of 128 phases in the smallest configuration
                job.coh = 1
            assert not am.check_job(job, hw), f"test bug: {name} fails the model's checks"
            run = await self.run_job(job)
            self.check(run, name=f"{name} (job {jid})")
            jid += 1
