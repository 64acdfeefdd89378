"""Top level, test mode forcing every clock gate open.

test_mode is held high from before the reset (it is static; the reset synchronizers pass the
reset through in test mode). CG_EN is written 0 (every unit gated). Checked against the power
chapter (Clock gates: test mode) and the register map (CG_EN):
- CG_EN reads 0, and accesses to the ranges of the gated units (front end, sample buffer,
  DMA, loop engine, acquisition engine) answer OKAY with their register values (the register
  block passes every access in test mode);
- a channel tracks a short-code satellite with every record in ring 0 bit-exact against
  dv/acg_model/top.py, no drop, no error event: every gate is open.
Prints TOP_PWR_MEAS: records checked."""

import pyuvm

from acg_env import top_pwr_stim as ps
from acg_env.top_pwr_env import CG_EN, TopPwrTestBase
from acg_model import acq as am
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 5
N_EPOCHS = 16


@pyuvm.test()
class TopPwrCgTestMode(TopPwrTestBase):
    SEED = 7711

    async def init_inputs(self):
        await super().init_inputs()
        self.dut.test_mode.value = 1

    async def body(self):
        self.require_tracking()
        await self.wr(CG_EN, 0)
        v = await self.rd(CG_EN)
        if v != 0:
            self.error(f"CG_EN reads 0x{v:08x} after writing 0")
        for addr, what in ((tm.FE_BASE, "front end CTRL"), (tm.SBUF_BASE, "SBUF_CONFIG"),
                           (0x01000, "DMA_INFO"), (tm.TRK_GLB + trkm.GLB_REC_CNT, "REC_CNT"),
                           (am.ACQ_BASE + 0x010, "ACQ_JOBS")):
            _, resp = await self.axil.read32(addr)
            if resp != 0:
                self.error(f"test mode, CG_EN 0: {what} (0x{addr:05x}) answered resp {resp}")
        run = ps.ShortCodeRun(self.cfg_name, self.cfg, [CHAN], N_EPOCHS, seed=43, cn0=66.0)
        await self.start_short_run(run)
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        exp = run.expected(self.hw)
        nxt = self.check_records(exp, got, {CHAN: max(1, len(exp[CHAN]) - 3)})
        await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN])
        await self.check_commit_counts(len(got))
        self.check_sent(0, run.sig)
        self.logger.info(f"TOP_PWR_MEAS cg_test_mode {self.cfg_name}: CG_EN 0 in test mode, "
                         f"{len(got)} records bit-exact (WR_IDX 0x{wr:x})")
