"""Top level: Q-Channel quiesce of an idle block, and the time-limit denial.

Register map (Q-Channel, QCH_STATUS, QCH_CTRL, QCH_TMO, the counters) and power chapter
(Quiesce): with no channel running, no job and no record, a request (QREQn LOW) is accepted:
QACCEPTn falls with QDENY low, QCH_STATUS reads Q_STOPPED with QUIESCE, DMA_QUIESCE,
CORE_DONE and DMA_IDLE set (0x782), QCH_ACC_COUNT counts it, the registers still answer, and
QREQn HIGH returns to Q_RUN (0x418). The accept takes about 30 bus cycles; the test allows 60
and prints the measured figure. QCH_TMO = 0 denies at once (DENY_CAUSE = TIMEOUT, 3);
QCH_TMO = 10 denies with QCH_REQ_CYCLES = 10, before the sequence can finish. The reset value
of QCH_TMO is 0x10_0000. acg_qch_chk checks every transition; QREQn changes at random times
against the bus clock. Cover points: cp_qch_accept, cp_qch_deny_timeout.
"""

import pyuvm
from cocotb.triggers import Timer

from acg_env.regs_env import (A_QCH_ACC, A_QCH_CTRL, A_QCH_CYC, A_QCH_DENY, A_QCH_STATUS,
                              A_QCH_TMO, A_SCRATCH, RegsTestBase)

Q_RUN, Q_STOPPED, Q_DENIED = 0, 2, 4
ST_RUN_IDLE = 0x418
ST_STOPPED_IDLE = 0x782
ACCEPT_LIMIT = 60
DENY_TMO0_LIMIT = 7
CAUSE_TIMEOUT = 3


@pyuvm.test()
class RegsQch(RegsTestBase):
    SEED = 306

    async def wait_signal(self, sig, value, limit):
        for n in range(1, limit + 1):
            await self.cycles(1)
            if int(sig.value) == value:
                return n
        return None

    async def lower_qreqn(self):
        await Timer(int(self.rng.integers(1, 2500)), unit="ps")
        self.dut.qreqn.value = 0

    async def raise_qreqn(self):
        await Timer(int(self.rng.integers(1, 2500)), unit="ps")
        self.dut.qreqn.value = 1

    async def accept_round(self, k, acc_lat, cause=0):
        dut = self.dut
        await self.lower_qreqn()
        n = await self.wait_signal(dut.qacceptn, 0, 400)
        if n is None or n > ACCEPT_LIMIT:
            self.error(f"accept {k}: QACCEPTn low after {n} bus cycles (limit {ACCEPT_LIMIT})")
        if int(dut.qdeny.value):
            self.error(f"accept {k}: QDENY high with QACCEPTn low")
        if n is not None:
            acc_lat.append(n)
        # DENY_CAUSE keeps the cause of the last denial
        await self.expect_read(A_QCH_STATUS, ST_STOPPED_IDLE | cause << 12,
                               f"accept {k}: QCH_STATUS", mask=0xFFFF_FFBF)
        await self.expect_read(A_QCH_ACC, k, f"accept {k}: QCH_ACC_COUNT")
        cyc = await self.expect_read(A_QCH_CYC, 0, "QCH_REQ_CYCLES", mask=0)
        if not 16 < cyc < ACCEPT_LIMIT:
            self.error(f"accept {k}: QCH_REQ_CYCLES {cyc}, expected above the 16-cycle settle "
                       f"time and below {ACCEPT_LIMIT}")
        # the register block is never gated: it answers while the block is stopped
        await self.expect_write(A_SCRATCH, 0x5100_0000 + k, "SCRATCH while stopped")
        await self.expect_read(A_SCRATCH, 0x5100_0000 + k, "SCRATCH while stopped")
        await self.cycles(int(self.rng.integers(0, 50)))
        if int(dut.qacceptn.value) != 0 or int(dut.qdeny.value):
            self.error(f"accept {k}: left Q_STOPPED while QREQn low")
        await self.raise_qreqn()
        n = await self.wait_signal(dut.qacceptn, 1, 40)
        if n is None or n > 12:
            self.error(f"accept {k}: QACCEPTn high after {n} bus cycles")
        await self.cycles(4)
        await self.expect_read(A_QCH_STATUS, ST_RUN_IDLE | cause << 12,
                               f"accept {k}: QCH_STATUS after exit", mask=0xFFFF_FFBF)
        return cyc

    async def deny_round(self, k, tmo, limit):
        dut = self.dut
        await self.expect_write(A_QCH_TMO, tmo, "QCH_TMO")
        await self.lower_qreqn()
        n = await self.wait_signal(dut.qdeny, 1, 400)
        if n is None or n > limit:
            self.error(f"deny {k} (QCH_TMO {tmo}): QDENY after {n} bus cycles (limit {limit})")
        if int(dut.qacceptn.value) != 1:
            self.error(f"deny {k}: QACCEPTn fell while denying")
        st = await self.expect_read(A_QCH_STATUS, 0, "QCH_STATUS", mask=0)
        want = Q_DENIED | (1 << 4) | (1 << 5) | (1 << 10) | (CAUSE_TIMEOUT << 12)
        if st & 0x3DBF != want:
            self.error(f"deny {k}: QCH_STATUS 0x{st:08x}, expected 0x{want:08x} (QACTIVE and "
                       f"CORE_DONE ignored)")
        await self.expect_read(A_QCH_DENY, k, f"deny {k}: QCH_DENY_COUNT")
        await self.expect_read(A_QCH_CYC, tmo, f"deny {k}: QCH_REQ_CYCLES")
        await self.raise_qreqn()
        n = await self.wait_signal(dut.qdeny, 0, 40)
        if n is None or n > 8:
            self.error(f"deny {k}: QDENY low after {n} bus cycles")
        await self.cycles(4)
        await self.expect_read(A_QCH_STATUS, ST_RUN_IDLE | (CAUSE_TIMEOUT << 12),
                               f"deny {k}: QCH_STATUS after the denial", mask=0xFFFF_FFBF)

    async def body(self):
        await self.expect_read(A_QCH_TMO, 0x10_0000, "QCH_TMO reset value")
        await self.expect_read(A_QCH_CTRL, 0, "QCH_CTRL reset value")
        await self.expect_write(A_QCH_TMO, 0xFFFF_FFFF, "QCH_TMO")
        await self.expect_read(A_QCH_TMO, 0xFF_FFFF, "QCH_TMO [23:0]")
        await self.expect_write(A_QCH_CTRL, 0xFFFF_FFFF, "QCH_CTRL")
        await self.expect_read(A_QCH_CTRL, 1, "QCH_CTRL [0]")
        await self.expect_write(A_QCH_CTRL, 0, "QCH_CTRL")
        acc_lat = []
        cycles = []
        for k in range(1, 4):
            cycles.append(await self.accept_round(k, acc_lat))
        await self.deny_round(1, 0, DENY_TMO0_LIMIT)
        await self.deny_round(2, 10, 10 + DENY_TMO0_LIMIT)
        await self.expect_read(A_QCH_ACC, 3, "QCH_ACC_COUNT after the denials")
        # with the time limit back at its reset value the block accepts again
        await self.expect_write(A_QCH_TMO, 0x10_0000, "QCH_TMO")
        cycles.append(await self.accept_round(4, acc_lat, cause=CAUSE_TIMEOUT))
        await self.check_axil_counts()
        if len(acc_lat) != 4:
            self.error("cover point cp_qch_accept: not every request was accepted")
        self.logger.info(f"cover points: cp_qch_accept {len(acc_lat)}, cp_qch_deny_timeout 2")
        if acc_lat:
            self.logger.info(f"QCH_MEAS idle accept: QREQn low to QACCEPTn low {min(acc_lat)} "
                             f"to {max(acc_lat)} bus cycles, QCH_REQ_CYCLES {min(cycles)} to "
                             f"{max(cycles)}")
