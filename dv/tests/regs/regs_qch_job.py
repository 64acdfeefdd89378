"""Top level: quiesce with an acquisition job running: the JOB and RING_FULL denials, and an
accept once the job has ended and its record is written.

Register map (QCH_STATUS, QCH_CTRL) and power chapter (Quiesce, deny cases). An acquisition
job (GPS C/A, dual LFSR) whose first sample lies far beyond the buffer writer is submitted:
it starts and waits, so a job is running (JOB_RUNNING). Ring 1 (acquisition results) runs
with RD_IDX one beat ahead of WR_IDX: the ring is full (results DMA, section 7).

1. QCH_CTRL.ABORT = 0: the request is denied with DENY_CAUSE = JOB (1).
2. QCH_CTRL.ABORT = 1: the quiesce aborts the running job (power chapter, Quiesce, core
   phase); its result record (STATUS 5) reaches the full ring 1 and is dropped there
   (DROP.RING = 1), so the request is denied with DENY_CAUSE = RING_FULL (2).
3. Ring 1 emptied (RD_IDX = WR_IDX), a second job, QCH_CTRL.ABORT = 1: the quiesce aborts
   the job, its record is written and committed (ring 1 WR_IDX = 128, COMMIT = 1) before
   QACCEPTn falls, and the block is accepted (Q_STOPPED) with no AXI burst while stopped;
   QREQn HIGH resumes it.
Cover points: cp_qch_deny_job, cp_qch_deny_ring_full, cp_quiesce_job_running.
"""

import pyuvm
from cocotb.triggers import Timer

from acg_env.acq_stim import ca_job, fw_of
from acg_env.regs_env import (A_QCH_ACC, A_QCH_CTRL, A_QCH_DENY, A_QCH_STATUS, OKAY,
                              RegsTestBase)
from acg_env.top_acq_env import desc_words
from acg_model import acq as am
from acg_model import cfg as acg_cfg
from acg_model import jobq as jm

DMA_BASE = 0x01000
RING1 = DMA_BASE + 0x140
R_CTRL, R_STATUS, R_BASE_LO, R_BASE_HI, R_SIZE = 0x00, 0x04, 0x08, 0x0C, 0x10
R_WR_IDX, R_RD_IDX, R_BURST, R_DROP, R_COMMIT = 0x14, 0x18, 0x1C, 0x30, 0x34
RING1_BASE = 0x1_2340_0000
BEAT_BYTES = 16
FS = 81.84e6 / 20
FAR_START = 1 << 40  # a first sample the writer does not reach in this test
CAUSE_JOB, CAUSE_RING_FULL = 1, 2
ST_JOB_RUNNING = 1 << 11


@pyuvm.test()
class RegsQchJob(RegsTestBase):
    SEED = 308
    WATCHDOG_CYCLES = 200000

    async def wait_signal(self, sig, value, limit):
        for n in range(1, limit + 1):
            await self.cycles(1)
            if int(sig.value) == value:
                return n
        return None

    async def qreqn(self, v):
        await Timer(int(self.rng.integers(1, 2500)), unit="ps")
        self.dut.qreqn.value = v

    def job_words(self, jid):
        s = self.p["sections"]
        job = ca_job(5, FS, job_id=jid, log2_spc=0, group=s.bit_length() - 1, dop_centre=0,
                     dop_step=fw_of(1000.0, FS), coh=2, noncoh=1, dop_passes=1, det_thr=768,
                     conf_thr=0, verify_en=0, map_dump=0, start_sidx=FAR_START,
                     phase_start=0, phase_count=64, rq_shift=4)
        job.check_fields()
        return desc_words(job)

    async def submit_running(self, entry, jid):
        """Submit a job into entry and wait until the queue reports it running."""
        w = self.job_words(jid)
        for k in range(1, 15):
            await self.expect_write(jm.desc_addr(entry, k), w[k], f"descriptor word {k}")
        await self.expect_write(jm.desc_addr(entry, 0), w[0] | 1, "descriptor CTRL")
        for _ in range(100):
            st = await self.expect_read(jm.GLB_BASE + jm.GLB_STATUS, 0, "JQ_STATUS", mask=0)
            if st & 1:
                return
            await self.cycles(20)
        self.error(f"job 0x{jid:02x}: JQ_STATUS.BUSY never rose")

    async def start_ring1(self, rd_idx):
        for off, v in ((R_BASE_LO, RING1_BASE & 0xFFFF_F000), (R_BASE_HI, RING1_BASE >> 32),
                       (R_SIZE, 12), (R_WR_IDX, 0), (R_RD_IDX, rd_idx), (R_BURST, 8),
                       (R_CTRL, 1)):
            await self.expect_write(RING1 + off, v, f"ring 1 offset 0x{off:02x}")

    async def expect_deny(self, what, cause, limit):
        n = await self.wait_signal(self.dut.qdeny, 1, limit)
        if n is None:
            self.error(f"{what}: no QDENY within {limit} bus cycles")
        if int(self.dut.qacceptn.value) != 1:
            self.error(f"{what}: QACCEPTn low")
        st = await self.expect_read(A_QCH_STATUS, 0, "QCH_STATUS", mask=0)
        if (st & 7) != 4 or (st >> 12) & 3 != cause:
            self.error(f"{what}: QCH_STATUS 0x{st:08x}, Q_DENIED with DENY_CAUSE {cause} "
                       f"expected")
        await self.qreqn(1)
        if await self.wait_signal(self.dut.qdeny, 0, 60) is None:
            self.error(f"{what}: QDENY stayed high after QREQn rose")
        return st

    async def body(self):
        await self.start_ring1(16)
        await self.submit_running(0, 0x51)
        st = await self.expect_read(A_QCH_STATUS, 0, "QCH_STATUS", mask=0)
        if not st & ST_JOB_RUNNING:
            self.error(f"QCH_STATUS 0x{st:08x}: JOB_RUNNING clear with a job running")

        # 1: a job running and ABORT = 0
        await self.expect_write(A_QCH_CTRL, 0, "QCH_CTRL")
        await self.qreqn(0)
        await self.expect_deny("job running, ABORT = 0", CAUSE_JOB, 40)
        await self.expect_read(A_QCH_DENY, 1, "QCH_DENY_COUNT")

        # 2: ABORT = 1: the quiesce aborts the job; its record hits the full ring
        await self.expect_write(A_QCH_CTRL, 1, "QCH_CTRL")
        await self.cycles(20)
        await self.qreqn(0)
        await self.expect_deny("record dropped at the full ring", CAUSE_RING_FULL, 20000)
        drop = await self.expect_read(RING1 + R_DROP, 0, "ring 1 DROP", mask=0)
        if drop >> 16 != 1:
            self.error(f"ring 1 DROP 0x{drop:08x}: one record dropped at the bus side expected")
        await self.expect_read(A_QCH_DENY, 2, "QCH_DENY_COUNT")

        # 3: ring 1 emptied, a second job aborted by the quiesce: accept after its record
        await self.expect_write(RING1 + R_RD_IDX, 0, "ring 1 RD_IDX")
        await self.submit_running(1, 0x52)
        await self.qreqn(0)
        n = await self.wait_signal(self.dut.qacceptn, 0, 20000)
        if n is None:
            self.error("second job aborted: QACCEPTn never fell")
        if int(self.dut.qdeny.value):
            self.error("second job aborted: QDENY high")
        aw_stop = int(self.dut.chk_axi_aw_cnt.value)
        # one acquisition result record: 8 + ceil(S / 2) beats
        rec_bytes = am.res_beats(acg_cfg.CONFIGS[self.cfg]["acq_sections"]) * BEAT_BYTES
        await self.expect_read(RING1 + R_WR_IDX, rec_bytes, "ring 1 WR_IDX when stopped")
        await self.expect_read(RING1 + R_COMMIT, 1, "ring 1 COMMIT when stopped")
        await self.expect_read(A_QCH_ACC, 1, "QCH_ACC_COUNT")
        st = await self.expect_read(A_QCH_STATUS, 0, "QCH_STATUS", mask=0)
        if (st & 0x7BF) != 0x782:
            self.error(f"QCH_STATUS 0x{st:08x} when stopped, 0x782 expected (QACTIVE ignored)")
        rec = self.mem.read(RING1_BASE, rec_bytes)
        status = await self.expect_read(jm.desc_addr(1, 15), 0, "entry 1 word 15", mask=0)
        if (status >> 4) & 0xF != 5:
            self.error(f"entry 1 word 15 0x{status:08x}: last STATUS 5 (aborted) expected")
        if not any(rec):
            self.error("ring 1 record of the aborted job is all zero")
        if int(self.dut.chk_axi_aw_cnt.value) != aw_stop:
            self.error("an AXI burst was issued while the block was stopped")
        await self.qreqn(1)
        if await self.wait_signal(self.dut.qacceptn, 1, 60) is None:
            self.error("QACCEPTn stayed low after QREQn rose")
        _, r = await self.axil.read32(jm.GLB_BASE + jm.GLB_STATUS)
        if r != OKAY:
            self.error("job queue does not answer after the exit")
        await self.check_axil_counts()
        self.logger.info("cover points: cp_qch_deny_job 1, cp_qch_deny_ring_full 1, "
                         "cp_quiesce_job_running 3")
