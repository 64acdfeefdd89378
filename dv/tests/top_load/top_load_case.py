"""The top-level load run (top_load_full.py and its variants): the channel mix of
dv/acg_env/top_load_stim.py started at once, records checked bit-exactly against
dv/acg_model/top.py and without the model, lane busy, epoch close to NCO write-back and ring-0
utilization against the requirements' targets. Subclasses set the epoch lengths, start
alignment, figure tag and further checks; the checks are those of top_load_full.py."""

import time

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from acg_env import top_load_stim as ls
from acg_env.env_base import PERIOD_CORE_PS, PERIOD_SAMPLE_PS
from acg_env.top_load_env import LaneSlotMonitor, TopLoadTestBase, check_records_plain
from acg_model import top as tm
from acg_model import trk as trkm

N_EPOCHS = {"main": 10, "small": 13}
CHAN_PER_BAND = {"main": 64, "small": 8}
BUSY_MAX = 0.50
LAT_MAX = 1500
UTIL_MIN = 0.80


class TopLoadCase(TopLoadTestBase):
    """The load run; subclasses set the epoch lengths, the start alignment and the tag."""

    SEED = 7101
    WATCHDOG_CYCLES = 250000  # sample-clock cycles, about 3 ms of simulated time
    RING = tm.RingSetup(base=0x2_0000_0000, size_log2=19, burst_len=16, burst_tmo=2000,
                        irq_count=64, irq_tmo=4000)
    N_EPOCHS = N_EPOCHS
    CHAN_PER_BAND = CHAN_PER_BAND
    L5_CHIPS = ls.L5_EPOCH_CHIPS
    CA_CHIPS = ls.CA_EPOCH_CHIPS
    ALIGNED_SIDX = None
    SINGLE_BAND = False
    TAG = "TOP_LOAD_MEAS"
    # records each channel may lack at the end of the stream (boundary words still in flight)
    LAG = 3
    # Simulated time between progress lines (long runs), None for none.
    PROGRESS_US = None

    def build_bands(self):
        name = self.cfg_name
        return ls.build(name, self.cfg, self.CHAN_PER_BAND[name], self.N_EPOCHS[name],
                        seed=self.SEED, l5_chips=self.L5_CHIPS, ca_chips=self.CA_CHIPS,
                        aligned_sidx=self.ALIGNED_SIDX, single_band=self.SINGLE_BAND)

    def models(self, bands, plist):
        """Every channel's epochs from dv/acg_model/top.py: chan -> [EpochResult]."""
        exp = {}
        for bd in bands:
            for ch in bd.chans:
                exp[ch.chan] = tm.ChannelModel(ch, self.hw, plist, self.cfg["num_chan"]).run(
                    bd.si, bd.sq)
        return exp

    def extra_checks(self, exp, got, nxt):
        """Hook: further checks and figures of a subclass; returns text for the line."""
        return ""

    async def progress(self, t_start):
        """Log simulated time, wall time and the lane closes seen so far, every PROGRESS_US
        of simulated time (a long run's log shows how far it got)."""
        step = self.PROGRESS_US * 1_000_000
        while True:
            await Timer(step, unit="ps")
            self.logger.info(f"progress: simulated {get_sim_time('ps') // 1_000_000} us, "
                             f"wall {time.time() - t_start:.0f} s, "
                             f"{len(self.lat_mon.lat)} epoch closes written back")

    async def body(self):
        self.require_tracking()
        if self.PROGRESS_US:
            cocotb.start_soon(self.progress(time.time()))
        cfg = self.cfg
        name = self.cfg_name
        self.slot_mon = LaneSlotMonitor(self.dut, self.lanes)
        bands = self.build_bands()
        profs = ls.profiles(bands)
        plist = [profs.get(k, trkm.Profile()) for k in range(trkm.nprof(cfg["num_chan"]))]
        chans = [ch for bd in bands for ch in bd.chans]
        t0 = time.time()
        exp = self.models(bands, plist)
        self.logger.info(f"model: {len(exp)} channels, {sum(len(v) for v in exp.values())} "
                         f"epochs in {time.time() - t0:.1f} s")
        t_prog = get_sim_time("ps")
        t_wall = time.time()
        enables = await self.start_all(bands, profs, self.RING)
        await self.wr(tm.TRK_GLB + trkm.GLB_CNT_CLR, 1)
        for e in enables:
            await self.wr(*e)
        t_rf = get_sim_time("ps")
        for bd in bands:
            self.send(bd.port.port, bd.sig)
        n_rf = len(bands[0].sig.i_code)
        dur = n_rf * PERIOD_SAMPLE_PS
        # Steady state: after every channel's first epochs, before the stream ends.
        win = cocotb.start_soon(self.measure_window(t_rf + dur // 4, t_rf + (dur * 9) // 10))
        await win
        m = win.result()
        await self.drain_driver(40)
        lag = {c: max(1, len(v) - self.LAG) for c, v in exp.items()}
        for c in (chans[0].chan, chans[-1].chan):
            await self.wait_epoch_cnt(c, lag[c], limit=80000)
        await self.wait_closes_settled()
        await self.wait_dma_idle()
        for bd in bands:
            self.check_sent(bd.port.port, bd.sig)
        got, wr = await self.read_ring0()

        # Records: model-free form checks, then bit-exact against the model.
        errs, cnt = check_records_plain(got, chans)
        for e in errs[:20]:
            self.error(e)
        errs2, nxt = tm.compare_records(exp, got, self.hw["num_fingers"])
        for e in errs2[:20]:
            self.error(e)
        short = [c for c in exp if nxt[c] < lag[c]]
        if short:
            self.error(f"{len(short)} channels with fewer records than their model epochs "
                       f"minus {self.LAG}, e.g. channel {short[0]}: {nxt[short[0]]} of "
                       f"{len(exp[short[0]])}")
        for ch in (chans[0], chans[len(chans) // 2], chans[-1]):
            await self.check_chan_counts(ch.chan, nxt[ch.chan], exp[ch.chan])
        rec = await self.rd(tm.TRK_GLB + trkm.GLB_REC_CNT)
        if rec != len(got):
            self.error(f"REC_CNT {rec}, {len(got)} records in ring 0")

        # Errors and measurements.
        es = await self.error_state()
        if es["overruns"]:
            self.error(f"scheduler OVERRUNS {es['overruns']}")
        if es["irq"] & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{es['irq']:08x}")
        if es["drop"]:
            self.error(f"ring 0 DROP {es['drop']}")
        lat_max = await self.rd(tm.TRK_GLB + trkm.GLB_LAT_MAX)
        lat_h = max(self.lat_mon.lat) if self.lat_mon.lat else None
        beats, wcyc, util = self.axi_mon.utilization()
        cyc = m["cycles"]
        frac = [b / cyc if cyc else 1.0 for b in m["busy"]]
        sm = self.slot_mon
        frac_h = [b / sm.win_cycles if sm.win_cycles else 1.0 for b in sm.busy]
        # Lane throughput against the sample rates (independent of the design): every
        # channel's samples are read once, plus the lane word that two epochs share. A slot
        # in flight at each window edge moves at most one epoch of words per channel.
        f_core = 1e12 / PERIOD_CORE_PS
        lsm = cfg["lane_smp"]
        rate = sum(bd.port.fs / lsm + bd.port.fs / bd.eps for bd in bands for _ in bd.chans)
        w_exp = cyc / f_core * rate
        w_tol = 2 * sum(bd.eps // lsm + 2 for bd in bands for _ in bd.chans)
        w_got = sum(sm.words)
        gaps = []
        for k in range(len(self.lanes)):
            g = sm.gap_stats(k)
            gaps.append("none" if g is None else f"{g[0]}/{g[1]:.2f}/{g[2]} ({g[3]} pairs)")
        extra = self.extra_checks(exp, got, nxt)
        self.logger.info(
            f"{self.TAG} {name}: {len(chans)} channels, {len(got)} records; window "
            f"{cyc} core cycles (hierarchy {sm.win_cycles}); lane busy BUSY/CYCLE "
            f"{', '.join(f'{100 * f:.2f}%' for f in frac)}, hierarchy "
            f"{', '.join(f'{100 * f:.2f}%' for f in frac_h)}; lane words {m['words']} "
            f"(hierarchy {sm.words}, {w_exp:.0f} +- {w_tol} expected); back-to-back slot "
            f"idle cycles min/mean/max "
            f"{'; '.join(gaps)}; epoch close to NCO write-back LAT_MAX {lat_max}, hierarchy "
            f"max {lat_h} ({len(self.lat_mon.lat)} epochs); ring-0 W utilization "
            f"{100 * util:.1f}% ({beats} beats in {wcyc} burst cycles, "
            f"{len(self.axi_mon.w_bursts)} bursts); overruns {es['overruns']}; DROP "
            f"{es['drop']}; STALL_CNT {es['stall']}; idle cycles by cause {sm.cause}; "
            f"simulated {get_sim_time('ps') // 1000000} us, programming "
            f"{(t_rf - t_prog) // 1000000} us, wall {time.time() - t_wall:.0f} s{extra}")

        # Figures that cannot be measured fail (a check that cannot run fails).
        if not sm.win_cycles or not cyc:
            self.error("empty measurement window")
        # Under the main configuration's load every lane has back-to-back slots; the smallest
        # configuration's 8 channels may leave no slot ending with a grant waiting.
        if name == "main" and not all(sm.gaps):
            self.error(f"a lane had no back-to-back slot pair in the window: {gaps}")
        if lat_h is None or len(self.lat_mon.lat) < len(got) // 2:
            self.error(f"close-to-write-back pairs from the hierarchy: {len(self.lat_mon.lat)}")
        if beats < 8 * len(got):
            self.error(f"{beats} W beats for {len(got)} records")
        if abs(w_got - w_exp) > w_tol:
            self.error(f"lane words in the window {w_got}, {w_exp:.0f} +- {w_tol} expected "
                       f"from the sample rates")
        # Targets of the requirements.
        for k, (f, fh) in enumerate(zip(frac, frac_h)):
            if f > BUSY_MAX or fh > BUSY_MAX:
                self.error(f"lane {k} busy {100 * f:.2f}% (hierarchy {100 * fh:.2f}%), target "
                           f"at most {100 * BUSY_MAX:.0f}%")
        if lat_max > LAT_MAX or (lat_h is not None and lat_h > LAT_MAX):
            self.error(f"epoch close to NCO write-back LAT_MAX {lat_max}, hierarchy {lat_h}, "
                       f"target at most {LAT_MAX} cycles")
        if util < UTIL_MIN:
            self.error(f"ring-0 W utilization {100 * util:.1f}%, target at least "
                       f"{100 * UTIL_MIN:.0f}%")

