"""Every channel closes an epoch at once (128 in the main configuration, 8 in the smallest):
all lanes offer their share back to back from the same cycle. Measures the worst
epoch-close-to-write-back latency from that cycle (target at most 1,500 core cycles with the
lane's 9 cycles added), the acceptance-to-write-back latency of an idle engine (target under
300 with the lane's 9 cycles), and the initiation interval as the smallest and the mean gap
between consecutive write-backs and lock requests during the burst (target at most 8); checks
LAT_MAX, LAT_LAST, GAP_MIN, STALL_CNT, CLOSE_CNT and REC_CNT, then clears the counters with
CNT_CLR; checks TRK_STATUS 10 cycles into the burst. Every message is also checked bit-exact
against the model. Prints TRK_BURST. The 300-cycle latency and the initiation interval of 8
are the pipelined form's design figures and are checked on it only; both forms are held to
the 1,500-cycle bound (DP_ITER_BOUND) and to their own idle-engine latency (trk_env.SCHEDULE,
loop-engine chapter)."""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import cfg as acg_cfg
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
LANE_CYCLES = 9  # lane: boundary word to epoch-close message (lane chapter)


@pyuvm.test()
class TrkBurst(TrkTestBase):
    SEED = 4202
    WATCHDOG_CYCLES = 60000

    def make(self, ch, epoch, first):
        rng = self.rng
        c = rand_cfg(rng, self.F, self.NPROF)
        c.ovr_carr = c.ovr_code = 0
        self.chan_cfg[ch] = c
        msg = dict(acc=rand_sums(rng, c, self.F, "scale"), sat=0,
                   tag_sidx=1000 * (epoch + 1) + ch, tag_cp_frac=rint(rng, 0, MASK32),
                   tag_cp_idx=0, tag_sec_idx=0, tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32,
                   code_step=0x4000_0000, epoch_cnt=epoch, chan=ch, gen=1,
                   band=0, first=first, resume=0, overrun=0, cfg_err=0)
        return Close(msg=msg, pess=int(rng.integers(0, 2)) if not first else 0)

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        # one idle-engine message per channel first (FIRST epochs), one at a time
        idle = []
        for ch in range(self.NCH):
            cl = self.make(ch, 0, 1)
            self.offer(cl, lane=ch % self.NL)
            await self.run()
            idle.append(cl)
        lat_idle = max(c.wb_cycle - c.accept_cycle for c in idle)
        lat_idle_offer = max(c.wb_cycle - c.offer_cycle for c in idle)
        last = await self.rd(tm.GLB_BASE + tm.GLB_LAT_LAST)
        if last != idle[-1].wb_cycle - idle[-1].accept_cycle:
            self.error(f"LAT_LAST {last}, measured {idle[-1].wb_cycle - idle[-1].accept_cycle}")
        await self.wr(tm.GLB_BASE + tm.GLB_CNT_CLR, 1)
        n0 = len(self.done)
        # the burst: every channel's next epoch offered in the same cycle
        burst = [self.make(ch, 1, 0) for ch in range(self.NCH)]
        self.stall_any = self.stall_sum = 0
        t0 = self.cycle + 1
        for cl in burst:
            self.offer(cl, lane=cl.msg["chan"] % self.NL)
        lreq0 = len(self.lreq_cycles)
        loop = cocotb.start_soon(self.run())
        await ClockCycles(self.dut.clk_i, 10)
        status = await self.rd(tm.GLB_BASE + tm.GLB_TRK_STATUS)
        fifos = (1 << self.NL) - 1
        if not (status & 1) or ((status >> 1) & fifos) != fifos:
            self.error(f"TRK_STATUS 0x{status:x} during the burst: expected a message in the "
                       f"pipeline and every close FIFO not empty")
        await loop
        lat_close, lat_acc, gap_min, gap_mean = self.latency_figures(burst, t0 - 1)
        lr = self.lreq_cycles[lreq0:]
        lr_gaps = [b - a for a, b in zip(lr, lr[1:])]
        lr_min = min(lr_gaps) if lr_gaps else 0
        worst = lat_close + LANE_CYCLES
        if worst > acg_cfg.DP_ITER_BOUND:
            self.error(f"worst epoch close to write-back {worst} cycles > "
                       f"{acg_cfg.DP_ITER_BOUND}")
        idle_max = self.sched["idle_acc_to_wb"]
        if idle_max is None:
            self.error(f"{self.form} form: idle-engine acceptance to write-back not stated")
        elif lat_idle > idle_max:
            self.error(f"idle engine: acceptance to write-back {lat_idle} > {idle_max} cycles "
                       f"({self.form} form)")
        if not self.iterative:
            # The pipelined form's design figures (architecture, tracking path): latency under
            # 300 cycles and an initiation interval of 8; the iterative form has the bound
            # above and its own schedule instead (loop-engine chapter).
            if lat_idle_offer + LANE_CYCLES >= 300:
                self.error(f"idle-engine latency {lat_idle_offer + LANE_CYCLES} >= 300")
            if gap_mean > 8.0 or gap_min > 8 or lr_min > 8:
                self.error(f"initiation interval: mean gap {gap_mean:.2f}, min {gap_min}, "
                           f"lock requests min {lr_min} (target 8)")
            if gap_min < 8 or lr_min < 8:
                self.error(f"issues closer than 8 cycles: {gap_min} / {lr_min}")
        elif (gap_min, lr_min) != (self.sched["info_ii"], self.sched["info_ii"]):
            # the iterative form: write-backs and lock requests of a burst one issue interval
            # apart (loop-engine chapter, Datapath forms)
            self.error(f"iterative form: write-backs {gap_min} and lock requests {lr_min} "
                       f"cycles apart at least in the burst, expected {self.sched['info_ii']}")
        lat_max = await self.rd(tm.GLB_BASE + tm.GLB_LAT_MAX)
        gap = await self.rd(tm.GLB_BASE + tm.GLB_GAP_MIN)
        stall = await self.rd(tm.GLB_BASE + tm.GLB_STALL_CNT)
        cnt = await self.rd(tm.GLB_BASE + tm.GLB_CLOSE_CNT)
        rec = await self.rd(tm.GLB_BASE + tm.GLB_REC_CNT)
        if self.iterative:
            lat_t = f"acceptance to wb {lat_idle}, at most {idle_max} in the iterative form"
            ii_t = f"iterative form: {self.sched['info_ii']}"
        else:
            lat_t = f"acceptance to wb {lat_idle}, at most {idle_max}; target < 300"
            ii_t = "target <= 8"
        self.logger.info(
            f"TRK_BURST cfg={self.cfg_name} form={self.form} channels={self.NCH} "
            f"worst_close_to_wb={worst} (engine {lat_close} + lane {LANE_CYCLES}; "
            f"target <= {acg_cfg.DP_ITER_BOUND}) idle_latency={lat_idle_offer + LANE_CYCLES} "
            f"({lat_t}) II_min={gap_min} II_mean={gap_mean:.2f} lock_req_gap_min={lr_min} "
            f"({ii_t}) LAT_MAX={lat_max} GAP_MIN={gap} STALL_CNT={stall} (stalled cycles "
            f"{self.stall_any}, lane-cycles {self.stall_sum})")
        if lat_max != lat_acc:
            self.error(f"LAT_MAX {lat_max}, measured acceptance to write-back {lat_acc}")
        if gap != gap_min:
            self.error(f"GAP_MIN {gap}, measured {gap_min}")
        if stall != self.stall_any:
            self.error(f"STALL_CNT {stall}, measured {self.stall_any} cycles "
                       f"({self.stall_sum} lane-cycles)")
        if self.stall_any == 0:
            self.error("the burst did not fill a close FIFO")
        if cnt != len(self.done) or rec != self.recs:
            self.error(f"CLOSE_CNT {cnt} REC_CNT {rec}, expected {len(self.done)} and "
                       f"{self.recs}")
        if len(self.done) - n0 != self.NCH:
            self.error(f"{len(self.done) - n0} write-backs in the burst, expected {self.NCH}")
        await self.wr(tm.GLB_BASE + tm.GLB_CNT_CLR, 1)
        lat_max = await self.rd(tm.GLB_BASE + tm.GLB_LAT_MAX)
        gap = await self.rd(tm.GLB_BASE + tm.GLB_GAP_MIN)
        stall = await self.rd(tm.GLB_BASE + tm.GLB_STALL_CNT)
        if (lat_max, gap, stall) != (0, MASK32, 0):
            self.error(f"after CNT_CLR: LAT_MAX {lat_max} GAP_MIN 0x{gap:x} STALL_CNT {stall}")
        await self.check_state_readback(range(self.NCH))
