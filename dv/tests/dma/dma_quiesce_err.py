"""Results DMA: quiesce arriving during an errored burst with records pending (sections 12
and 14).

Rings 0 and 1 run with records flowing, B responses delayed by 150 to 250 cycles so that
several bursts of each ring are outstanding. The memory answers SLVERR for a region just
ahead of ring 0's write position; in the cycle ring 0's error event is seen, quiesce_i rises,
with ring 0's later bursts still outstanding and records still arriving on both rings. The
producers then finish. The DMA must become idle and DRAINED with ring 0 in STOP and BUSY = 0
(its responses collected, its buffered beats discarded and the records counted in DROP.RING,
DROP.RING > 0), ring 1's records all committed, no AW after DRAINED, and the accounting of
every ring exact (committed + dropped + lost in errored bursts = presented, loss only on
ring 0). Then quiesce_i falls. Cover point: cp_quiesce_errored_burst.
"""

import pyuvm

from acg_agents.axi_mem import RESP_SLVERR
from acg_env.dma_env import DmaTestBase
from acg_env.dma_regs import DMA_STATUS, ST_STOP

RINGS = [(0x00_1100_0000, 13, 8, 40), (0x00_2200_0000, 13, 8, 40)]


@pyuvm.test()
class DmaQuiesceErr(DmaTestBase):
    SEED = 107
    WATCHDOG_CYCLES = 200000

    async def body(self):
        self.mem.set_backpressure(aw=0.1, w=0.1, b=0.0)
        self.mem.b_delay = (150, 250)
        for r, (base, slog, blen, btmo) in enumerate(RINGS):
            await self.start_ring(r, base, slog, burst_len=blen, burst_tmo=btmo)
        self.start_consumer([0, 1], period=30)
        for r in (0, 1):
            self.prod.start(r, 120, len_lo=1, len_hi=16, gap_lo=20, gap_hi=80)
        await self.cycles(1500)
        sb = self.sb[0]
        lo = sb.addr(sb.pos_aw + 32) & ~0xFF
        self.mem.add_error_region(lo, lo + 0x100, RESP_SLVERR)
        for _ in range(20000):
            await self.cycles(1)
            if self.mon.err_evts:
                break
        else:
            self.error(f"ring 0: no error event after injecting SLVERR at 0x{lo:x}")
        self.dut.quiesce.value = 1
        t_q = self.mon.cycle
        st = await self.sw.status(0)
        if st.outstanding == 0:
            self.error("ring 0: no burst outstanding when quiesce rose (the case is not made)")
        if not self.prod.busy():
            self.error("producers finished before quiesce rose (no record pending)")
        await self.wait_producer()
        await self.wait_idle(limit=60000)
        st_dma = await self.sw.rd(DMA_STATUS)
        if st_dma & 0x7 != 0x7:
            self.error(f"DMA_STATUS 0x{st_dma:08x}: IDLE, QUIESCE and DRAINED expected")
        st0 = await self.wait_state(0, ST_STOP, busy=0)
        if st0.outstanding:
            self.error(f"ring 0: {st0.outstanding} bursts outstanding when idle")
        cnt0 = await self.sw.counters(0)
        if cnt0["drop_ring"] == 0:
            self.error("ring 0: no record counted as dropped after the error under quiesce")
        n = len(self.mon.bursts)
        await self.cycles(300)
        if len(self.mon.bursts) != n:
            self.error("a burst was issued while the DMA was drained")
        self.dut.quiesce.value = 0
        self.mem.clear_error_regions()
        await self.cycles(20)
        await self.final_checks([0, 1], allow_loss=(0,))
        self.cov.hit("cp_quiesce_errored_burst")
        self.logger.info(f"quiesce raised in cycle {t_q} at ring 0's error event; ring 0 "
                         f"dropped {cnt0['drop_ring']} records, ring 1 committed "
                         f"{self.sb[1].committed}")
