"""Top level, quiesce arriving during an errored burst with records pending
(cp_quiesce_errored_burst), then QREQn high and work resumes.

RF port 0 (decimation 4, 20.46 Msps) carries a short-code satellite tracked by one channel
(ring 0: one 8-beat burst per record) and a GPS L1 C/A satellite searched by one acquisition
job (ring 1: BURST.LEN 16 and the longest coalescing wait). The memory holds ring 1's B
responses (AXI ID 1) from before the job starts, so the job's record is pending in ring 1 by
construction on both configurations: staged in the coalescing wait where it is shorter than
the burst length (smallest configuration, 9 beats), issued with its response held where it
fills a whole burst (main, 16 beats). Ring 0 has an SLVERR region on its record ERR_REC. Once
the job has finished every B response is returned 40 bus cycles late, and from the AW of the
first burst into the error region on every response is held; when ring-0 records are staged
behind it, QREQn falls, and 200 bus cycles later every response (ring 1's included) is
released.
Checked against the power and results DMA chapters:
- ring 0 stops (STATUS STOP with ERR), logs ERR_LO / ERR_HI = the address of the first burst
  into the SLVERR region (bursts need not start on a record) with RESP = SLVERR, raises
  RING_ERR; WR_IDX covers the records whose last beat came before that burst, and they are
  bit-exact against the model;
- ring 1 drains: its staged record is written and committed (WR_IDX one record, 8 + ceil(S / 2)
  beats) before QACCEPTn
  falls, bit-exact against the acquisition models;
- every record the loop engine presented (REC_CNT) is committed (COMMIT), counted as dropped
  (DROP.STAGE + DROP.RING) or lost in the failed or a later burst of ring 0, and the lost
  ones are exactly the records whose last beat went into a ring-0 burst issued from the
  failing one on (results DMA chapter, record accounting);
- QACCEPTn falls (no denial) once the errored ring has collected its responses;
- ring 0 is restarted (CTRL.RESTART) while stopped; QREQn high: the device returns to Q_RUN
  and the channel's records after the restart are its epochs from the first one after the
  gap (RESUME), bit-exact against the model with the quiesce gap of G = PWR_GAP epochs.
Prints TOP_PWR_MEAS: accept latency after QREQn low."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from acg_agents.axi_mem import RESP_SLVERR
from acg_env import top_pwr_stim as ps
from acg_env.top_acq_env import RING1, desc_words, rec_bytes
from acg_env.top_pwr_env import TopPwrAcqTestBase
from acg_env.top_trk_env import R_COMMIT, R_CTRL, R_DROP, R_ERR_HI, R_ERR_LO, R_WR_IDX, RING0
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 4
RING1_ID = 1  # AXI ID of ring 1
ERR_REC = 48
START = 64
PRN = 7
COH = {"main": 1, "small": 1}  # 1,280 (small) or 2,560 (main) band samples: before ERR_REC
N_EPOCHS = 84


@pyuvm.test()
class TopPwrQchErr(TopPwrAcqTestBase):
    SEED = 7501
    RING1 = tm.RingSetup(base=0x1_6000_0000, size_log2=14, burst_len=16, burst_tmo=0xFFFF,
                         irq_count=1, irq_tmo=0)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        N = cfg["acq_taps"]
        ca = sg.gps_l1ca(PRN, code_phase=412.7, doppler_hz=-1000.0, cn0_dbhz=58.0)
        run = ps.ShortCodeRun(self.cfg_name, cfg, [CHAN], N_EPOCHS, seed=61, cn0=66.0,
                              extra_sats=[ca])
        job = self.make_job(0x61, run.port, ca, run.si, run.sq, PRN, START, COH[self.cfg_name],
                            1, 2000.0)
        band = am.BandSamples(run.si, run.sq, cfg["smp_bits"])
        if band.end() < START + 2 * COH[self.cfg_name] * N * 20:
            self.error("model: too few band samples for the job")
        jres = am.AcqModel(cfg).run_job(job, band)
        words = desc_words(job)
        base = self.RING.base
        err_addr = base + ERR_REC * 128
        self.mem.add_error_region(err_addr, err_addr + 128, RESP_SLVERR)
        await self.start_ring1()
        # ring 1's bus side held: its record cannot be committed before the quiesce
        self.mem.hold_b([RING1_ID])
        await self.start_short_run(run)
        await self.submit(0, words)
        await self.wait_finished(1, 200000)
        wr1 = await self.rd(RING1 + R_WR_IDX)
        if wr1:
            self.error(f"ring 1 WR_IDX 0x{wr1:x} before the quiesce: its record was not kept "
                       f"pending, the case is not reached")
        # pending either way: staged (no burst of ring 1 yet) or its burst issued with its
        # response held
        n_aw1 = sum(1 for aw in self.axi_mon.aw if aw[1] == RING1_ID)
        n_b1 = sum(1 for b in self.axi_mon.b if b[1] == RING1_ID)
        if n_b1:
            self.error(f"ring 1 before the quiesce: {n_b1} responses returned while held")
        # every response 40 bus cycles late, so that the failing burst's response is still
        # outstanding when its AW is seen; from then on every response is held
        self.mem.b_delay = (40, 40)
        fail = None
        for _ in range(200000):
            await RisingEdge(self.dut.clk_bus)
            fail = next((k for k, (_, _, a, ln) in enumerate(self.axi_mon.aw)
                         if a < err_addr + 128 and err_addr < a + 16 * (ln + 1)), None)
            if fail is not None:
                self.mem.block(aw=False, w=False, b=True)
                break
        if fail is None:
            cnt = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
            wr0 = await self.rd(RING0 + R_WR_IDX)
            last = [hex(a - base) for _, _, a, _ in self.axi_mon.aw[-4:]]
            self.error(f"no AW of the failing ring-0 burst (ring offset 0x{ERR_REC * 128:x}): "
                       f"{len(self.axi_mon.aw)} AWs, the last at ring offsets {last}, "
                       f"EPOCH_CNT {cnt}, WR_IDX 0x{wr0:x}")
            self.mem.unblock()
            return
        fail_addr = self.axi_mon.aw[fail][2]
        # more records than the outstanding bursts (OUT_MAX 8) can take stay behind it
        cnt = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        await self.wait_epoch_cnt(CHAN, cnt + 12)
        release = cocotb.start_soon(self.release_b(200))
        ans, n_acc = await self.quiesce(limit=100000)
        await release
        if ans != "accept":
            self.error(f"quiesce during the errored burst: answer {ans} after {n_acc} bus "
                       f"cycles (accept expected)")
        # in Q_STOPPED
        st = await self.ring_status()
        if st & 3 != 3 or not st & 8:
            self.error(f"ring 0 STATUS 0x{st:08x}, STOP with ERR expected")
        lo = await self.rd(RING0 + R_ERR_LO)
        hi = await self.rd(RING0 + R_ERR_HI)
        if lo != fail_addr & 0xFFFF_FFFF or hi != ((fail_addr >> 32) & 0xFF | RESP_SLVERR << 16
                                                   | 1 << 31):
            self.error(f"ERR_LO 0x{lo:08x} ERR_HI 0x{hi:08x}, address 0x{fail_addr:x} (the "
                       f"first burst into the SLVERR region) with SLVERR expected")
        irq = await self.rd(tm.IRQ_STATUS)
        if not irq & (1 << tm.IRQB_RING_ERR):
            self.error(f"IRQ_STATUS 0x{irq:08x} without RING_ERR of ring 0")
        # records whose last beat lies before the failing burst are committed; those whose
        # last beat went into the failing or a later burst of ring 0 are lost uncounted
        n_commit = (fail_addr - base + 15) // 128
        later = self.axi_mon.aw[fail:]
        beats = set()
        for _, _, a, ln in later:
            if base <= a < base + (1 << self.RING.size_log2):
                beats.update(range((a - base) // 16, (a - base) // 16 + ln + 1))
        n_lost = sum(1 for b in beats if b % 8 == 7)
        wr0 = await self.rd(RING0 + R_WR_IDX)
        if wr0 != n_commit * 128:
            self.error(f"ring 0 WR_IDX 0x{wr0:x}, 0x{n_commit * 128:x} expected (the failing "
                       f"burst at ring offset 0x{fail_addr - base:x})")
        wr1 = await self.rd(RING1 + R_WR_IDX)
        if wr1 != rec_bytes(cfg):
            self.error(f"ring 1 WR_IDX 0x{wr1:x} in Q_STOPPED: its staged record was not "
                       f"written")
        rec_cnt = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
        commit = await self.rd(RING0 + R_COMMIT)
        drop = await self.rd(RING0 + R_DROP)
        lost = rec_cnt - commit - (drop & 0xFFFF) - (drop >> 16)
        if commit != n_commit or lost != n_lost:
            self.error(f"ring 0 accounting: REC_CNT {rec_cnt}, COMMIT {commit} ({n_commit} "
                       f"expected), DROP 0x{drop:08x}: {lost} records neither committed nor "
                       f"counted, {n_lost} with their last beat in the failed and later bursts")
        if not drop:
            self.error("no ring-0 record counted as dropped: no record was pending behind "
                       "the failing burst")
        got0, _ = await self.read_ring0()
        pre = run.expected(self.hw)
        self.check_records(pre, got0, {CHAN: n_commit})
        recs1, _ = await self.read_ring1()
        if len(recs1) == 1:
            self.check_normal("job 0x61", recs1[0], words, jres)
        # restart ring 0 while stopped (the drained DMA writes nothing until the exit), exit,
        # tracking goes on across the measured gap
        k_gap = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        self.mem.clear_error_regions()
        await self.wr(RING0 + R_CTRL, 3)
        w_acc = await self.widx()
        w_bx = await self.widx()
        await self.exit_quiesce()
        w_ax = await self.widx()
        g = await self.quiesce_gap(w_acc, w_bx, w_ax, run.eps)
        await self.drain_driver(40)
        await self.settle()
        got, wr = await self.read_ring0()
        after = got[n_commit:]
        if not after:
            self.error("no ring-0 record after the restart")
            return
        first = trkm.unpack_record(after[0])
        if first["epoch_cnt"] != k_gap or first["resume"] != int(g > 0):
            self.error(f"first record after the restart: epoch {first['epoch_cnt']} RESUME "
                       f"{first['resume']}, epoch {k_gap} with RESUME {int(g > 0)} expected "
                       f"(PWR_GAP {g})")
        gaps = {CHAN: {k_gap: g}}
        exp = run.expected(self.hw, gaps=gaps)
        self.check_records(exp, got, {CHAN: n_commit + 1}, gaps={CHAN: [n_commit]})
        self.check_resume_flags(got, gaps)
        self.logger.info(f"TOP_PWR_MEAS qch_err {self.cfg_name}: ring 1's record pending "
                         f"before QREQn low ({n_aw1} bursts issued, responses held); accept "
                         f"{n_acc} bus cycles "
                         f"after QREQn low (B responses released 200 cycles after it); ring 0 "
                         f"COMMIT {commit} DROP 0x{drop:08x}, {lost} lost in failed bursts; "
                         f"{len(after)} records after the restart (gap G {g} from epoch "
                         f"{k_gap})")

    async def release_b(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_bus)
        self.mem.unblock()

