"""Settings latched per job: the C/A job of the code-group test (one code per section, group
g >= 1 taking LFSR 2's INIT and OUT from ACQ_GRP_L2 g, the wanted satellite in a group >= 1,
the verification dwell and the handover, whose HO_STEP uses ACQ_CAR_AID) runs with a
non-default ACQ_CAR_AID; eight cycles after the job is accepted the bench writes other values
into every ACQ_GRP_L2 g and into ACQ_CAR_AID while the job runs. The result, computed by the
model with the values of the job's acceptance, must match bit for bit (the group codes of the
passes, the reported group code, HO_STEP); a second job then runs with the new values and is
checked against the model with them (acquisition chapter, Control, settings latched per
job)."""

import copy

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import physics
from acg_model import acq as am
from acq import acq_groups

NEW_L2 = 0x1234_0567  # LFSR 2 OUT 0x1234, INIT 0x0567 for every group: not a wanted PRN
OLD_AID = 0x0A_5A5A
NEW_AID = 0x03_3333


@pyuvm.test()
class AcqLatch(AcqTestBase):
    SEED = 7611

    async def run_test(self):
        p = acq_groups.plan(self.hw)
        p.cases = p.cases[:1]
        p.car_aid = OLD_AID
        await self.load_plan(p)
        case = p.cases[0]
        writer = cocotb.start_soon(self._write_during_job())
        run = await self.run_job(case.job)
        await writer
        if not self.wrote:
            self.error("the settings were not written during the job (test timing)")
        exp = self.check(run, name="settings written during the job")
        if exp is not None:
            for e in physics(exp, case):
                self.error(e)
            if exp.status != am.ST_CONFIRMED:
                self.error(f"model status {exp.status}: the case must confirm so that HO_STEP "
                           f"and the group code are checked")
        # the written values take effect for the next job
        for g in range(1, self.S):
            self.grp_l2[g] = NEW_L2 & 0x3FFF_3FFF
        self.car_aid = NEW_AID
        job2 = copy.copy(case.job)
        job2.job_id = 0x69
        run2 = await self.run_job(job2)
        self.check(run2, name="next job with the written settings")

    async def _write_during_job(self):
        self.wrote = False
        while self.cur is None or self.cur.accept_cycle is None:
            await RisingEdge(self.dut.clk_i)
        for _ in range(8):
            await RisingEdge(self.dut.clk_i)
        run = self.cur
        for g in range(1, self.S):
            await self.wr(am.ACQ_BASE + am.ACQ_GRP_L2 + 4 * g, NEW_L2)
        await self.wr(am.ACQ_BASE + am.ACQ_CAR_AID, NEW_AID)
        self.wrote = run.res is None
